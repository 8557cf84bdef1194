// dnb_prot_tracker: ID remap of the protocol layer (AXI clock domain), writes and reads apart.
//
// Function: per direction an ID map indexed by the original AXI ID ({valid, tag}), per tag
//   {original ID, outstanding count}, and a free list of tags (a circular buffer reset to all
//   tags). A request whose ID is mapped takes that tag (same ID, same tag, so the partner keeps
//   their order); otherwise it takes the free list's head tag and maps its ID. A tag whose
//   count returns to zero is unmapped and pushed back. Reads also keep one record per
//   outstanding read {beats, next}, linked per tag in issue order (head, tail, beats the head
//   read still owes), with a second free list of records, so rd_beat tells the RX bridge the
//   read's original ID and whether the beat is its last. Every access is indexed by an ID, a
//   tag or a list head. Exclusive pairs: the top EXCL_TAGS tags stay off the free lists; an
//   exclusive read pins one to its ID and the ID's exclusive write takes the same value. An
//   exclusive read of an ID without a pin that is not allocated within EXCL_WAIT cycles is
//   allocated as an ordinary read (rd_alloc_excl low: the TX bridge clears ARLOCK).
// Drain: per direction a scan index steps over the tags and stays on a tag with requests
//   outstanding; rd_drain_* offers the tag's oldest read with its remaining beats, wr_drain_*
//   one write, and their ready retires it. The two scans are independent, so a read whose
//   beats the SoC does not take never holds back a write's answer, nor the reverse. Each scan
//   wraps (later allocations: a later pass).
// Latency: a request taken in cycle t is allocated in t+1 at the earliest (alloc_done, tag);
//   tags, wr_done_id, rd_beat_* and the drain ports are combinational from registers only.
// Handshakes: wr_alloc and rd_alloc valid/ready; wr_done, rd_beat and the drain readies are
//   one-cycle events. A drain and a completion of the same direction never come in one cycle.
// Reset: synchronous; counts zero, maps invalid, free lists full (records: datapath).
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

  localparam int unsigned N = CFG.OUTSTANDING;
  localparam int unsigned TW = tag_bits(CFG);
  localparam int unsigned IDW = CFG.AXI_ID_BITS;
  localparam int unsigned NID = 1 << IDW;
  localparam int unsigned CW = $clog2(N + 1);
  localparam int unsigned BeatBits = 9;
  localparam int unsigned TotBits = 8;
  localparam int unsigned XT = EXCL_TAGS;  // tags reserved for exclusive pairs
  localparam int unsigned XB = (XT > 1) ? $clog2(XT) : 1;
  localparam int unsigned NT = N - XT;  // tags on the free lists
  localparam int unsigned XWAIT = EXCL_WAIT;  // cycles an unpinned exclusive read waits
  localparam int unsigned XWB = $clog2(XWAIT + 1);

  if (N > 128) begin : g_chk_n
    $error("dnb_prot_tracker: OUTSTANDING above the 8-bit count fields");
  end
  if ((N < 2) || ((N & (N - 1)) != 0)) begin : g_chk_pow2
    $error("dnb_prot_tracker: OUTSTANDING must be a power of two, at least 2");
  end
  if (N < 2 * XT) begin : g_chk_excl
    $error("dnb_prot_tracker: OUTSTANDING below twice the exclusive tags");
  end
  if (XWAIT < 1) begin : g_chk_xwait
    $error("dnb_prot_tracker: EXCL_WAIT must be at least one cycle");
  end
  if (IDW > 10) begin : g_chk_idw
    $error("dnb_prot_tracker: AXI_ID_BITS above 10 makes the ID maps too large");
  end

  // Drain scans: one tag index per direction ---------------------------------------------------
  logic [TW-1:0] rd_scan_q;
  logic [TW-1:0] wr_scan_q;
  logic          drain_rd_take;
  logic          drain_wr_take;

  assign drain_rd_take = trk.rd_drain_valid && trk.rd_drain_ready;
  assign drain_wr_take = trk.wr_drain_valid && trk.wr_drain_ready;

  // Allocation requests ----------------------------------------------------------------------
  // A request is registered here and allocated from registers in a later cycle (wr_alloc_done
  // / rd_alloc_done with the tag), so no path runs from the request ports to the outputs.
  logic           wq_v_q;
  logic [IDW-1:0] wq_id_q;
  logic           wq_lock_q;
  logic           rq_v_q;
  logic [IDW-1:0] rq_id_q;
  logic           rq_lock_q;
  logic [    7:0] rq_len_q;
  logic [XWB-1:0] rq_wait_q;  // cycles the registered read has waited, up to XWAIT
  logic           wr_alloc;  // the registered write request is allocated in this cycle
  logic           rd_alloc;
  logic           wr_ok;  // the registered write request can be allocated now
  logic           rd_ok;
  logic           wq_take;
  logic           rq_take;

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

  // Exclusive pairs ---------------------------------------------------------------------------
  // The partner's exclusive monitor pairs an exclusive read and write by their AXI ID, which is
  // the tag, so an ID's exclusive read and exclusive write must carry the same tag value. The
  // top XT tags (N-XT .. N-1) are kept off both free lists; an exclusive read pins one of them
  // to its ID (x_v_q, x_owner_q; per ID id_x_v_q, id_x_q) and takes it as read tag, and the
  // ID's exclusive write takes the same value as write tag. A pin is reused by its ID's next
  // exclusive read; another ID's exclusive read takes a pin that is free, or whose pair is done
  // (exclusive write allocated) and idle (nothing outstanding on the tag either way), else any
  // idle pin (the earlier owner's exclusive write then takes an ordinary tag and fails at the
  // monitor, which AXI allows). An exclusive request waits while its ID has requests of the
  // same direction outstanding on another tag, so same-ID order holds at the partner.
  logic [ XT-1:0]          x_v_q;
  logic [ XT-1:0][IDW-1:0] x_owner_q;
  logic [ XT-1:0]          x_wrote_q;  // the pin's exclusive write has been allocated
  logic [NID-1:0]          id_x_v_q;
  logic [NID-1:0][ XB-1:0] id_x_q;
  logic [ XT-1:0]          x_idle;
  logic [ XT-1:0]          x_free;
  logic [ XT-1:0]          x_spare;
  logic                    x_any;
  logic [ XB-1:0]          x_pick;
  logic                    rd_x_have;  // the read's ID holds a pin
  logic [ XB-1:0]          rd_x_idx;  // pin the exclusive read uses
  logic                    rd_x_ok;
  logic                    rd_x_alloc;
  logic                    rd_x_claim;  // the read takes a pin it did not hold
  logic                    rd_x_fallback;  // an unpinned exclusive read waited its bound
  logic                    rd_excl;  // the registered read is allocated as an exclusive one
  logic                    wr_x_have;
  logic [ XB-1:0]          wr_x_idx;
  logic                    wr_x_alloc;

  function automatic logic [TW-1:0] x_tag(logic [XB-1:0] x);
    return TW'(NT) + TW'(x);
  endfunction

  function automatic logic is_x_tag(logic [TW-1:0] t);
    return t >= TW'(NT);
  endfunction

  // Write side -----------------------------------------------------------------------------
  logic [    NID-1:0]          wr_map_v_q;
  logic [    NID-1:0][ TW-1:0] wr_map_tag_q;
  logic [      N-1:0][IDW-1:0] wr_id_q;
  logic [      N-1:0][ CW-1:0] wr_cnt_q;
  logic [      N-1:0][ TW-1:0] wr_free_q;  // free list of tags
  logic [     TW-1:0]          wr_free_rd_q;
  logic [     TW-1:0]          wr_free_wr_q;
  logic [TotBits-1:0]          wr_total_q;
  logic                        wr_hit;
  logic [     TW-1:0]          wr_tag;
  logic                        wr_alloc_new;  // allocation maps a new ID
  logic                        wr_retire;
  logic [     TW-1:0]          wr_retire_tag;
  logic                        wr_release;  // the retiring tag becomes free
  logic                        wr_push;  // and goes back on the free list

  assign wr_hit = wr_map_v_q[wq_id_q];
  assign wr_x_have = wq_lock_q && id_x_v_q[wq_id_q];
  assign wr_x_idx = id_x_q[wq_id_q];
  assign wr_tag = wr_x_have ? x_tag(
      wr_x_idx
  ) : wr_hit ? wr_map_tag_q[wq_id_q] : wr_free_q[wr_free_rd_q];
  // Fewer than N writes outstanding, and the ID is mapped or a free tag exists; an exclusive
  // write with a pin waits until its ID has no write on another tag.
  assign wr_ok = (wr_total_q < TotBits'(N)) &&
                              (wr_x_have ? (!wr_hit ||
                                            (wr_map_tag_q[wq_id_q] == x_tag(
      wr_x_idx
  ))) : (wr_hit || (wr_free_rd_q != wr_free_wr_q)));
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

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_cnt_q   <= '0;
      wr_total_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        wr_cnt_q[i] <= wr_cnt_q[i] + CW'(wr_alloc && (wr_tag == TW'(i)))
                                   - CW'(wr_retire && (wr_retire_tag == TW'(i)));
      end
      wr_total_q <= wr_total_q + TotBits'(wr_alloc) - TotBits'(wr_retire);
    end
  end

  // Map: a new ID is mapped and a released tag's ID unmapped; they are different IDs, since
  // an allocation of the released tag's ID would have hit it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_map_v_q <= '0;
    end else begin
      if (wr_release) begin
        wr_map_v_q[wr_id_q[wr_retire_tag]] <= 1'b0;
      end
      if (wr_alloc_new) begin
        wr_map_v_q[wq_id_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_alloc_new) begin
      wr_map_tag_q[wq_id_q] <= wr_tag;
      wr_id_q[wr_tag]       <= wq_id_q;
    end
  end

  // Free list: pop on a new mapping, push on a release (never more than N tags in it).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_free_rd_q <= '0;
      wr_free_wr_q <= TW'(NT);
      for (int unsigned i = 0; i < N; i++) begin
        wr_free_q[i] <= TW'(i);
      end
    end else begin
      if (wr_alloc_new && !wr_x_have) begin
        wr_free_rd_q <= wr_free_rd_q + TW'(1);
      end
      if (wr_push) begin
        wr_free_q[wr_free_wr_q] <= wr_retire_tag;
        wr_free_wr_q            <= wr_free_wr_q + TW'(1);
      end
    end
  end

  // Read side ------------------------------------------------------------------------------
  logic [     NID-1:0]               rd_map_v_q;
  logic [     NID-1:0][      TW-1:0] rd_map_tag_q;
  logic [       N-1:0][     IDW-1:0] rd_id_q;
  logic [       N-1:0][      CW-1:0] rd_cnt_q;
  logic [       N-1:0][      TW-1:0] rd_free_q;  // free list of tags
  logic [      TW-1:0]               rd_free_rd_q;
  logic [      TW-1:0]               rd_free_wr_q;
  logic [       N-1:0][      TW-1:0] rec_free_q;  // free list of records
  logic [      TW-1:0]               rec_free_rd_q;
  logic [      TW-1:0]               rec_free_wr_q;
  logic [       N-1:0][      TW-1:0] rd_head_q;  // per tag: oldest read's record
  logic [       N-1:0][      TW-1:0] rd_tail_q;  // per tag: newest read's record
  logic [       N-1:0][BeatBits-1:0] rd_head_rem_q;  // per tag: beats the oldest read still owes
  logic [       N-1:0][BeatBits-1:0] rec_beats_q;  // per record: beats of the read
  logic [       N-1:0][      TW-1:0] rec_next_q;  // per record: next read of the same tag
  logic [ TotBits-1:0]               rd_total_q;
  logic                              rd_hit;
  logic [      TW-1:0]               rd_tag;
  logic [      TW-1:0]               rec_new;
  logic                              rd_alloc_new;
  logic                              rd_step;  // one beat of a tag's oldest read done
  logic [      TW-1:0]               rd_step_tag;
  logic                              rd_retire;  // the oldest read of rd_step_tag is done
  logic                              rd_release;  // and the tag becomes free
  logic                              rd_push;  // and goes back on the free list
  logic                              rd_list_empty;  // the tag's list empties in this cycle
  logic [      TW-1:0]               ret_rec;  // record of the retiring read
  logic [      TW-1:0]               ret_next;  // the read after it
  logic [BeatBits-1:0]               alloc_beats;

  assign rd_hit = rd_map_v_q[rq_id_q];
  assign rd_x_have = id_x_v_q[rq_id_q];
  assign rd_x_idx = rd_x_have ? id_x_q[rq_id_q] : x_pick;
  // A read whose ID holds a pin waits only for its ID's reads already sent, so only a read
  // without a pin falls back (a pinned ID's exclusive write would otherwise meet a stale
  // monitor entry under its pin at the partner).
  assign rd_x_fallback = rq_lock_q && !rd_x_have && (rq_wait_q == XWB'(XWAIT));
  assign rd_excl = rq_lock_q && !rd_x_fallback;
  // An exclusive read uses its ID's pin or claims one, once its ID has no read on another tag.
  assign rd_x_ok = (rd_x_have || x_any) && (!rd_hit || (rd_map_tag_q[rq_id_q] == x_tag(rd_x_idx)));
  assign rd_tag = rd_excl ? x_tag(
      rd_x_idx
  ) : rd_hit ? rd_map_tag_q[rq_id_q] : rd_free_q[rd_free_rd_q];
  assign rec_new = rec_free_q[rec_free_rd_q];
  // Fewer than N reads outstanding (so a record is free), and the ID is mapped or a tag is
  // free (for an exclusive read: a pin is usable).
  assign rd_ok = (rd_total_q < TotBits'(N)) &&
                              (rd_excl ? rd_x_ok
                                                 : (rd_hit || (rd_free_rd_q != rd_free_wr_q)));
  assign rd_x_alloc = rd_alloc && rd_excl;
  assign rd_x_claim = rd_x_alloc && !rd_x_have;
  assign trk.rd_alloc_tag = rd_tag;
  assign trk.rd_alloc_excl = rd_excl;
  assign rd_alloc = rq_v_q && rd_ok;
  assign rd_alloc_new = rd_alloc && !rd_hit;
  assign alloc_beats = BeatBits'(rq_len_q) + BeatBits'(1);

  assign trk.rd_beat_id = rd_id_q[trk.rd_beat_tag];
  assign trk.rd_beat_last = (rd_head_rem_q[trk.rd_beat_tag] == BeatBits'(1));

  assign rd_step = trk.rd_beat || drain_rd_take;
  assign rd_step_tag = trk.rd_beat ? trk.rd_beat_tag : rd_scan_q;
  assign rd_retire = drain_rd_take || (trk.rd_beat && trk.rd_beat_last);
  assign rd_list_empty = rd_retire && (rd_cnt_q[rd_step_tag] == CW'(1));
  assign rd_release = rd_list_empty && !(rd_alloc && (rd_tag == rd_step_tag));
  assign rd_push = rd_release && !is_x_tag(rd_step_tag);
  assign ret_rec = rd_head_q[rd_step_tag];
  assign ret_next = rec_next_q[ret_rec];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_cnt_q   <= '0;
      rd_total_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        rd_cnt_q[i] <= rd_cnt_q[i] + CW'(rd_alloc && (rd_tag == TW'(i)))
                                   - CW'(rd_retire && (rd_step_tag == TW'(i)));
      end
      rd_total_q <= rd_total_q + TotBits'(rd_alloc) - TotBits'(rd_retire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_map_v_q <= '0;
    end else begin
      if (rd_release) begin
        rd_map_v_q[rd_id_q[rd_step_tag]] <= 1'b0;
      end
      if (rd_alloc_new) begin
        rd_map_v_q[rq_id_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_alloc_new) begin
      rd_map_tag_q[rq_id_q] <= rd_tag;
      rd_id_q[rd_tag]       <= rq_id_q;
    end
  end

  // Tag and record free lists. Every allocation takes a record; every retirement returns one.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_free_rd_q  <= '0;
      rd_free_wr_q  <= TW'(NT);
      rec_free_rd_q <= '0;
      rec_free_wr_q <= '0;
      for (int unsigned i = 0; i < N; i++) begin
        rd_free_q[i]  <= TW'(i);
        rec_free_q[i] <= TW'(i);
      end
    end else begin
      if (rd_alloc_new && !rd_excl) begin
        rd_free_rd_q <= rd_free_rd_q + TW'(1);
      end
      if (rd_push) begin
        rd_free_q[rd_free_wr_q] <= rd_step_tag;
        rd_free_wr_q            <= rd_free_wr_q + TW'(1);
      end
      if (rd_alloc) begin
        rec_free_rd_q <= rec_free_rd_q + TW'(1);
      end
      if (rd_retire) begin
        rec_free_q[rec_free_wr_q] <= ret_rec;
        rec_free_wr_q             <= rec_free_wr_q + TW'(1);
      end
    end
  end

  // Per-tag read lists: datapath, valid only where the counts say so.
  always_ff @(posedge clk_i) begin
    if (rd_alloc) begin
      rec_beats_q[rec_new] <= alloc_beats;
    end
    // Head side: a beat counts down; a retirement moves to the next read.
    if (rd_step && !rd_retire) begin
      rd_head_rem_q[rd_step_tag] <= rd_head_rem_q[rd_step_tag] - BeatBits'(1);
    end
    if (rd_retire && !rd_list_empty) begin
      rd_head_q[rd_step_tag]     <= ret_next;
      rd_head_rem_q[rd_step_tag] <= rec_beats_q[ret_next];
    end
    // Tail side: append; a list that is empty, or empties in this cycle, restarts at it.
    if (rd_alloc) begin
      if ((rd_cnt_q[rd_tag] == '0) || (rd_list_empty && (rd_tag == rd_step_tag))) begin
        rd_head_q[rd_tag]     <= rec_new;
        rd_head_rem_q[rd_tag] <= alloc_beats;
      end else begin
        rec_next_q[rd_tail_q[rd_tag]] <= rec_new;
      end
      rd_tail_q[rd_tag] <= rec_new;
    end
  end

  // Pin choice ------------------------------------------------------------------------------
  for (genvar x = 0; x < XT; x++) begin : g_x
    // A pin whose owner's exclusive write is offered in this cycle is not idle either.
    assign x_idle[x]  = (rd_cnt_q[NT+x] == '0) && (wr_cnt_q[NT+x] == '0) &&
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

  // Pins: an exclusive read claims or reuses its pin; the pin's exclusive write marks it done.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      x_v_q     <= '0;
      x_wrote_q <= '0;
      id_x_v_q  <= '0;
    end else begin
      if (rd_x_claim) begin
        if (x_v_q[rd_x_idx]) begin
          id_x_v_q[x_owner_q[rd_x_idx]] <= 1'b0;
        end
        id_x_v_q[rq_id_q] <= 1'b1;
        x_v_q[rd_x_idx]   <= 1'b1;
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
      id_x_q[rq_id_q]     <= rd_x_idx;
    end
  end

  // Drain offer -----------------------------------------------------------------------------
  assign trk.rd_drain_valid = (rd_cnt_q[rd_scan_q] != '0);
  assign trk.rd_drain_id = rd_id_q[rd_scan_q];
  assign trk.rd_drain_beats = rd_head_rem_q[rd_scan_q];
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
      if (!trk.rd_drain_valid) rd_scan_q <= rd_scan_q + TW'(1);
      if (!trk.wr_drain_valid) wr_scan_q <= wr_scan_q + TW'(1);
    end
  end

endmodule
