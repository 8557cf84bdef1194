// dnb_reset_handshake_chk: assertions for dnb_reset_handshake, bound from dnb_common_bind.
//
// Checks: a side's output is low in the cycle after each cycle of its own reset; its announce
//   rises only when it sees its mirror low; a side's output rises only if the other side's
//   output has been low at one of its edges after this side's latest reset cycle and after the
//   latest fall of the other side's announce as this side saw it (so every reset of either side
//   reaches both outputs before either leaves it).
// Latency and handshakes: none; input-only module. The cross-domain counts are simulation
//   variables read at the other clock's edges.
module dnb_reset_handshake_chk (
    // Signals of the checked cell
    input logic a_clk_i,
    input logic a_rst_ni,
    input logic a_rst_no,
    input logic a_ann_q,
    input logic a_sees_mir,
    input logic b_clk_i,
    input logic b_rst_ni,
    input logic b_rst_no,
    input logic b_ann_q,
    input logic b_sees_mir
);

  // Reset cycles of each side, and the count of the other side's reset cycles when a side's
  // output was last seen low at its own edge.
  longint unsigned a_rst_cycles;
  longint unsigned b_rst_cycles;
  longint unsigned a_low_at_b;  // b_rst_cycles when A's output was last low
  longint unsigned b_low_at_a;  // a_rst_cycles when B's output was last low
  bit a_rst_no_q;
  bit b_rst_no_q;

  initial begin
    a_rst_cycles = 0;
    b_rst_cycles = 0;
    a_low_at_b   = 0;
    b_low_at_a   = 0;
    a_rst_no_q   = 1'b0;
    b_rst_no_q   = 1'b0;
  end

  always @(posedge a_clk_i) begin
    if (!a_rst_ni) a_rst_cycles <= a_rst_cycles + 1;
    if (!a_rst_no) a_low_at_b <= b_rst_cycles;
    a_rst_no_q <= a_rst_no;
    if (a_rst_no && !a_rst_no_q && (b_low_at_a != a_rst_cycles))
      $error("dnb_reset_handshake: A leaves reset before B's output was low after A's reset");
  end

  always @(posedge b_clk_i) begin
    if (!b_rst_ni) b_rst_cycles <= b_rst_cycles + 1;
    if (!b_rst_no) b_low_at_a <= a_rst_cycles;
    b_rst_no_q <= b_rst_no;
    if (b_rst_no && !b_rst_no_q && (a_low_at_b != b_rst_cycles))
      $error("dnb_reset_handshake: B leaves reset before A's output was low after B's reset");
  end

  a_a_out_low :
  assert property (@(posedge a_clk_i) !a_rst_ni |=> !a_rst_no)
  else $error("dnb_reset_handshake: A's output high after a cycle of A's reset");

  a_b_out_low :
  assert property (@(posedge b_clk_i) !b_rst_ni |=> !b_rst_no)
  else $error("dnb_reset_handshake: B's output high after a cycle of B's reset");

  a_a_announce :
  assert property (@(posedge a_clk_i) a_rst_ni && !a_ann_q ##1 a_ann_q |-> $past(!a_sees_mir))
  else $error("dnb_reset_handshake: A announces before seeing its mirror low");

  a_b_announce :
  assert property (@(posedge b_clk_i) b_rst_ni && !b_ann_q ##1 b_ann_q |-> $past(!b_sees_mir))
  else $error("dnb_reset_handshake: B announces before seeing its mirror low");

endmodule
