// dnb_regs_chk: assertions on the register block's APB completer and its crossings. Bound into
// every dnb_regs by dv/chk/regs/dnb_regs_bind.sv; inputs only. The interrupt level crossing:
// irq_o equals the link-clock level once that has been steady for three APB cycles and the APB
// domain has been out of reset for as long (a reset of either domain leaves it following).
module dnb_regs_chk (
    input logic pclk_i,
    input logic prst_ni,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic lclk_i,
    input logic lrst_ni,
    input logic a_valid,
    input logic a_rsp_valid,
    input logic b_valid,
    input logic b_ready,
    input logic b_rsp_valid,
    input logic irq_l,
    input logic irq_o
);
  // PREADY only in an access phase.
  a_pready_in_access :
  assert property (@(posedge pclk_i) disable iff (!prst_ni) pready |-> (psel && penable));
  // PSLVERR only with PREADY.
  a_pslverr_with_pready :
  assert property (@(posedge pclk_i) disable iff (!prst_ni) pslverr && psel && penable |-> pready);
  // Every accepted access is answered exactly one link cycle later, on its own port.
  a_a_rsp :
  assert property (@(posedge lclk_i) disable iff (!lrst_ni) a_valid |=> a_rsp_valid);
  a_a_rsp_only :
  assert property (@(posedge lclk_i) disable iff (!lrst_ni) a_rsp_valid |-> $past(a_valid));
  a_b_rsp :
  assert property (@(posedge lclk_i) disable iff (!lrst_ni) (b_valid && b_ready) |=> b_rsp_valid);
  a_b_rsp_only :
  assert property (@(posedge lclk_i) disable iff (!lrst_ni) b_rsp_valid |-> $past(
      b_valid && b_ready
  ));
  // The two ports are never answered in the same cycle.
  a_one_rsp :
  assert property (@(posedge lclk_i) disable iff (!lrst_ni) !(a_rsp_valid && b_rsp_valid));

  // The level is sampled on the APB clock here (checker only, not a design path).
  logic [2:0] irq_l_hist;
  logic [2:0] prst_hist;
  always @(posedge pclk_i) begin
    irq_l_hist <= {irq_l_hist[1:0], irq_l};
    prst_hist  <= {prst_hist[1:0], prst_ni};
  end

  a_irq_follows :
  assert property (@(posedge pclk_i) disable iff (!prst_ni)
    (prst_hist == 3'b111) && (irq_l_hist == {3{irq_l}}) |-> (irq_o == irq_l))
  else $error("dnb_regs: irq_o does not follow the steady interrupt level");
endmodule
