// dnb_ltsm_lanes_chk: assertions for dnb_ltsm_lanes, bound from dnb_ltsm_bind.
//
// Checks: the applied failed-lane masks of both directions only grow within a training: they
//   change only on a clear (RESET), on the MB_REPAIRMB application (which sets them to the
//   MB_REPAIRMB findings) and on the MT_REPAIR application (which only adds lanes); the
//   findings of the DATATRAIN check are empty after their clear; the decisions are consistent
//   (full width possible implies half width possible).
// Latency and handshakes: none; input-only module.
module dnb_ltsm_lanes_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           M   = CFG.NUM_MODULES,
    localparam int unsigned           PL  = dnb_cfg_pkg::phy_lanes(CFG)
) (
    // Clock and reset of the checked module
    input logic                 clk_i,
    input logic                 rst_ni,
    // Strobes
    input logic                 clear_i,
    input logic                 apply_rm_i,
    input logic                 apply_dt_i,
    input logic                 dt_clear_i,
    // Masks
    input logic [M-1:0][PL-1:0] rm_local_q,
    input logic [M-1:0][PL-1:0] rm_part_q,
    input logic [M-1:0][PL-1:0] dt_local_q,
    input logic [M-1:0][PL-1:0] dt_part_q,
    input logic [M-1:0][PL-1:0] rx_fail_q,
    input logic [M-1:0][PL-1:0] tx_fail_q,
    // Decisions
    input logic                 full_ok_o,
    input logic                 half_ok_o
);

  a_masks_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && !apply_rm_i && !apply_dt_i |=> $stable(
      rx_fail_q
  ) && $stable(
      tx_fail_q
  ))
  else $error("dnb_ltsm_lanes: a failed-lane mask changed without an application");

  a_dt_adds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && !apply_rm_i && apply_dt_i |=> ((rx_fail_q & $past(
      rx_fail_q
  )) == $past(
      rx_fail_q
  )) && ((tx_fail_q & $past(
      tx_fail_q
  )) == $past(
      tx_fail_q
  )))
  else $error("dnb_ltsm_lanes: the MT_REPAIR application removed a failed lane");

  a_rm_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && apply_rm_i |=> (rx_fail_q == $past(
      rm_local_q
  )) && (tx_fail_q == $past(
      rm_part_q
  )))
  else $error("dnb_ltsm_lanes: the MB_REPAIRMB application is not the MB_REPAIRMB findings");

  a_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> (rx_fail_q == '0) && (tx_fail_q == '0))
  else $error("dnb_ltsm_lanes: masks not cleared");

  a_dt_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dt_clear_i |=> (dt_local_q == '0) && (dt_part_q == '0))
  else $error("dnb_ltsm_lanes: DATATRAIN findings not cleared on entry");

  a_full_implies_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_ok_o |-> half_ok_o)
  else $error("dnb_ltsm_lanes: full width possible but half width not");

endmodule
