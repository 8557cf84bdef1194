// dnb_prot_rx_rsp_chk: assertions for dnb_prot_rx_rsp, bound from dnb_prot_rx_bind.
//
// Checks: subordinate-port B and R hold valid with a stable payload until ready (AXI4); a B
//   (from an item or the drain) is offered only when its output register takes it, so none is
//   lost while BREADY is low; an R beat offered and not taken is offered again unchanged; the
//   R group's beats left within 1..8 and the drain's beats left within 1..256; the drain
//   answers only in drain mode, a write only once every tracked write has its W beats; reads
//   and writes drained apart: a write is answered whenever the B output register has room
//   and a read whenever no drained read is still sending, whatever the other side does, and
//   each waits a bounded number of cycles in which the SoC takes its channel (BREADY: 3, the
//   B output register's depth and a cycle; RREADY: the drained read ahead of it, up to 256
//   beats, and 3); hold_o
//   only with live_o low; at most one link-loss event per drain period. Items: no B or R beat
//   for the partner's responses while the tracker has no write or read outstanding; an R beat
//   from an item only inside an open group or with its own R header of at least one beat; a
//   lead only on a beat item. B and R apart: a B from the B queue is taken whenever the B output
//   register has room outside drain mode, whatever the R side does.
// Latency and handshakes: none; input-only module.
module dnb_prot_rx_rsp_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG      = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           IDW      = CFG.AXI_ID_BITS,
    localparam int unsigned           DW       = CFG.AXI_DATA_BITS,
    localparam int unsigned           BBits    = IDW + 2,
    localparam int unsigned           RBits    = IDW + DW + 3,
    localparam int unsigned           CntBits  = $clog2(dnb_pkg::MAX_GROUP_BEATS + 1),
    localparam int unsigned           BeatBits = 9
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                b_valid,
    input logic                b_ready,
    input logic [   BBits-1:0] b_payload,
    input logic                r_valid,
    input logic                r_ready,
    input logic [   RBits-1:0] r_payload,
    input logic                b_in_valid,
    input logic                b_in_ready,
    input logic                r_in_valid,
    input logic                r_in_ready,
    input logic [   RBits-1:0] r_in,
    input logic                grp_q,
    input logic [ CntBits-1:0] grp_rem_q,
    input logic                dg_busy_q,
    input logic [BeatBits-1:0] dg_rem_q,
    input logic                drain_mode,
    input logic                drain_answer,
    input logic                rd_drain_valid,
    input logic                wr_drain_valid,
    input logic                dg_take_rd,
    input logic                dg_take_wr,
    input logic                w_open_i,
    input logic                live_o,
    input logic                hold_o,
    input logic                err_linkloss_o,
    input logic                item_valid,
    input logic                item_hdr,
    input logic                item_lead,
    input logic                take_b,
    input logic                b_valid_i,
    input logic                take_beat,
    input logic                lead_beat,
    input logic [         3:0] lead_beats,
    input logic [         7:0] wr_count,
    input logic [         7:0] rd_count
);

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid && !b_ready |=> b_valid && $stable(
      b_payload
  ))
  else $error("dnb_prot_rx_rsp: BVALID dropped or B changed before BREADY");

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid && !r_ready |=> r_valid && $stable(
      r_payload
  ))
  else $error("dnb_prot_rx_rsp: RVALID dropped or R changed before RREADY");

  a_b_in_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_in_valid |-> b_in_ready)
  else $error("dnb_prot_rx_rsp: B offered to a full output register (it would be lost)");

  a_r_in_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_in_valid && !r_in_ready |=> r_in_valid && $stable(
      r_in
  ))
  else $error("dnb_prot_rx_rsp: R beat withdrawn or changed before its output register took it");

  a_grp_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grp_q |-> (grp_rem_q != '0) && (int'(grp_rem_q) <= int'(dnb_pkg::MAX_GROUP_BEATS)))
  else $error("dnb_prot_rx_rsp: R group with %0d beats left", grp_rem_q);

  a_drain_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dg_busy_q |-> (dg_rem_q != '0) && (dg_rem_q <= BeatBits'(256)))
  else $error("dnb_prot_rx_rsp: drained read with %0d beats left", dg_rem_q);

  a_drain_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (drain_answer -> drain_mode) && (dg_take_wr -> !w_open_i))
  else $error("dnb_prot_rx_rsp: drain answer outside drain mode, or a write before its W beats");

  // Reads and writes are drained apart: a SoC that holds RREADY until it sees BVALID (or
  // BREADY until RVALID), as AXI4 allows, still gets every answer.
  a_wr_drain_own_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_mode && wr_drain_valid && !w_open_i && b_in_ready |-> dg_take_wr)
  else $error("dnb_prot_rx_rsp: drained write held back although the B register has room");

  a_rd_drain_own_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_mode && rd_drain_valid && !dg_busy_q |-> dg_take_rd)
  else $error("dnb_prot_rx_rsp: drained read held back with no drained read sending");

  // Bounded waits, counted in SoC ready cycles of the request's own channel: a write waiting
  // for the drain (its W beats all in) sees at most WrWaitMax BREADY cycles before its B is
  // answered, a read at most RdWaitMax RREADY cycles.
  localparam int unsigned WrWaitMax = 3;
  localparam int unsigned RdWaitMax = 256 + 3;
  logic [8:0] wr_wait_q;
  logic [9:0] rd_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !(drain_mode && wr_drain_valid && !w_open_i) || dg_take_wr) begin
      wr_wait_q <= '0;
    end else if (b_ready && (wr_wait_q != '1)) begin
      wr_wait_q <= wr_wait_q + 9'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !(drain_mode && rd_drain_valid) || dg_take_rd) begin
      rd_wait_q <= '0;
    end else if (r_ready && (rd_wait_q != '1)) begin
      rd_wait_q <= rd_wait_q + 10'd1;
    end
  end

  a_wr_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_wait_q <= 9'(WrWaitMax))
  else $error("dnb_prot_rx_rsp: drained write unanswered after %0d BREADY cycles", wr_wait_q);

  a_rd_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_wait_q <= 10'(RdWaitMax))
  else $error("dnb_prot_rx_rsp: drained read not started after %0d RREADY cycles", rd_wait_q);

  a_hold_not_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |-> !live_o)
  else $error("dnb_prot_rx_rsp: hold_o with live_o high");

  // Reported a cycle after the response: the tracker's own checker tells the tag first.
  a_owed_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_b |=> ($past(wr_count) != '0))
  else $error("dnb_prot_rx_rsp: B received with no write outstanding");

  a_owed_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_beat |=> ($past(rd_count) != '0))
  else $error("dnb_prot_rx_rsp: R beat received with no read outstanding");

  a_b_own_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i && b_in_ready && !drain_mode |-> take_b)
  else $error("dnb_prot_rx_rsp: B held back although its output register has room");

  a_beat_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_beat |-> (grp_q && !lead_beat) || (!grp_q && lead_beat && (lead_beats != '0)))
  else $error("dnb_prot_rx_rsp: R beat outside its group");

  a_lead_beat_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_valid && item_lead |-> !item_hdr)
  else $error("dnb_prot_rx_rsp: header item with a lead slot");

  // One event per drain period: a checker-side flag remembers the period's event.
  logic logged_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !drain_mode) begin
      logged_q <= 1'b0;
    end else if (err_linkloss_o) begin
      logged_q <= 1'b1;
    end
  end

  a_one_loss_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_linkloss_o |-> !logged_q)
  else $error("dnb_prot_rx_rsp: two link-loss events in one drain period");

endmodule
