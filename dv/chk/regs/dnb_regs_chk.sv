// dnb_regs_chk: assertions on the register block's APB completer and its crossings. Bound into
// every dnb_regs by dv/chk/regs/dnb_regs_bind.sv; inputs only.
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
    input logic b_rsp_valid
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
endmodule
