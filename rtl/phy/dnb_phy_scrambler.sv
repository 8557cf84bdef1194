// dnb_phy_scrambler: one lane's 23-bit Fibonacci LFSR (formats section, scrambler), advanced
// WORD_BITS steps per lane word through a constant next-state matrix.
//
// Function: keystream_o is the LFSR output for the current word: bit j (sent j-th) is the
//   output bit of step j, which is state bit 22-j because the state shifts left by one per step
//   and the output is s[22]. Words wider than the state (32 bits) keep the output bits of steps
//   23 .. WORD_BITS-1 in a look-ahead register beside the state. advance_i moves the state
//   WORD_BITS steps at once (each next-state and look-ahead bit is the XOR of a constant subset
//   of state bits). load_i (priority) reloads the seed of lane LANE_INDEX: SEED_BASE ^
//   (LANE_INDEX * SEED_STEP), truncated to 23 bits, zero -> 1 (and its look-ahead).
// Latency: keystream_o comes straight from the state and look-ahead registers (no logic after
//   them); a load or advance is seen in the next cycle.
// Reset: synchronous, to the seed.
module dnb_phy_scrambler #(
    parameter int unsigned WORD_BITS  = 16,
    parameter int unsigned LANE_INDEX = 0
) (
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Control
    input  logic                 load_i,
    input  logic                 advance_i,
    // Keystream of the current word
    output logic [WORD_BITS-1:0] keystream_o
);

  localparam int unsigned StateBits = 23;
  localparam logic [StateBits-1:0] SeedBase = 23'h1DBFBC;
  localparam logic [StateBits-1:0] SeedStep = 23'h0A3C15;
  localparam logic [StateBits-1:0] SeedZeroSubst = 23'h000001;

  // Output bits of a word beyond the state (steps 23 .. WORD_BITS-1), kept in look-ahead flops.
  localparam int unsigned AheadBits = (WORD_BITS > StateBits) ? WORD_BITS - StateBits : 1;
  localparam int unsigned MaxWordBits = 2 * StateBits;

  if (WORD_BITS < 1 || WORD_BITS > MaxWordBits) begin : g_chk_word
    $error("dnb_phy_scrambler: WORD_BITS must be from 1 to 46");
  end

  // Row i: the state bits whose XOR gives next-state bit i.
  typedef logic [StateBits-1:0][StateBits-1:0] matrix_t;

  function automatic logic [StateBits-1:0] lane_seed(int unsigned n);
    logic [StateBits-1:0] s;
    // The product is truncated to the state width, as the seed rule says.
    s = SeedBase ^ StateBits'(64'(n) * 64'(SeedStep));
    return (s == '0) ? SeedZeroSubst : s;
  endfunction

  // One step: s[0] <= s[22]^s[20]^s[15]^s[7]^s[4]^s[1], s[i] <= s[i-1]. Composed `steps` times,
  // each row expressed over the state at the start of the word.
  function automatic matrix_t step_matrix(int unsigned steps);
    matrix_t cur;
    matrix_t nxt;
    for (int unsigned i = 0; i < StateBits; i++) begin
      cur[i] = '0;
      cur[i][i] = 1'b1;
    end
    for (int unsigned s = 0; s < steps; s++) begin
      nxt[0] = cur[22] ^ cur[20] ^ cur[15] ^ cur[7] ^ cur[4] ^ cur[1];
      for (int unsigned i = 1; i < StateBits; i++) begin
        nxt[i] = cur[i-1];
      end
      cur = nxt;
    end
    return cur;
  endfunction

  // Look-ahead bit a: the output of step StateBits + a, which is bit 22 of the state after
  // StateBits + a steps, over the state at the start of the word.
  typedef logic [AheadBits-1:0][StateBits-1:0] ahead_matrix_t;

  function automatic ahead_matrix_t ahead_matrix(int unsigned steps);
    ahead_matrix_t a;
    matrix_t       m;
    for (int unsigned i = 0; i < AheadBits; i++) begin
      m    = step_matrix(steps + StateBits + i);
      a[i] = m[StateBits-1];
    end
    return a;
  endfunction

  function automatic logic [AheadBits-1:0] ahead_of(logic [StateBits-1:0] s, ahead_matrix_t a);
    logic [AheadBits-1:0] r;
    for (int unsigned i = 0; i < AheadBits; i++) begin
      r[i] = ^(s & a[i]);
    end
    return r;
  endfunction

  localparam matrix_t NextMatrix = step_matrix(WORD_BITS);
  localparam logic [StateBits-1:0] Seed = lane_seed(LANE_INDEX);

  logic [StateBits-1:0] state_q;
  logic [StateBits-1:0] state_next;

  always_comb begin
    for (int unsigned i = 0; i < StateBits; i++) begin
      state_next[i] = ^(state_q & NextMatrix[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || load_i) begin
      state_q <= Seed;
    end else if (advance_i) begin
      state_q <= state_next;
    end
  end

  for (genvar j = 0; j < WORD_BITS && j < StateBits; j++) begin : g_ks
    assign keystream_o[j] = state_q[StateBits-1-j];
  end

  if (WORD_BITS > StateBits) begin : g_ahead
    // Look-ahead of the seed, and of the next word over this word's state.
    localparam ahead_matrix_t SeedAheadMatrix = ahead_matrix(0);
    localparam ahead_matrix_t NextAheadMatrix = ahead_matrix(WORD_BITS);
    localparam logic [AheadBits-1:0] SeedAhead = ahead_of(Seed, SeedAheadMatrix);
    logic [AheadBits-1:0] ahead_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || load_i) begin
        ahead_q <= SeedAhead;
      end else if (advance_i) begin
        ahead_q <= ahead_of(state_q, NextAheadMatrix);
      end
    end

    for (genvar a = 0; a < AheadBits; a++) begin : g_ks_ahead
      assign keystream_o[StateBits+a] = ahead_q[a];
    end
  end

endmodule
