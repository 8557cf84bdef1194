// dnb_prot_rx_req_chk: assertions for dnb_prot_rx_req, bound from dnb_prot_rx_bind.
//
// Checks: manager-port AW, W and AR hold valid with a stable payload until ready (AXI4); a W
//   beat is offered only with a burst queued and its beat number within the burst's length;
//   dead bursts within the queued ones; WLAST exactly on the burst's last beat; an item is
//   taken whole, only when every channel it feeds has room (AW queue and burst queue, AR, W
//   with a burst to belong to); its lead within 1 + WS slots; no item is taken while the link
//   is down. Beats owed: a checker-side count of the W beats the queued bursts still owe (AW
//   lengths in, W beats out) stays within OUTSTANDING x 256, is zero exactly when no burst is
//   queued, and no W beat goes out with none owed.
// Latency and handshakes: none; input-only module.
module dnb_prot_rx_req_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned BurstBits = $clog2(CFG.OUTSTANDING + 1),
    localparam int unsigned BeatBits = 9,
    localparam int unsigned AwBits = dnb_cfg_pkg::tag_bits(CFG) + CFG.AXI_ADDR_BITS + 29
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                link_up_i,
    input logic                                aw_valid,
    input logic                                aw_ready,
    input logic [                  AwBits-1:0] aw_payload,
    input logic                                ar_valid,
    input logic                                ar_ready,
    input logic [                  AwBits-1:0] ar_payload,
    input logic                                w_valid,
    input logic                                w_ready,
    input logic                                w_last,
    input logic                                w_in_valid,
    input logic                                w_in_last,
    input logic                                bq_valid,
    input logic [                         7:0] bq_len,
    input logic [               BurstBits-1:0] bq_count,
    input logic [                BeatBits-1:0] beat_q,
    input logic [               BurstBits-1:0] dead_q,
    input logic                                take_aw,
    input logic                                take_ar,
    input logic                                take_w,
    input logic                                aw_in_ready,
    input logic                                ar_in_ready,
    input logic                                w_in_ready,
    input logic                                dead_mode,
    input logic [                         7:0] aw_len,
    input logic                                bq_room,
    input logic                                item_valid,
    input logic                                item_hdr,
    input logic [dnb_pkg::LEAD_COUNT_BITS-1:0] item_lead_count,
    input logic                                item_taken
);

  localparam int unsigned Lead = 1 + dnb_cfg_pkg::strb_slots(CFG);
  localparam int unsigned OwedBits = BurstBits + BeatBits;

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

  a_take_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take_aw -> aw_in_ready && bq_room) && (take_ar -> ar_in_ready) &&
    (take_w -> w_in_ready && !dead_mode && ((bq_count != '0) || take_aw)))
  else $error("dnb_prot_rx_req: item taken while a channel it feeds had no room");

  a_lead_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid |-> (int'(item_lead_count) <= int'(Lead)) && (!item_hdr || (item_lead_count == '0)))
  else $error("dnb_prot_rx_req: request item with %0d lead slots", item_lead_count);

  // W beats owed by the queued bursts, counted here from the AW lengths and the W beats sent.
  logic [OwedBits-1:0] owed_q;
  logic                w_sent;

  assign w_sent = w_in_valid && w_in_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (take_aw ? OwedBits'(aw_len) + OwedBits'(1) : '0) - OwedBits'(w_sent);
    end
  end

  a_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (w_sent -> (owed_q != '0) || take_aw) && ((owed_q == '0) == (bq_count == '0)) &&
    (int'(owed_q) <= int'(CFG.OUTSTANDING) * 256))
  else $error("dnb_prot_rx_req: %0d W beats owed with %0d bursts queued", owed_q, bq_count);

  a_no_take_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up_i |-> !item_taken)
  else $error("dnb_prot_rx_req: request item acted on while the link is down");

endmodule
