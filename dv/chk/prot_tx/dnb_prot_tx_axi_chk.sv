// dnb_prot_tx_axi_chk: assertions for dnb_prot_tx_axi, bound from dnb_prot_tx_bind.
//
// Checks: the request item output holds valid with a stable payload until ready; a tracker
//   allocation is requested only when its header FIFO and the strobe information FIFO have
//   room; counts in range: open and dead W bursts (dead ones among the open ones), dead header
//   FIFO entries within each FIFO's occupancy, W beats owed by tracked writes within two
//   OUTSTANDING windows, strobe information entries within the FIFO; a dead header leaves no
//   item. Lead slots: a header item has none; a beat item at most the class's maximum, an AW
//   only as the first lead slot and only on its burst's first beat, the rest WS slots in part
//   order, one per strobe part, and only on a beat whose strobe is not the implied one. A
//   staged beat with no AW out is its burst's first beat, and its AW is waiting.
// Latency and handshakes: none; input-only module.
module dnb_prot_tx_axi_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG       = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           DW        = CFG.AXI_DATA_BITS,
    localparam int unsigned           ML        = dnb_pkg::MAX_LEAD_SLOTS,
    localparam int unsigned           LW        = dnb_pkg::LEAD_COUNT_BITS,
    localparam int unsigned           SB        = dnb_cfg_pkg::SLOT_BITS,
    localparam int unsigned           InfoDepth = 2 * CFG.OUTSTANDING,
    localparam int unsigned           BurstBits = 10,
    localparam int unsigned           OwedBits  = 10
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              item_valid_o,
    input logic                                              item_ready_i,
    input logic                                              item_hdr_o,
    input logic        [                     DW-1:0]         item_data_o,
    input logic        [                     LW-1:0]         item_lead_count_o,
    input logic        [                     ML-1:0][SB-1:0] item_lead_o,
    input logic                                              aw_alloc,
    input logic                                              ar_alloc,
    input logic                                              awh_in_ready,
    input logic                                              arh_in_ready,
    input logic                                              info_in_ready,
    input logic        [$clog2(InfoDepth + 1) - 1:0]         info_count,
    input logic        [              BurstBits-1:0]         bursts_q,
    input logic        [              BurstBits-1:0]         dead_q,
    input logic        [                        1:0]         awh_count,
    input logic        [                        1:0]         arh_count,
    input logic        [                        1:0]         awh_dead_q,
    input logic        [                        1:0]         arh_dead_q,
    input logic signed [               OwedBits-1:0]         owed_q,
    input logic                                              awh_valid,
    input logic                                              awh_dead,
    input logic                                              arh_dead,
    input logic                                              hold_q,
    input logic                                              out_in_valid,
    input logic                                              sel_w,
    input logic                                              sel_aw,
    input logic                                              sel_ar,
    input logic                                              sel_lead_aw,
    input logic                                              wf_valid,
    input logic                                              wf_first,
    input logic                                              wf_partial
);
  import dnb_pkg::*;

  localparam int N = int'(CFG.OUTSTANDING);
  localparam int NParts = int'(dnb_cfg_pkg::strb_slots(CFG));
  localparam int LS = int'(class_lead_slots(int'(CL_REQ)));

  a_item_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o && !item_ready_i |=>
      item_valid_o && $stable(
      item_hdr_o
  ) && $stable(
      item_data_o
  ) && $stable(
      item_lead_count_o
  ) && $stable(
      item_lead_o
  ))
  else $error("dnb_prot_tx_axi: request item dropped or changed before ready");

  a_alloc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (aw_alloc -> (awh_in_ready && info_in_ready)) && (ar_alloc -> arh_in_ready))
  else $error("dnb_prot_tx_axi: tracker allocation without header or strobe FIFO room");

  a_info_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(info_count) <= int'(InfoDepth))
  else $error("dnb_prot_tx_axi: %0d strobe information entries", info_count);

  a_bursts_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(bursts_q) <= 2 * N) && (dead_q <= bursts_q))
  else $error("dnb_prot_tx_axi: open W bursts %0d, dead %0d", bursts_q, dead_q);

  a_dead_hdr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (awh_dead_q <= awh_count) && (arh_dead_q <= arh_count))
  else $error("dnb_prot_tx_axi: more dead headers than headers queued");

  a_owed_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(owed_q) <= N) && (int'(owed_q) >= -2 * N))
  else $error("dnb_prot_tx_axi: W bursts owed %0d out of range", owed_q);

  // A dead header is consumed without an item, unless it was already offered (held).
  a_dead_hdr_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hold_q && ((sel_aw && awh_dead) || (sel_ar && arh_dead) || (sel_lead_aw && awh_dead))
      |-> !out_in_valid)
  else $error("dnb_prot_tx_axi: a dead AW or AR header was offered to the link");

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({sel_w, sel_aw, sel_ar}))
  else $error("dnb_prot_tx_axi: more than one item source selected");

  // With no AW out for an unfinished burst, the staged beat starts the next burst, whose AW
  // waits at the AW FIFO's head.
  a_staged_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wf_valid && (bursts_q == '0) |-> wf_first && awh_valid)
  else $error("dnb_prot_tx_axi: a staged beat with no AW out is not its burst's first");

  a_lead_aw_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_lead_aw |-> wf_first)
  else $error("dnb_prot_tx_axi: an AW leads a beat that is not its burst's first");

  // An AW never waits while no beat is staged and nothing else is chosen.
  a_aw_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awh_valid && !wf_valid && !sel_ar |-> sel_aw)
  else $error("dnb_prot_tx_axi: an AW waits with no W beat staged");

  // Lead slots of the item offered, from its payload.
  logic          aw_first;
  logic [LW-1:0] ws_lead;
  logic          ws_ok;

  assign aw_first = (int'(item_lead_count_o) > 0) && (item_lead_o[0][3:0] == 4'(MSG_AW));
  assign ws_lead  = item_lead_count_o - LW'(aw_first);

  always_comb begin
    ws_ok = 1'b1;
    for (int k = 0; k < ML; k++) begin
      if ((k >= int'(aw_first)) && (k < int'(item_lead_count_o))) begin
        if ((item_lead_o[k][3:0] != 4'(MSG_WS)) ||
            (int'(item_lead_o[k][127:124]) != k - int'(aw_first))) begin
          ws_ok = 1'b0;
        end
      end
    end
  end

  a_hdr_no_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o && item_hdr_o |-> (item_lead_count_o == '0) &&
      (item_data_o[3:0] inside {4'(MSG_AW), 4'(MSG_AR)}))
  else $error("dnb_prot_tx_axi: header item with lead slots or of another message");

  a_lead_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o && !item_hdr_o |-> (int'(item_lead_count_o) <= LS))
  else $error("dnb_prot_tx_axi: %0d lead slots, above the class's maximum", item_lead_count_o);

  a_lead_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o && !item_hdr_o |-> ws_ok && (aw_first == sel_lead_aw) &&
      ((ws_lead == '0) || (int'(ws_lead) == NParts)) && ((ws_lead != '0) == wf_partial))
  else $error("dnb_prot_tx_axi: beat item lead slots out of order or not the beat's own");

endmodule
