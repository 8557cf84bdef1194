// dnb_phy_scrambler_chk: assertions for dnb_phy_scrambler, bound from dnb_phy_bind.
//
// Checks: the LFSR state is never zero (a zero state would stay zero); after a load (or reset)
//   the state is the lane's seed, computed here from the formats section's seed rule; after an
//   advance the state is WORD_BITS serial steps of the polynomial from the previous state,
//   computed here bit by bit; otherwise it holds; keystream bit j is the output of serial step
//   j from the state (state bit 22-j for j < 23; the look-ahead bits of a 32-bit word beyond).
// Latency and handshakes: none; input-only module.
module dnb_phy_scrambler_chk #(
    parameter int unsigned WORD_BITS  = 16,
    parameter int unsigned LANE_INDEX = 0
) (
    // Clock and reset of the checked module
    input logic                 clk_i,
    input logic                 rst_ni,
    // Control, state and keystream
    input logic                 load_i,
    input logic                 advance_i,
    input logic [         22:0] state_q,
    input logic [WORD_BITS-1:0] keystream_o
);

  function automatic logic [22:0] ref_seed();
    logic [22:0] s;
    s = 23'h1DBFBC ^ 23'(64'(LANE_INDEX) * 64'h0A3C15);
    return (s == '0) ? 23'h000001 : s;
  endfunction

  function automatic logic [22:0] ref_steps(logic [22:0] s);
    for (int unsigned i = 0; i < WORD_BITS; i++) begin
      s = {s[21:0], s[22] ^ s[20] ^ s[15] ^ s[7] ^ s[4] ^ s[1]};
    end
    return s;
  endfunction

  function automatic bit ks_ok();
    logic [22:0] s;
    s = state_q;
    for (int unsigned j = 0; j < WORD_BITS; j++) begin
      if (keystream_o[j] != s[22]) return 1'b0;
      s = {s[21:0], s[22] ^ s[20] ^ s[15] ^ s[7] ^ s[4] ^ s[1]};
    end
    return 1'b1;
  endfunction

  a_state_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != '0)
  else $error("dnb_phy_scrambler: lane %0d LFSR state is zero", LANE_INDEX);

  a_load_seed :
  assert property (@(posedge clk_i) load_i || !rst_ni |=> state_q == ref_seed())
  else $error("dnb_phy_scrambler: lane %0d not at its seed after a load", LANE_INDEX);

  a_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_i && advance_i |=> state_q == ref_steps(
      $past(state_q)
  ))
  else $error("dnb_phy_scrambler: lane %0d advance differs from the serial reference", LANE_INDEX);

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load_i && !advance_i |=> $stable(
      state_q
  ))
  else $error("dnb_phy_scrambler: lane %0d LFSR moved without an advance", LANE_INDEX);

  a_keystream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ks_ok())
  else $error("dnb_phy_scrambler: lane %0d keystream is not the serial output", LANE_INDEX);

endmodule
