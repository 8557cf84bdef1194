// dnb_prot_tx_stream_chk: assertions for dnb_prot_tx_stream, bound from dnb_prot_tx_bind.
//
// Checks: the stream item output holds valid with a stable payload until ready; every item is
//   a beat item, a message's first led by its SH header (one lead slot, the class's maximum)
//   and the others plain, only inside a message; the beats left of a message after its first
//   within 1..7; a TDEST is never both open and cut; a message of a cut TDEST never reaches
//   the link; a cycle with live_i low leaves no TDEST open.
// Latency and handshakes: none; input-only module.
module dnb_prot_tx_stream_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG     = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           DW      = CFG.STREAM_DATA_BITS,
    localparam int unsigned           KB      = CFG.STREAM_DEST_BITS,
    localparam int unsigned           NDest   = 1 << KB,
    localparam int unsigned           CntBits = $clog2(dnb_pkg::MAX_GROUP_BEATS + 1)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                live_i,
    input logic                                item_valid_o,
    input logic                                item_ready_i,
    input logic                                item_hdr_o,
    input logic [                      DW-1:0] item_data_o,
    input logic [dnb_pkg::LEAD_COUNT_BITS-1:0] item_lead_count_o,
    input logic [  dnb_cfg_pkg::SLOT_BITS-1:0] item_lead_o,
    input logic                                busy_q,
    input logic [                 CntBits-1:0] rem_q,
    input logic [                   NDest-1:0] open_q,
    input logic [                   NDest-1:0] cut_q,
    input logic                                desc_take,
    input logic                                sel_dead,
    input logic                                hold_q,
    input logic [                      KB-1:0] d_dest
);

  localparam int LS = int'(dnb_pkg::class_lead_slots(int'(dnb_pkg::CL_STR)));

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
  else $error("dnb_prot_tx_stream: stream item dropped or changed before ready");

  a_item_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o |-> !item_hdr_o &&
      (int'(item_lead_count_o) <= LS) &&
      ((item_lead_count_o == '0) ? busy_q : (!busy_q && (item_lead_o[3:0] == 4'(dnb_pkg::MSG_SH)))))
  else $error("dnb_prot_tx_stream: stream item with a wrong lead slot or outside a message");

  a_rem_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q |-> (rem_q != '0) && (int'(rem_q) < int'(dnb_pkg::MAX_GROUP_BEATS)))
  else $error("dnb_prot_tx_stream: message with %0d beats left", rem_q);

  a_open_cut_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (open_q & cut_q) == '0)
  else $error("dnb_prot_tx_stream: a TDEST is both open and cut");

  a_cut_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_take && !hold_q && cut_q[d_dest] |-> sel_dead)
  else $error("dnb_prot_tx_stream: message of cut TDEST %0d sent", d_dest);

  // A cycle with live_i low leaves no TDEST open, unless a held message went out in it.
  a_none_open_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !live_i && !(desc_take && !sel_dead) |=> (open_q == '0))
  else $error("dnb_prot_tx_stream: a TDEST still open after the link stopped");

endmodule
