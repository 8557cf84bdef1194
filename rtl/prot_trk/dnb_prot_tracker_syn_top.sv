// dnb_prot_tracker_syn_top: synthesis top of the request tracker (dnb_prot_tracker),
// for its layout alone (make pnr PNR_UNITS=prot_tracker).
// Kept with the unit: a change of its ports or interfaces is made here too. Flat ports,
// one per signal of each interface port's modport, named <port>_<signal>; no logic besides
// the unit: latency and handshakes are the unit's.
module dnb_prot_tracker_syn_top #(
    parameter string CONFIG = "RFCTL",
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG),
    localparam int unsigned TRK_IDW = CFG.AXI_ID_BITS,
    localparam int unsigned TRK_TW = dnb_cfg_pkg::tag_bits(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    // trk: dnb_trk_if.tracker
    input logic trk_wr_alloc_valid,
    input logic [TRK_IDW-1:0] trk_wr_alloc_id,
    input logic trk_wr_alloc_lock,
    input logic trk_rd_alloc_valid,
    input logic [TRK_IDW-1:0] trk_rd_alloc_id,
    input logic trk_rd_alloc_lock,
    input logic [7:0] trk_rd_alloc_len,
    input logic trk_wr_done,
    input logic [TRK_TW-1:0] trk_wr_done_tag,
    input logic trk_rd_beat,
    input logic [TRK_TW-1:0] trk_rd_beat_tag,
    input logic trk_rd_drain_ready,
    input logic trk_wr_drain_ready,
    output logic trk_wr_alloc_ready,
    output logic trk_wr_alloc_done,
    output logic [TRK_TW-1:0] trk_wr_alloc_tag,
    output logic trk_rd_alloc_ready,
    output logic trk_rd_alloc_done,
    output logic [TRK_TW-1:0] trk_rd_alloc_tag,
    output logic trk_rd_alloc_excl,
    output logic [TRK_IDW-1:0] trk_wr_done_id,
    output logic [TRK_IDW-1:0] trk_rd_beat_id,
    output logic trk_rd_beat_last,
    output logic trk_rd_drain_valid,
    output logic [TRK_IDW-1:0] trk_rd_drain_id,
    output logic [8:0] trk_rd_drain_beats,
    output logic trk_wr_drain_valid,
    output logic [TRK_IDW-1:0] trk_wr_drain_id,
    output logic trk_drain_empty,
    output logic [7:0] trk_wr_count,
    output logic [7:0] trk_rd_count
);

  dnb_trk_if #(.CFG(CFG)) trk ();

  assign trk.wr_alloc_valid = trk_wr_alloc_valid;
  assign trk.wr_alloc_id = trk_wr_alloc_id;
  assign trk.wr_alloc_lock = trk_wr_alloc_lock;
  assign trk.rd_alloc_valid = trk_rd_alloc_valid;
  assign trk.rd_alloc_id = trk_rd_alloc_id;
  assign trk.rd_alloc_lock = trk_rd_alloc_lock;
  assign trk.rd_alloc_len = trk_rd_alloc_len;
  assign trk.wr_done = trk_wr_done;
  assign trk.wr_done_tag = trk_wr_done_tag;
  assign trk.rd_beat = trk_rd_beat;
  assign trk.rd_beat_tag = trk_rd_beat_tag;
  assign trk.rd_drain_ready = trk_rd_drain_ready;
  assign trk.wr_drain_ready = trk_wr_drain_ready;
  assign trk_wr_alloc_ready = trk.wr_alloc_ready;
  assign trk_wr_alloc_done = trk.wr_alloc_done;
  assign trk_wr_alloc_tag = trk.wr_alloc_tag;
  assign trk_rd_alloc_ready = trk.rd_alloc_ready;
  assign trk_rd_alloc_done = trk.rd_alloc_done;
  assign trk_rd_alloc_tag = trk.rd_alloc_tag;
  assign trk_rd_alloc_excl = trk.rd_alloc_excl;
  assign trk_wr_done_id = trk.wr_done_id;
  assign trk_rd_beat_id = trk.rd_beat_id;
  assign trk_rd_beat_last = trk.rd_beat_last;
  assign trk_rd_drain_valid = trk.rd_drain_valid;
  assign trk_rd_drain_id = trk.rd_drain_id;
  assign trk_rd_drain_beats = trk.rd_drain_beats;
  assign trk_wr_drain_valid = trk.wr_drain_valid;
  assign trk_wr_drain_id = trk.wr_drain_id;
  assign trk_drain_empty = trk.drain_empty;
  assign trk_wr_count = trk.wr_count;
  assign trk_rd_count = trk.rd_count;

  dnb_prot_tracker #(
      .CFG(CFG)
  ) u_tracker (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .trk(trk)
  );

endmodule
