// dnb_prot_rx_stream_chk: assertions for dnb_prot_rx_stream, bound from dnb_prot_rx_bind.
//
// Checks: m_axis holds TVALID with a stable payload until TREADY; the group's beats left
//   within 1..8; no item is acted on while the link is down or open packets are being closed;
//   an abort beat only while closing and only for an open TDEST; closing ends only with no
//   packet open; a beat is offered only when the output register takes it. Items: a beat only
//   inside an open group or with its own SH header of at least one beat; a lead only on a
//   beat item; TLAST only on a group's final beat, with TKEEP contiguous from byte 0 (or all
//   zero: the abort beat); every other beat with TKEEP all ones.
// Latency and handshakes: none; input-only module.
module dnb_prot_rx_stream_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG     = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           DW      = CFG.STREAM_DATA_BITS,
    localparam int unsigned           DB      = CFG.STREAM_DEST_BITS,
    localparam int unsigned           NDest   = 1 << DB,
    localparam int unsigned           OutBits = DW + DW / 8 + 1 + DB + CFG.STREAM_USER_BITS,
    localparam int unsigned           CntBits = $clog2(dnb_pkg::MAX_GROUP_BEATS + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               link_up_i,
    input logic               t_valid,
    input logic               t_ready,
    input logic [OutBits-1:0] t_payload,
    input logic               grp_q,
    input logic [CntBits-1:0] rem_q,
    input logic               take_hdr,
    input logic               take_beat,
    input logic               take_bad,
    input logic               closing_q,
    input logic               close_beat,
    input logic [  NDest-1:0] open_q,
    input logic [     DB-1:0] scan_q,
    input logic               out_in_valid,
    input logic               out_ready,
    input logic               item_valid,
    input logic               item_hdr,
    input logic               item_lead,
    input logic               lead_beat,
    input logic [        3:0] lead_beats,
    input logic               final_beat,
    input logic               o_last,
    input logic [   DW/8-1:0] o_keep
);

  a_t_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t_valid && !t_ready |=> t_valid && $stable(
      t_payload
  ))
  else $error("dnb_prot_rx_stream: TVALID dropped or beat changed before TREADY");

  a_rem_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grp_q |-> (rem_q != '0) && (int'(rem_q) <= int'(dnb_pkg::MAX_GROUP_BEATS)))
  else $error("dnb_prot_rx_stream: group with %0d beats left", rem_q);

  a_no_take_closing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!link_up_i || closing_q) |-> !(take_hdr || take_beat || take_bad))
  else $error("dnb_prot_rx_stream: stream item acted on while the link is down or closing");

  a_abort_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_beat |-> closing_q && open_q[scan_q] && !take_beat)
  else $error("dnb_prot_rx_stream: abort beat for TDEST %0d with no packet open", scan_q);

  a_close_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      closing_q
  ) |-> ($past(
      open_q
  ) == '0))
  else $error("dnb_prot_rx_stream: closing ended with a packet still open");

  a_beat_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_beat |-> (grp_q && !lead_beat) || (!grp_q && lead_beat && (lead_beats != '0)))
  else $error("dnb_prot_rx_stream: stream beat outside its group");

  a_lead_beat_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_valid && item_lead |-> !item_hdr)
  else $error("dnb_prot_rx_stream: header item with a lead slot");

  // A contiguous TKEEP from byte 0 plus one is a power of two.
  logic [DW/8:0] keep_next;

  assign keep_next = {1'b0, o_keep} + 1'b1;

  a_last_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_beat |-> (o_last ? (final_beat && ((keep_next & (keep_next - 1'b1)) == '0) &&
                             (o_keep != '0)) : (o_keep == '1)))
  else $error("dnb_prot_rx_stream: TLAST %0d with TKEEP %0h", o_last, o_keep);

  a_out_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_in_valid |-> out_ready)
  else $error("dnb_prot_rx_stream: beat offered to a full output register (it would be lost)");

endmodule
