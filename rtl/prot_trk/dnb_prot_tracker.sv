// dnb_prot_tracker: ID remap of the protocol layer (AXI clock domain), writes and reads apart.
//
// Function: per direction, per tag {original ID, outstanding count} and a free list of tags (a
//   circular buffer reset to the OUTSTANDING ordinary tags). A request whose ID holds a tag
//   takes it (same ID, same tag, so the partner keeps their order); otherwise it takes the free
//   list's head, so OUTSTANDING requests of distinct IDs are in flight each way. The ID lookup
//   compares the loaded ID with the tags' IDs when the request is loaded and keeps the answer
//   current while it waits. Reads keep one record per outstanding read, linked per tag in issue
//   order; per tag the oldest read's remaining beats and last flag and the next read's record
//   and beats are registers, so rd_beat needs one lookup by tag. Exclusive pairs: EXCL_TAGS
//   more tags above the ordinary ones, never on the free lists; an exclusive read pins one to
//   its ID and the ID's exclusive write takes the same value. An exclusive read of an ID
//   without a pin not allocated within EXCL_WAIT cycles is allocated as an ordinary read
//   (rd_alloc_excl low).
// Drain: per direction a scan index steps over the tags and stays on a tag with requests
//   outstanding; rd_drain_* offers the tag's oldest read with its remaining beats, wr_drain_*
//   one write, and their ready retires it. The two scans are independent, so a read whose
//   beats the SoC does not take never holds back a write's answer, nor the reverse. Each scan
//   wraps (later allocations: a later pass).
// Latency: a request taken in cycle t is allocated in t+1 at the earliest (alloc_done, tag);
//   rd_beat_id/last and wr_done_id are one lookup by the input tag; the drain ports from
//   registers.
// Handshakes: wr_alloc and rd_alloc valid/ready; wr_done, rd_beat and the drain readies are
//   one-cycle events. A drain and a completion of the same direction never come in one cycle.
// Reset: synchronous; counts zero, pins free, free lists full (IDs, records: datapath).
module dnb_prot_tracker #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset (AXI clock domain)
    input logic              clk_i,
    input logic              rst_ni,
    // Tracker port shared by the TX bridge (allocation) and the RX bridge (completion, drain)
          dnb_trk_if.tracker trk
);
  import dnb_cfg_pkg::*;

  localparam int unsigned N = CFG.OUTSTANDING;  // requests, records and ordinary tags
  localparam int unsigned NTG = tag_count(CFG);  // ordinary tags and pins
  localparam int unsigned TW = tag_bits(CFG);
  localparam int unsigned RW = $clog2(N);  // record index
  localparam int unsigned FW = RW + 1;  // free list pointer: index and wrap bit
  localparam int unsigned IDW = CFG.AXI_ID_BITS;
  localparam int unsigned CW = $clog2(N + 1);
  localparam int unsigned BeatBits = 9;
  localparam int unsigned TotBits = 8;
  localparam int unsigned XT = EXCL_TAGS;  // tags reserved for exclusive pairs
  localparam int unsigned XB = (XT > 1) ? $clog2(XT) : 1;
  localparam int unsigned XWAIT = EXCL_WAIT;  // cycles an unpinned exclusive read waits
  localparam int unsigned XWB = $clog2(XWAIT + 1);

  if (N > 128) begin : g_chk_n
    $error("dnb_prot_tracker: OUTSTANDING above the 8-bit count fields");
  end
  if ((N < 2) || ((N & (N - 1)) != 0)) begin : g_chk_pow2
    $error("dnb_prot_tracker: OUTSTANDING must be a power of two, at least 2");
  end
  if (XT < 1) begin : g_chk_excl
    $error("dnb_prot_tracker: EXCL_TAGS must be at least 1");
  end
  if (NTG != N + XT) begin : g_chk_tags
    $error("dnb_prot_tracker: tag_count must be OUTSTANDING + EXCL_TAGS");
  end
  if (XWAIT < 1) begin : g_chk_xwait
    $error("dnb_prot_tracker: EXCL_WAIT must be at least one cycle");
  end
  if (IDW < 1) begin : g_chk_idw
    $error("dnb_prot_tracker: AXI_ID_BITS must be at least 1");
  end

  // Lowest set bit of a vector of at most one set bit, as an index (zero when none is set).
  function automatic logic [TW-1:0] tag_of(logic [NTG-1:0] v);
    logic [TW-1:0] t;
    t = '0;
    for (int unsigned i = 0; i < NTG; i++) begin
      if (v[i]) begin
        t = t | TW'(i);
      end
    end
    return t;
  endfunction

  function automatic logic [TW-1:0] x_tag(logic [XB-1:0] x);
    return TW'(N) + TW'(x);
  endfunction

  function automatic logic is_x_tag(logic [TW-1:0] t);
    return t >= TW'(N);
  endfunction

  // Next tag of a drain scan, wrapping after the last pin.
  function automatic logic [TW-1:0] scan_next(logic [TW-1:0] t);
    return (t == TW'(NTG - 1)) ? '0 : t + TW'(1);
  endfunction

  // Drain scans: one tag index per direction ---------------------------------------------------
  logic [TW-1:0] rd_scan_q;
  logic [TW-1:0] wr_scan_q;
  logic          drain_rd_take;
  logic          drain_wr_take;

  assign drain_rd_take = trk.rd_drain_valid && trk.rd_drain_ready;
  assign drain_wr_take = trk.wr_drain_valid && trk.wr_drain_ready;

  // Allocation requests ----------------------------------------------------------------------
  // A request is registered here and allocated from registers in a later cycle (wr_alloc_done
  // / rd_alloc_done with the tag), so no path runs from the request ports to the outputs. With
  // it the ID lookup's answer is registered (wq_hit_q, wq_hit_tag_q; rq_* alike).
  logic           wq_v_q;
  logic [IDW-1:0] wq_id_q;
  logic           wq_lock_q;
  logic           wq_hit_q;  // the registered write's ID holds a write tag
  logic [ TW-1:0] wq_hit_tag_q;
  logic           rq_v_q;
  logic [IDW-1:0] rq_id_q;
  logic           rq_lock_q;
  logic [    7:0] rq_len_q;
  logic           rq_hit_q;  // the registered read's ID holds a read tag
  logic [ TW-1:0] rq_hit_tag_q;
  logic [XWB-1:0] rq_wait_q;  // cycles the registered read has waited, up to XWAIT
  logic           wr_alloc;  // the registered write request is allocated in this cycle
  logic           rd_alloc;
  logic           wr_ok;  // the registered write request can be allocated now
  logic           rd_ok;
  logic           wq_take;
  logic           rq_take;
  logic           wr_ld_hit;  // lookup of the write being loaded: its ID holds a tag
  logic [ TW-1:0] wr_ld_tag;
  logic           rd_ld_hit;
  logic [ TW-1:0] rd_ld_tag;
  logic           wr_hit_lost;  // the registered write's tag is released in this cycle
  logic           rd_hit_lost;

  assign trk.wr_alloc_ready = !wq_v_q || wr_alloc;
  assign trk.rd_alloc_ready = !rq_v_q || rd_alloc;
  assign wq_take = trk.wr_alloc_valid && trk.wr_alloc_ready;
  assign rq_take = trk.rd_alloc_valid && trk.rd_alloc_ready;
  assign trk.wr_alloc_done = wr_alloc;
  assign trk.rd_alloc_done = rd_alloc;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wq_v_q <= 1'b0;
      rq_v_q <= 1'b0;
      rq_wait_q <= '0;
    end else begin
      if (wq_take) begin
        wq_v_q <= 1'b1;
      end else if (wr_alloc) begin
        wq_v_q <= 1'b0;
      end
      if (rq_take) begin
        rq_v_q <= 1'b1;
      end else if (rd_alloc) begin
        rq_v_q <= 1'b0;
      end
      // Cleared by every new request: the bound counts from the cycle after the take.
      if (rq_take) begin
        rq_wait_q <= '0;
      end else if (rq_v_q && (rq_wait_q != XWB'(XWAIT))) begin
        rq_wait_q <= rq_wait_q + XWB'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_take) begin
      wq_id_q   <= trk.wr_alloc_id;
      wq_lock_q <= trk.wr_alloc_lock;
    end
    if (rq_take) begin
      rq_id_q   <= trk.rd_alloc_id;
      rq_lock_q <= trk.rd_alloc_lock;
      rq_len_q  <= trk.rd_alloc_len;
    end
  end

  // The lookup's answer: loaded with the request; while the request waits no other request of
  // its direction is allocated, so only a release of its tag changes it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wq_hit_q <= 1'b0;
      rq_hit_q <= 1'b0;
    end else begin
      if (wq_take) begin
        wq_hit_q <= wr_ld_hit;
      end else if (wr_hit_lost) begin
        wq_hit_q <= 1'b0;
      end
      if (rq_take) begin
        rq_hit_q <= rd_ld_hit;
      end else if (rd_hit_lost) begin
        rq_hit_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_take) begin
      wq_hit_tag_q <= wr_ld_tag;
    end
    if (rq_take) begin
      rq_hit_tag_q <= rd_ld_tag;
    end
  end

  // Exclusive pairs ---------------------------------------------------------------------------
  // The partner's exclusive monitor pairs an exclusive read and write by their AXI ID, which is
  // the tag, so an ID's exclusive read and exclusive write must carry the same tag value. The
  // XT tags above the ordinary ones (N .. N+XT-1) are never on the free lists; an exclusive read
  // pins one of them to its ID (x_v_q, x_owner_q; an ID owns at most one pin) and takes it as
  // read tag, and the ID's exclusive write takes the same value as write tag. A pin is reused by
  // its ID's next exclusive read; another ID's exclusive read takes a pin that is free, or whose
  // pair is done (exclusive write allocated) and idle (nothing outstanding on the tag either
  // way), else any idle pin (the earlier owner's exclusive write then takes an ordinary tag and
  // fails at the monitor, which AXI allows). An exclusive request waits while its ID has
  // requests of the same direction outstanding on another tag, so same-ID order holds at the
  // partner.
  logic [XT-1:0]          x_v_q;
  logic [XT-1:0][IDW-1:0] x_owner_q;
  logic [XT-1:0]          x_wrote_q;  // the pin's exclusive write has been allocated
  logic [XT-1:0]          x_idle;
  logic [XT-1:0]          x_free;
  logic [XT-1:0]          x_spare;
  logic                   x_any;
  logic [XB-1:0]          x_pick;
  logic [XT-1:0]          rd_x_own;  // pins owned by the registered read's ID
  logic [XT-1:0]          wr_x_own;
  logic                   rd_x_have;  // the read's ID holds a pin
  logic [XB-1:0]          rd_x_held;  // the pin it holds
  logic [XB-1:0]          rd_x_idx;  // pin the exclusive read uses
  logic                   rd_x_ok;
  logic                   rd_x_alloc;
  logic                   rd_x_claim;  // the read takes a pin it did not hold
  logic                   rd_x_fallback;  // an unpinned exclusive read waited its bound
  logic                   rd_excl;  // the registered read is allocated as an exclusive one
  logic                   wr_x_have;
  logic [XB-1:0]          wr_x_idx;
  logic                   wr_x_alloc;

  for (genvar x = 0; x < XT; x++) begin : g_x_own
    assign rd_x_own[x] = x_v_q[x] && (x_owner_q[x] == rq_id_q);
    assign wr_x_own[x] = x_v_q[x] && (x_owner_q[x] == wq_id_q);
  end

  // At most one pin per ID (XT is small: an OR of indexes).
  always_comb begin
    rd_x_held = '0;
    wr_x_idx  = '0;
    for (int unsigned x = 0; x < XT; x++) begin
      if (rd_x_own[x]) begin
        rd_x_held = rd_x_held | XB'(x);
      end
      if (wr_x_own[x]) begin
        wr_x_idx = wr_x_idx | XB'(x);
      end
    end
  end

  assign rd_x_have = |rd_x_own;
  assign wr_x_have = wq_lock_q && (|wr_x_own);

  // Write side -----------------------------------------------------------------------------
  logic [    NTG-1:0][IDW-1:0] wr_id_q;  // per tag: original ID, valid while its count is not 0
  logic [    NTG-1:0][ CW-1:0] wr_cnt_q;
  logic [      N-1:0][ TW-1:0] wr_free_q;  // free list of the ordinary tags
  logic [     FW-1:0]          wr_free_rd_q;
  logic [     FW-1:0]          wr_free_wr_q;
  logic [     TW-1:0]          wr_free_head;  // the tag a new ID takes
  logic [TotBits-1:0]          wr_total_q;
  logic                        wr_hit;
  logic [     TW-1:0]          wr_tag;
  logic                        wr_alloc_new;  // allocation takes a tag for its ID
  logic                        wr_retire;
  logic [     TW-1:0]          wr_retire_tag;
  logic                        wr_release;  // the retiring tag becomes free
  logic                        wr_push;  // and goes back on the free list
  logic [    NTG-1:0]          wr_ld_match;  // tags in use by the loaded ID, kept this cycle

  assign wr_hit = wq_hit_q;
  assign wr_free_head = wr_free_q[wr_free_rd_q[RW-1:0]];
  assign wr_tag = wr_x_have ? x_tag(wr_x_idx) : wr_hit ? wq_hit_tag_q : wr_free_head;
  // Fewer than N writes outstanding, and the ID holds a tag or a free tag exists; an exclusive
  // write with a pin waits until its ID has no write on another tag.
  always_comb begin
    if (wr_total_q >= TotBits'(N)) begin
      wr_ok = 1'b0;
    end else if (wr_x_have) begin
      wr_ok = !wr_hit || (wq_hit_tag_q == x_tag(wr_x_idx));
    end else begin
      wr_ok = wr_hit || (wr_free_rd_q != wr_free_wr_q);
    end
  end
  assign wr_x_alloc = wr_alloc && wr_x_have;
  assign trk.wr_alloc_tag = wr_tag;
  assign wr_alloc = wq_v_q && wr_ok;
  assign wr_alloc_new = wr_alloc && !wr_hit;
  assign trk.wr_done_id = wr_id_q[trk.wr_done_tag];

  assign wr_retire = trk.wr_done || drain_wr_take;
  assign wr_retire_tag = trk.wr_done ? trk.wr_done_tag : wr_scan_q;
  // An allocation hitting the retiring tag in the same cycle keeps it in use.
  assign wr_release = wr_retire && (wr_cnt_q[wr_retire_tag] == CW'(1)) &&
                      !(wr_alloc && (wr_tag == wr_retire_tag));
  // Exclusive tags never enter the free list.
  assign wr_push = wr_release && !is_x_tag(wr_retire_tag);
  assign wr_hit_lost = wr_release && (wr_retire_tag == wq_hit_tag_q);

  // Lookup of the write being loaded: a tag in use holds its ID and is not released in this
  // cycle, or the write allocated in this cycle has the same ID (back to back: its tag, which
  // the tag table shows from the next cycle only).
  for (genvar t = 0; t < NTG; t++) begin : g_wr_match
    assign wr_ld_match[t] = (wr_cnt_q[t] != '0) && (wr_id_q[t] == trk.wr_alloc_id) &&
                            !(wr_release && (wr_retire_tag == TW'(t)));
  end
  assign wr_ld_hit = (wr_alloc && (wq_id_q == trk.wr_alloc_id)) || (|wr_ld_match);
  assign wr_ld_tag = (wr_alloc && (wq_id_q == trk.wr_alloc_id)) ? wr_tag : tag_of(wr_ld_match);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_cnt_q   <= '0;
      wr_total_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NTG; i++) begin
        wr_cnt_q[i] <= wr_cnt_q[i] + CW'(wr_alloc && (wr_tag == TW'(i)))
                                   - CW'(wr_retire && (wr_retire_tag == TW'(i)));
      end
      wr_total_q <= wr_total_q + TotBits'(wr_alloc) - TotBits'(wr_retire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_alloc_new) begin
      wr_id_q[wr_tag] <= wq_id_q;
    end
  end

  // Free list: pop on a new tag, push on a release. It holds the N ordinary tags at most, so
  // the pointers carry a wrap bit: equal pointers are an empty list, a full one differs in it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_free_rd_q <= '0;
      wr_free_wr_q <= FW'(N);
      for (int unsigned i = 0; i < N; i++) begin
        wr_free_q[i] <= TW'(i);
      end
    end else begin
      if (wr_alloc_new && !wr_x_have) begin
        wr_free_rd_q <= wr_free_rd_q + FW'(1);
      end
      if (wr_push) begin
        wr_free_q[wr_free_wr_q[RW-1:0]] <= wr_retire_tag;
        wr_free_wr_q                    <= wr_free_wr_q + FW'(1);
      end
    end
  end

  // Read side: tags ------------------------------------------------------------------------
  logic [    NTG-1:0][IDW-1:0] rd_id_q;  // per tag: original ID, valid while its count is not 0
  logic [    NTG-1:0][ CW-1:0] rd_cnt_q;
  logic [      N-1:0][ TW-1:0] rd_free_q;  // free list of the ordinary tags
  logic [     FW-1:0]          rd_free_rd_q;
  logic [     FW-1:0]          rd_free_wr_q;
  logic [     TW-1:0]          rd_free_head;
  logic [TotBits-1:0]          rd_total_q;
  logic                        rd_hit;
  logic [     TW-1:0]          rd_tag;
  logic                        rd_alloc_new;
  logic                        rd_step;  // one beat of a tag's oldest read done
  logic [     TW-1:0]          rd_step_tag;
  logic                        rd_retire;  // the oldest read of rd_step_tag is done
  logic                        rd_release;  // and the tag becomes free
  logic                        rd_push;  // and goes back on the free list
  logic                        rd_list_empty;  // the tag's list empties in this cycle
  logic [    NTG-1:0]          rd_ld_match;
  logic [    NTG-1:0]          rd_cnt_one;  // per tag: one read outstanding

  assign rd_hit = rq_hit_q;
  // A read whose ID holds a pin waits only for its ID's reads already sent, so only a read
  // without a pin falls back (a pinned ID's exclusive write would otherwise meet a stale
  // monitor entry under its pin at the partner).
  assign rd_x_fallback = rq_lock_q && !rd_x_have && (rq_wait_q == XWB'(XWAIT));
  assign rd_excl = rq_lock_q && !rd_x_fallback;
  assign rd_x_idx = rd_x_have ? rd_x_held : x_pick;
  // An exclusive read uses its ID's pin or claims one, once its ID has no read on another tag.
  assign rd_x_ok = (rd_x_have || x_any) && (!rd_hit || (rq_hit_tag_q == x_tag(rd_x_idx)));
  assign rd_free_head = rd_free_q[rd_free_rd_q[RW-1:0]];
  assign rd_tag = rd_excl ? x_tag(rd_x_idx) : rd_hit ? rq_hit_tag_q : rd_free_head;
  // Fewer than N reads outstanding (so a record is free), and the ID holds a tag or a tag is
  // free (for an exclusive read: a pin is usable).
  always_comb begin
    if (rd_total_q >= TotBits'(N)) begin
      rd_ok = 1'b0;
    end else if (rd_excl) begin
      rd_ok = rd_x_ok;
    end else begin
      rd_ok = rd_hit || (rd_free_rd_q != rd_free_wr_q);
    end
  end
  assign rd_x_alloc = rd_alloc && rd_excl;
  assign rd_x_claim = rd_x_alloc && !rd_x_have;
  assign trk.rd_alloc_tag = rd_tag;
  assign trk.rd_alloc_excl = rd_excl;
  assign rd_alloc = rq_v_q && rd_ok;
  assign rd_alloc_new = rd_alloc && !rd_hit;

  for (genvar t = 0; t < NTG; t++) begin : g_rd_cnt_one
    assign rd_cnt_one[t] = (rd_cnt_q[t] == CW'(1));
  end

  assign rd_step = trk.rd_beat || drain_rd_take;
  assign rd_step_tag = trk.rd_beat ? trk.rd_beat_tag : rd_scan_q;
  assign rd_retire = drain_rd_take || (trk.rd_beat && trk.rd_beat_last);
  assign rd_list_empty = rd_retire && rd_cnt_one[rd_step_tag];
  assign rd_release = rd_list_empty && !(rd_alloc && (rd_tag == rd_step_tag));
  assign rd_push = rd_release && !is_x_tag(rd_step_tag);
  assign rd_hit_lost = rd_release && (rd_step_tag == rq_hit_tag_q);

  for (genvar t = 0; t < NTG; t++) begin : g_rd_match
    assign rd_ld_match[t] = (rd_cnt_q[t] != '0) && (rd_id_q[t] == trk.rd_alloc_id) &&
                            !(rd_release && (rd_step_tag == TW'(t)));
  end
  assign rd_ld_hit = (rd_alloc && (rq_id_q == trk.rd_alloc_id)) || (|rd_ld_match);
  assign rd_ld_tag = (rd_alloc && (rq_id_q == trk.rd_alloc_id)) ? rd_tag : tag_of(rd_ld_match);

  assign trk.rd_beat_id = rd_id_q[trk.rd_beat_tag];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_cnt_q   <= '0;
      rd_total_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NTG; i++) begin
        rd_cnt_q[i] <= rd_cnt_q[i] + CW'(rd_alloc && (rd_tag == TW'(i)))
                                   - CW'(rd_retire && (rd_step_tag == TW'(i)));
      end
      rd_total_q <= rd_total_q + TotBits'(rd_alloc) - TotBits'(rd_retire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_alloc_new) begin
      rd_id_q[rd_tag] <= rq_id_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_free_rd_q <= '0;
      rd_free_wr_q <= FW'(N);
      for (int unsigned i = 0; i < N; i++) begin
        rd_free_q[i] <= TW'(i);
      end
    end else begin
      if (rd_alloc_new && !rd_excl) begin
        rd_free_rd_q <= rd_free_rd_q + FW'(1);
      end
      if (rd_push) begin
        rd_free_q[rd_free_wr_q[RW-1:0]] <= rd_step_tag;
        rd_free_wr_q                    <= rd_free_wr_q + FW'(1);
      end
    end
  end

  // Read side: records ----------------------------------------------------------------------
  // Per tag: the oldest read (head: record, beats still owed, last-beat flag) and the next one
  // (sec: record, beats), valid while the tag's count is at least 1 and 2. Per record: the
  // record and beats of the read after it (written when that read is appended). When a head
  // retires, the next read becomes head from the tag's own registers; the read after it is
  // looked up from its record one cycle later (ref_*: the retirement registered) and written
  // into sec; in that cycle the tag's sec is taken from the lookup (bypass), so two
  // retirements of one tag in consecutive cycles see the right next read. An append to a tag
  // left with one read writes sec directly and takes priority over that lookup, which then
  // reads a link that is not yet written.
  logic [       N-1:0][      RW-1:0] rec_free_q;  // free list of records
  logic [      RW-1:0]               rec_free_rd_q;
  logic [      RW-1:0]               rec_free_wr_q;
  logic [       N-1:0][      RW-1:0] rec_next_q;  // per record: the next read's record
  logic [       N-1:0][BeatBits-1:0] rec_next_beats_q;  // per record: the next read's beats
  logic [     NTG-1:0][      RW-1:0] head_rec_q;
  logic [     NTG-1:0][BeatBits-1:0] head_rem_q;
  logic [     NTG-1:0]               head_last_q;
  logic [     NTG-1:0][      RW-1:0] sec_rec_q;
  logic [     NTG-1:0][BeatBits-1:0] sec_beats_q;
  logic [     NTG-1:0][      RW-1:0] tail_q;  // per tag: newest read's record
  logic                              ref_v_q;  // a head retired last cycle, its tag kept reads
  logic [      TW-1:0]               ref_tag_q;
  logic [      RW-1:0]               ref_rec_q;  // the new head's record
  logic [      RW-1:0]               ref_next_rec;  // the read after the new head
  logic [BeatBits-1:0]               ref_next_beats;
  logic [     NTG-1:0][      RW-1:0] sec_rec;  // per tag: next read, with the bypass
  logic [     NTG-1:0][BeatBits-1:0] sec_beats;
  logic [      RW-1:0]               rec_new;
  logic [      RW-1:0]               ret_rec;  // record of the retiring read
  logic [BeatBits-1:0]               alloc_beats;
  logic                              alloc_last;
  logic                              alloc_head;  // the read allocated becomes its tag's head
  logic                              alloc_sec;  // it becomes its tag's next read
  logic [BeatBits-1:0]               step_rem;  // beats the stepped tag's head still owes
  logic [BeatBits-1:0]               step_rem_dec;
  logic                              step_last_dec;

  assign rec_new = rec_free_q[rec_free_rd_q];
  assign ret_rec = head_rec_q[rd_step_tag];
  assign alloc_beats = BeatBits'(rq_len_q) + BeatBits'(1);
  assign alloc_last = (rq_len_q == '0);
  assign alloc_head = (rd_cnt_q[rd_tag] == '0) || (rd_list_empty && (rd_tag == rd_step_tag));
  assign alloc_sec = rd_cnt_one[rd_tag] && !(rd_retire && (rd_tag == rd_step_tag));
  assign step_rem = head_rem_q[rd_step_tag];
  assign step_rem_dec = step_rem - BeatBits'(1);
  assign step_last_dec = (step_rem == BeatBits'(2));
  assign ref_next_rec = rec_next_q[ref_rec_q];
  assign ref_next_beats = rec_next_beats_q[ref_rec_q];

  assign trk.rd_beat_last = head_last_q[trk.rd_beat_tag];

  for (genvar t = 0; t < NTG; t++) begin : g_sec
    assign sec_rec[t]   = (ref_v_q && (ref_tag_q == TW'(t))) ? ref_next_rec : sec_rec_q[t];
    assign sec_beats[t] = (ref_v_q && (ref_tag_q == TW'(t))) ? ref_next_beats : sec_beats_q[t];
  end

  // Record free list: every allocation takes a record, every retirement returns one.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_free_rd_q <= '0;
      rec_free_wr_q <= '0;
      for (int unsigned i = 0; i < N; i++) begin
        rec_free_q[i] <= RW'(i);
      end
    end else begin
      if (rd_alloc) begin
        rec_free_rd_q <= rec_free_rd_q + RW'(1);
      end
      if (rd_retire) begin
        rec_free_q[rec_free_wr_q] <= ret_rec;
        rec_free_wr_q             <= rec_free_wr_q + RW'(1);
      end
    end
  end

  // The retirement whose next-read lookup follows in the next cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_v_q <= 1'b0;
    end else begin
      ref_v_q <= rd_retire && !rd_list_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_retire) begin
      ref_tag_q <= rd_step_tag;
      ref_rec_q <= sec_rec[rd_step_tag];
    end
  end

  // Per-record links: datapath, valid only where the counts say so.
  always_ff @(posedge clk_i) begin
    if (rd_alloc && !alloc_head) begin
      rec_next_q[tail_q[rd_tag]]       <= rec_new;
      rec_next_beats_q[tail_q[rd_tag]] <= alloc_beats;
    end
  end

  // Per-tag head, next read and tail.
  for (genvar t = 0; t < NTG; t++) begin : g_tag
    logic alloc_t;
    logic step_t;
    logic retire_t;

    assign alloc_t  = rd_alloc && (rd_tag == TW'(t));
    assign step_t   = rd_step && (rd_step_tag == TW'(t));
    assign retire_t = rd_retire && (rd_step_tag == TW'(t));

    always_ff @(posedge clk_i) begin
      if (alloc_t && alloc_head) begin
        head_rec_q[t]  <= rec_new;
        head_rem_q[t]  <= alloc_beats;
        head_last_q[t] <= alloc_last;
      end else if (retire_t) begin
        head_rec_q[t]  <= sec_rec[t];
        head_rem_q[t]  <= sec_beats[t];
        head_last_q[t] <= (sec_beats[t] == BeatBits'(1));
      end else if (step_t) begin
        head_rem_q[t]  <= step_rem_dec;
        head_last_q[t] <= step_last_dec;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_t && alloc_sec) begin
        sec_rec_q[t]   <= rec_new;
        sec_beats_q[t] <= alloc_beats;
      end else if (ref_v_q && (ref_tag_q == TW'(t))) begin
        sec_rec_q[t]   <= ref_next_rec;
        sec_beats_q[t] <= ref_next_beats;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_t) begin
        tail_q[t] <= rec_new;
      end
    end
  end

  // Pin choice ------------------------------------------------------------------------------
  for (genvar x = 0; x < XT; x++) begin : g_x
    // A pin whose owner's exclusive write is offered in this cycle is not idle either.
    assign x_idle[x]  = (rd_cnt_q[N+x] == '0) && (wr_cnt_q[N+x] == '0) &&
                        !(wq_v_q && wr_x_have && (wr_x_idx == XB'(x)));
    assign x_free[x] = !x_v_q[x] || (x_wrote_q[x] && x_idle[x]);
    assign x_spare[x] = x_idle[x];
  end

  // Lowest free pin, else lowest idle one (XT is small: a short priority pick).
  always_comb begin
    x_any  = 1'b0;
    x_pick = '0;
    for (int i = XT - 1; i >= 0; i--) begin
      if (x_spare[i]) begin
        x_any  = 1'b1;
        x_pick = XB'(i);
      end
    end
    for (int i = XT - 1; i >= 0; i--) begin
      if (x_free[i]) begin
        x_pick = XB'(i);
      end
    end
  end

  // Pins: an exclusive read claims or reuses its pin (a claim takes it from its earlier owner);
  // the pin's exclusive write marks it done.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      x_v_q     <= '0;
      x_wrote_q <= '0;
    end else begin
      if (rd_x_claim) begin
        x_v_q[rd_x_idx] <= 1'b1;
      end
      if (rd_x_alloc) begin
        x_wrote_q[rd_x_idx] <= 1'b0;
      end
      if (wr_x_alloc) begin
        x_wrote_q[wr_x_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_x_claim) begin
      x_owner_q[rd_x_idx] <= rq_id_q;
    end
  end

  // Drain offer -----------------------------------------------------------------------------
  assign trk.rd_drain_valid = (rd_cnt_q[rd_scan_q] != '0);
  assign trk.rd_drain_id = rd_id_q[rd_scan_q];
  assign trk.rd_drain_beats = head_rem_q[rd_scan_q];
  assign trk.wr_drain_valid = (wr_cnt_q[wr_scan_q] != '0);
  assign trk.wr_drain_id = wr_id_q[wr_scan_q];
  // A registered request not yet allocated counts: it is answered by the drain once allocated.
  assign trk.drain_empty = (wr_total_q == '0) && (rd_total_q == '0) && !wq_v_q && !rq_v_q;
  assign trk.wr_count = wr_total_q;
  assign trk.rd_count = rd_total_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_scan_q <= '0;
      wr_scan_q <= '0;
    end else begin
      if (!trk.rd_drain_valid) rd_scan_q <= scan_next(rd_scan_q);
      if (!trk.wr_drain_valid) wr_scan_q <= scan_next(wr_scan_q);
    end
  end

endmodule
