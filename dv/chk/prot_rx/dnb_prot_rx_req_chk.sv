// dnb_prot_rx_req_chk: assertions for dnb_prot_rx_req, bound from dnb_prot_rx_bind.
//
// Checks: manager-port AW, W and AR hold valid with a stable payload until ready (AXI4); a W
//   beat is offered only with a burst queued and its beat number within the burst's length;
//   dead bursts within the queued ones; WLAST exactly on the burst's last beat; an AW item is
//   taken only with burst-queue room; no item is taken while the link is down.
// Latency and handshakes: none; input-only module.
module dnb_prot_rx_req_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned BurstBits = $clog2(CFG.OUTSTANDING + 1),
    localparam int unsigned BeatBits = 9,
    localparam int unsigned AwBits = dnb_cfg_pkg::tag_bits(CFG) + CFG.AXI_ADDR_BITS + 29
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 link_up_i,
    input logic                 aw_valid,
    input logic                 aw_ready,
    input logic [   AwBits-1:0] aw_payload,
    input logic                 ar_valid,
    input logic                 ar_ready,
    input logic [   AwBits-1:0] ar_payload,
    input logic                 w_valid,
    input logic                 w_ready,
    input logic                 w_last,
    input logic                 w_in_valid,
    input logic                 w_in_last,
    input logic                 bq_valid,
    input logic [          7:0] bq_len,
    input logic [BurstBits-1:0] bq_count,
    input logic [ BeatBits-1:0] beat_q,
    input logic [BurstBits-1:0] dead_q,
    input logic                 take_aw,
    input logic                 bq_room,
    input logic                 item_taken
);

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_payload
  ))
  else $error("dnb_prot_rx_req: AWVALID dropped or AW changed before AWREADY");

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_payload
  ))
  else $error("dnb_prot_rx_req: ARVALID dropped or AR changed before ARREADY");

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid && !w_ready |=> w_valid && $stable(
      w_last
  ))
  else $error("dnb_prot_rx_req: WVALID dropped before WREADY");

  a_w_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_in_valid |-> bq_valid && (beat_q <= BeatBits'(bq_len)) &&
                   (w_in_last == (beat_q == BeatBits'(bq_len))))
  else $error("dnb_prot_rx_req: W beat %0d outside its burst of %0d", beat_q, bq_len + 1);

  a_dead_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dead_q <= bq_count) && (int'(bq_count) <= int'(CFG.OUTSTANDING)))
  else $error("dnb_prot_rx_req: %0d dead bursts of %0d queued", dead_q, bq_count);

  a_aw_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_aw |-> bq_room)
  else $error("dnb_prot_rx_req: AW taken with the burst queue full");

  a_no_take_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up_i |-> !item_taken)
  else $error("dnb_prot_rx_req: request item acted on while the link is down");

endmodule
