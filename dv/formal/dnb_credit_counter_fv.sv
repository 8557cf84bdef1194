// dnb_credit_counter_fv: formal harness of dnb_credit_counter (SymbiYosys, credit_counter.sby).
//
// Function: free take and give amounts drive the counter; an independent shadow counts the
//   credits taken and not yet returned. Proved: the count never goes negative (no wrap below
//   zero), never above POOL, always equals POOL minus the credits out, and full_o is set
//   exactly at POOL. Assumed, as the counter's users promise: reset in the first cycle, take_i
//   at most the count, give_i at most the credits taken in earlier cycles. clear_i at any time
//   (all credits back). The same properties are concurrent SVA in dnb_credit_counter_chk.
module dnb_credit_counter_fv #(
    parameter  int unsigned POOL        = 5,
    parameter  int unsigned TAKE_BITS   = 2,
    parameter  int unsigned RETURN_BITS = 3,
    localparam int unsigned CountBits   = $clog2(POOL + 1)
) (
    // Clock and free inputs
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   clear_i,
    input logic [  TAKE_BITS-1:0] take_i,
    input logic [RETURN_BITS-1:0] give_i
);

  // Wide enough that the shadow itself never wraps.
  localparam int unsigned OutBits = CountBits + 2;

  logic [CountBits-1:0] avail;
  logic                 full;
  logic [  OutBits-1:0] out_q;  // credits taken and not yet returned
  logic                 init_q = 1'b1;

  dnb_credit_counter #(
      .POOL       (POOL),
      .COUNT_BITS (CountBits),
      .TAKE_BITS  (TAKE_BITS),
      .RETURN_BITS(RETURN_BITS)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .take_i (take_i),
      .give_i (give_i),
      .avail_o(avail),
      .full_o (full)
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      out_q <= '0;
    end else begin
      out_q <= out_q + OutBits'(take_i) - OutBits'(give_i);
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (!init_q && rst_ni && !clear_i) begin
      assume (OutBits'(take_i) + out_q <= OutBits'(POOL));
      assume (OutBits'(give_i) <= out_q);
    end
    if (!init_q && rst_ni) begin
      assert (avail <= CountBits'(POOL));
      assert ((OutBits'(avail) + out_q) == OutBits'(POOL));
      assert (full == (avail == CountBits'(POOL)));
    end
  end

endmodule
