// dnb_prot_tx_rsp_chk: assertions for dnb_prot_tx_rsp, bound from dnb_prot_tx_bind.
//
// Checks: the R item and B item outputs hold valid with a stable payload until ready; owed and
//   stale counts per tag in range (stale never above owed, owed within two OUTSTANDING
//   windows); no response leaves for a tag with nothing owed; while the link is up a fresh
//   message (not one already offered) is sent only when its tag has no stale request, and
//   dropped only when it has; the beats left of an R message after its first within 1..7.
//   Items: every R output item is a beat item with at most one lead slot, an R header (B
//   items have their own output).
// Latency and handshakes: none; input-only module.
module dnb_prot_tx_rsp_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG     = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           DW      = CFG.AXI_DATA_BITS,
    localparam int unsigned           N       = CFG.OUTSTANDING,
    localparam int unsigned           NTG     = dnb_cfg_pkg::tag_count(CFG),
    localparam int unsigned           TW      = dnb_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           OwBits  = $clog2(2 * N + 1),
    localparam int unsigned           CntBits = $clog2(dnb_pkg::MAX_GROUP_BEATS + 1)
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            link_up_i,
    input logic                                            item_valid_o,
    input logic                                            item_ready_i,
    input logic                                            item_hdr_o,
    input logic [                      DW-1:0]             item_data_o,
    input logic [dnb_pkg::LEAD_COUNT_BITS-1:0]             item_lead_count_o,
    input logic [  dnb_cfg_pkg::SLOT_BITS-1:0]             item_lead_o,
    input logic                                            b_item_valid_o,
    input logic                                            b_item_ready_i,
    input logic [                      TW+1:0]             b_item,
    input logic                                            b_dead,
    input logic                                            b_hold_q,
    input logic [                     NTG-1:0][OwBits-1:0] wr_owed_q,
    input logic [                     NTG-1:0][OwBits-1:0] wr_stale_q,
    input logic [                     NTG-1:0][OwBits-1:0] rd_owed_q,
    input logic [                     NTG-1:0][OwBits-1:0] rd_stale_q,
    input logic                                            b_done,
    input logic                                            r_done,
    input logic [                      TW-1:0]             b_tag,
    input logic [                      TW-1:0]             d_tag,
    input logic                                            msg_drop,
    input logic                                            hold_q,
    input logic                                            busy_q,
    input logic [                 CntBits-1:0]             rem_q
);
  localparam int LS = int'(dnb_pkg::class_lead_slots(int'(dnb_pkg::CL_RSP)));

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
  else $error("dnb_prot_tx_rsp: response item dropped or changed before ready");

  a_b_item_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_item_valid_o && !b_item_ready_i |=> b_item_valid_o && $stable(
      b_item
  ))
  else $error("dnb_prot_tx_rsp: B item dropped or changed before ready");

  logic r_item_ok;

  assign r_item_ok = (int'(item_lead_count_o) <= LS) &&
      ((item_lead_count_o == '0) || (item_lead_o[3:0] == 4'(dnb_pkg::MSG_R)));

  a_item_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_valid_o |-> !item_hdr_o && r_item_ok)
  else $error("dnb_prot_tx_rsp: item with a wrong header or lead slot count");

  // A message's first beat carries its header: a plain beat item only while a message is open.
  a_beat_in_msg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o && !item_hdr_o && (item_lead_count_o == '0) |-> busy_q)
  else $error("dnb_prot_tx_rsp: R beat item outside a message");

  for (genvar t = 0; t < NTG; t++) begin : g_tag
    a_counts_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_stale_q[t] <= wr_owed_q[t]) && (rd_stale_q[t] <= rd_owed_q[t]) &&
      (int'(wr_owed_q[t]) <= 2 * int'(N)) && (int'(rd_owed_q[t]) <= 2 * int'(N)))
    else $error("dnb_prot_tx_rsp: tag %0d owed or stale count out of range", t);
  end

  a_b_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_done |-> (wr_owed_q[b_tag] != '0))
  else $error("dnb_prot_tx_rsp: B for tag %0d with no write owed", b_tag);

  a_r_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_done |-> (rd_owed_q[d_tag] != '0))
  else $error("dnb_prot_tx_rsp: last R for tag %0d with no read owed", d_tag);

  a_b_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_done && link_up_i && !b_hold_q |-> (b_dead == (wr_stale_q[b_tag] != '0)))
  else $error("dnb_prot_tx_rsp: B for tag %0d sent while stale, or dropped while fresh", b_tag);

  a_r_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_done && link_up_i && !hold_q |-> (msg_drop == (rd_stale_q[d_tag] != '0)))
  else $error("dnb_prot_tx_rsp: R for tag %0d sent while stale, or dropped while fresh", d_tag);

  a_rem_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q |-> (rem_q != '0) && (int'(rem_q) < int'(dnb_pkg::MAX_GROUP_BEATS)))
  else $error("dnb_prot_tx_rsp: R message with %0d beats left", rem_q);

endmodule
