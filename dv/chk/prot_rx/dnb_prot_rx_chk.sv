// dnb_prot_rx_chk: assertions for dnb_prot_rx, bound from dnb_prot_rx_bind.
//
// Checks: every AXI channel the RX bridge drives (subordinate B and R, manager AW, W and AR,
//   stream out) holds valid with a stable payload until ready; an FDI received slot count is
//   within FLIT_SLOTS; live_o and hold_o are never high together.
// Latency and handshakes: none; input-only module.
module dnb_prot_rx_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned FSLOTS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned CNTW = $clog2(FSLOTS + 1),
    localparam int unsigned IDW = CFG.AXI_ID_BITS,
    localparam int unsigned DW = CFG.AXI_DATA_BITS,
    localparam int unsigned SDW = CFG.STREAM_DATA_BITS,
    localparam int unsigned BPay = IDW + 2,
    localparam int unsigned RPay = IDW + DW + 3,
    localparam int unsigned AxPay = dnb_cfg_pkg::tag_bits(CFG) + CFG.AXI_ADDR_BITS + 29,
    localparam int unsigned WPay = DW + DW / 8 + 1,
    localparam int unsigned TPay = SDW + SDW / 8 + 1 + CFG.STREAM_DEST_BITS + CFG.STREAM_USER_BITS
) (
    input logic                       clk_a_i,
    input logic                       rst_a_ni,
    input logic                       clk_l_i,
    input logic                       rst_l_ni,
    input logic                       live_o,
    input logic                       hold_o,
    // Channel valid, ready and payload (payload packed per channel)
    input logic                       b_valid,
    input logic                       b_ready,
    input logic [ BPay-1:0]           b_payload,
    input logic                       r_valid,
    input logic                       r_ready,
    input logic [ RPay-1:0]           r_payload,
    input logic                       aw_valid,
    input logic                       aw_ready,
    input logic [AxPay-1:0]           aw_payload,
    input logic                       ar_valid,
    input logic                       ar_ready,
    input logic [AxPay-1:0]           ar_payload,
    input logic                       w_valid,
    input logic                       w_ready,
    input logic [ WPay-1:0]           w_payload,
    input logic                       t_valid,
    input logic                       t_ready,
    input logic [ TPay-1:0]           t_payload,
    input logic [  NCL-1:0][CNTW-1:0] rx_count
);

  a_b_stable :
  assert property (@(posedge clk_a_i) disable iff (!rst_a_ni)
    b_valid && !b_ready |=> b_valid && $stable(
      b_payload
  ))
  else $error("dnb_prot_rx: B valid dropped or payload changed before ready");

  a_r_stable :
  assert property (@(posedge clk_a_i) disable iff (!rst_a_ni)
    r_valid && !r_ready |=> r_valid && $stable(
      r_payload
  ))
  else $error("dnb_prot_rx: R valid dropped or payload changed before ready");

  a_aw_stable :
  assert property (@(posedge clk_a_i) disable iff (!rst_a_ni)
    aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_payload
  ))
  else $error("dnb_prot_rx: AW valid dropped or payload changed before ready");

  a_ar_stable :
  assert property (@(posedge clk_a_i) disable iff (!rst_a_ni)
    ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_payload
  ))
  else $error("dnb_prot_rx: AR valid dropped or payload changed before ready");

  a_w_stable :
  assert property (@(posedge clk_a_i) disable iff (!rst_a_ni)
    w_valid && !w_ready |=> w_valid && $stable(
      w_payload
  ))
  else $error("dnb_prot_rx: W valid dropped or payload changed before ready");

  a_t_stable :
  assert property (@(posedge clk_a_i) disable iff (!rst_a_ni)
    t_valid && !t_ready |=> t_valid && $stable(
      t_payload
  ))
  else $error("dnb_prot_rx: stream TVALID dropped or payload changed before TREADY");

  a_live_hold :
  assert property (@(posedge clk_a_i) disable iff (!rst_a_ni) !(live_o && hold_o))
  else $error("dnb_prot_rx: live_o and hold_o both high");

  for (genvar c = 0; c < NCL; c++) begin : g_class
    a_rx_count :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni) int'(rx_count[c]) <= int'(FSLOTS))
    else $error("dnb_prot_rx: class %0d received more than FLIT_SLOTS slots", c);
  end

endmodule
