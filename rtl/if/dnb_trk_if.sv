// dnb_trk_if: the protocol layer's request tracker (dnb_prot_tracker, AXI clock domain), shared
// by the TX bridge (allocation) and the RX bridge (completion and link-loss drain).
//  - wr_alloc / rd_alloc: valid/ready into the tracker's request register; the tracker
//    allocates it in a later cycle from registers and then pulses wr_alloc_done / rd_alloc_done
//    with the tag on wr_alloc_tag / rd_alloc_tag (ready and the answer depend on registers
//    only, no path from the request inputs). rd_alloc_len is the read's AXI LEN;
//    wr_alloc_lock / rd_alloc_lock mark an exclusive access (AxLOCK), whose read and write of
//    one ID take the same tag value. rd_alloc_excl, with rd_alloc_done: the read goes out
//    exclusive (ARLOCK 1); low for an ordinary read and for an exclusive read that waited its
//    bound for a pin (exclusive fallback: sent with ARLOCK 0).
//  - wr_done: one-cycle pulse with the tag of a B response received from the partner; the
//    tracker returns the original ID combinationally (wr_done_id) and retires one write.
//  - rd_beat: one-cycle pulse per R beat received for rd_beat_tag; the tracker returns the
//    original ID and whether this is the read's last beat (rd_beat_id, rd_beat_last) and
//    retires the read after its last beat.
//  - drain: after link loss the RX bridge pulls every outstanding request once, reads and
//    writes on ports of their own so that neither waits for the other: rd_drain_valid /
//    rd_drain_ready with rd_drain_id and rd_drain_beats (the read's remaining R beats), and
//    wr_drain_valid / wr_drain_ready with wr_drain_id; drain_empty is high once nothing is
//    outstanding. wr_count/rd_count: outstanding.
interface dnb_trk_if #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned IDW = CFG.AXI_ID_BITS;
  localparam int unsigned TW = dnb_cfg_pkg::tag_bits(CFG);

  logic           wr_alloc_valid;
  logic           wr_alloc_ready;
  logic [IDW-1:0] wr_alloc_id;
  logic           wr_alloc_lock;
  logic           wr_alloc_done;
  logic [ TW-1:0] wr_alloc_tag;
  logic           rd_alloc_valid;
  logic           rd_alloc_ready;
  logic [IDW-1:0] rd_alloc_id;
  logic           rd_alloc_lock;
  logic [    7:0] rd_alloc_len;
  logic           rd_alloc_done;
  logic [ TW-1:0] rd_alloc_tag;
  logic           rd_alloc_excl;
  logic           wr_done;
  logic [ TW-1:0] wr_done_tag;
  logic [IDW-1:0] wr_done_id;
  logic           rd_beat;
  logic [ TW-1:0] rd_beat_tag;
  logic [IDW-1:0] rd_beat_id;
  logic           rd_beat_last;
  logic           rd_drain_valid;
  logic           rd_drain_ready;
  logic [IDW-1:0] rd_drain_id;
  logic [    8:0] rd_drain_beats;
  logic           wr_drain_valid;
  logic           wr_drain_ready;
  logic [IDW-1:0] wr_drain_id;
  logic           drain_empty;
  logic [    7:0] wr_count;
  logic [    7:0] rd_count;

  modport tracker(
      input wr_alloc_valid, wr_alloc_id, wr_alloc_lock, rd_alloc_valid, rd_alloc_id,
      input rd_alloc_lock, rd_alloc_len, wr_done, wr_done_tag, rd_beat, rd_beat_tag,
      input rd_drain_ready, wr_drain_ready,
      output wr_alloc_ready, wr_alloc_done, wr_alloc_tag, rd_alloc_ready, rd_alloc_done,
      output rd_alloc_tag, rd_alloc_excl, wr_done_id, rd_beat_id, rd_beat_last,
      output rd_drain_valid, rd_drain_id, rd_drain_beats, wr_drain_valid, wr_drain_id,
      output drain_empty, wr_count, rd_count
  );
  modport tx_bridge(
      output wr_alloc_valid, wr_alloc_id, wr_alloc_lock, rd_alloc_valid, rd_alloc_id,
      output rd_alloc_lock, rd_alloc_len,
      input wr_alloc_ready, wr_alloc_done, wr_alloc_tag, rd_alloc_ready, rd_alloc_done,
      input rd_alloc_tag, rd_alloc_excl
  );
  modport rx_bridge(
      output wr_done, wr_done_tag, rd_beat, rd_beat_tag, rd_drain_ready, wr_drain_ready,
      input wr_done_id, rd_beat_id, rd_beat_last, rd_drain_valid, rd_drain_id, rd_drain_beats,
      input wr_drain_valid, wr_drain_id, drain_empty, wr_count, rd_count
  );
endinterface
