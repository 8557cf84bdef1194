// dnb_axi_mgr_driver: AXI4 manager driver (part of dnb_axi_agent_pkg). Bursts given to send()
// are presented on AW or AR in order, with random valid gaps, at most knobs.max_outstanding of
// each direction in flight. W beats follow AW order; the W beats of a burst start once its AW
// is presented (or, for knobs.w_lead_pct of the bursts, as soon as the burst is next in W
// order), never waiting for AWREADY. BREADY and RREADY are random at knobs.ready_pct, or held
// low by knobs.b_ready_hold and knobs.r_ready_hold. Two response dependencies that AXI4
// allows a manager (it orders nothing between the B and R channels): with knobs.r_ready_wait_b
// RREADY stays low from each AW handshake until a BVALID is seen, while writes taken on AW are
// unanswered; with knobs.b_ready_wait_r BREADY stays low from each AR handshake until an RVALID
// is seen, while reads taken on AR are unfinished. Exclusive accesses keep their send() order
// per ID across AR and AW (the AMBA AXI rules: the write part starts after the read part has
// completed, and matches the latest exclusive read of its ID): an exclusive write waits on AW
// until every exclusive read of its ID sent before it has completed, its W beats never lead its
// AW, and an exclusive read waits on AR while an exclusive write of its ID sent before it has
// not been answered (so no bridge or interconnect between can let the read overtake the
// write: AXI4 orders nothing between the read and write channels).
// flush() forgets everything in flight (a reset of the manager's domain).
// Timing: cycle() is called once per rising edge: it samples the handshakes of the edge, then
// drives the next values with nonblocking assignments. Valid holds with stable payload until
// ready. Responses are not checked here (see dnb_axi_monitor and dnb_axi_chk).
class dnb_axi_mgr_driver #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW  = 48,
    parameter int unsigned DW  = 1024
);
  typedef virtual dnb_axi_vif #(
      .ID_BITS  (IDW),
      .ADDR_BITS(AW),
      .DATA_BITS(DW)
  ) vif_t;
  localparam int unsigned SW = DW / 8;

  vif_t vif;
  dnb_axi_knobs knobs;
  dnb_axi_txn aw_q[$];  // writes not yet presented on AW
  dnb_axi_txn w_q[$];  // writes whose W beats are not all sent, in AW order
  dnb_axi_txn ar_q[$];  // reads not yet presented on AR
  bit aw_shown[int unsigned];  // serial -> AW presented
  bit aw_busy;
  bit w_busy;
  bit ar_busy;
  int unsigned w_beat;  // next beat of w_q[0]
  int unsigned wr_out;  // writes presented and not answered
  int unsigned rd_out;  // reads presented and not finished
  int unsigned n_aw;
  int unsigned n_w;
  int unsigned n_ar;
  int unsigned n_b;
  int unsigned n_rlast;
  bit enabled;
  bit w_lead_ok[int unsigned];  // serial -> W may lead AW
  int unsigned excl_rd_sent[int unsigned];  // ID -> exclusive reads given to send()
  int unsigned excl_rd_done[int unsigned];  // ID -> exclusive reads completed (RLAST)
  int unsigned excl_wr_need[int unsigned];  // serial -> exclusive reads it waits for
  int unsigned excl_wr_sent[int unsigned];  // ID -> exclusive writes given to send()
  int unsigned excl_wr_done[int unsigned];  // ID -> exclusive writes answered (B)
  bit wr_lock_q[int unsigned][$];  // ID -> LOCK of the writes taken on AW, oldest first
  dnb_axi_txn aw_cur;  // the write on AW
  int unsigned excl_rd_need[int unsigned];  // serial -> exclusive writes it waits for
  bit rd_lock_q[int unsigned][$];  // ID -> LOCK of the reads presented, oldest first
  int unsigned wr_taken;  // writes taken on AW and not answered
  int unsigned rd_taken;  // reads taken on AR and not finished
  bit b_seen;  // a BVALID seen since the latest AW handshake
  bit r_seen;  // an RVALID seen since the latest AR handshake

  function new(vif_t v, dnb_axi_knobs k);
    vif = v;
    knobs = k;
    aw_busy = 0;
    w_busy = 0;
    ar_busy = 0;
    w_beat = 0;
    wr_out = 0;
    rd_out = 0;
    n_aw = 0;
    n_w = 0;
    n_ar = 0;
    n_b = 0;
    n_rlast = 0;
    enabled = 1;
    wr_taken = 0;
    rd_taken = 0;
    b_seen = 0;
    r_seen = 0;
  endfunction

  // Queue one burst.
  function void send(dnb_axi_txn t);
    if (t.is_write) begin
      aw_q.push_back(t);
      w_q.push_back(t);
      w_lead_ok[t.serial] = !t.lock && 1'(dnb_axi_seq::pct(knobs.w_lead_pct));
      if (t.lock) begin
        excl_wr_need[t.serial] = excl_rd_sent.exists(int'(t.id)) ? excl_rd_sent[int'(t.id)] : 0;
        if (!excl_wr_sent.exists(int'(t.id))) excl_wr_sent[int'(t.id)] = 0;
        excl_wr_sent[int'(t.id)]++;
      end
    end else begin
      ar_q.push_back(t);
      if (t.lock) begin
        if (!excl_rd_sent.exists(int'(t.id))) excl_rd_sent[int'(t.id)] = 0;
        excl_rd_sent[int'(t.id)]++;
        excl_rd_need[t.serial] = excl_wr_sent.exists(int'(t.id)) ? excl_wr_sent[int'(t.id)] : 0;
      end
    end
  endfunction

  // Nothing queued, nothing in flight.
  function bit idle();
    return aw_q.size() == 0 && w_q.size() == 0 && ar_q.size() == 0 && wr_out == 0 &&
        rd_out == 0 && !aw_busy && !ar_busy;
  endfunction

  function int unsigned pending();
    return aw_q.size() + ar_q.size() + wr_out + rd_out;
  endfunction

  // Drive every output low (reset).
  function void reset_outputs();
    vif.aw_valid <= 1'b0;
    vif.w_valid  <= 1'b0;
    vif.ar_valid <= 1'b0;
    vif.b_ready  <= 1'b0;
    vif.r_ready  <= 1'b0;
    vif.w_last   <= 1'b0;
    aw_busy = 0;
    w_busy  = 0;
    ar_busy = 0;
  endfunction

  // Forget every queued and outstanding burst (the manager's domain is reset).
  function void flush();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    aw_shown.delete();
    w_lead_ok.delete();
    excl_rd_sent.delete();
    excl_rd_done.delete();
    excl_wr_need.delete();
    excl_wr_sent.delete();
    excl_wr_done.delete();
    wr_lock_q.delete();
    excl_rd_need.delete();
    rd_lock_q.delete();
    w_beat   = 0;
    wr_out   = 0;
    rd_out   = 0;
    wr_taken = 0;
    rd_taken = 0;
    aw_cur   = null;
  endfunction

  function void sample ();
    if (vif.aw_valid && vif.aw_ready) begin
      aw_busy = 0;
      n_aw++;
      wr_taken++;
      b_seen = 0;
      if (aw_cur != null) wr_lock_q[int'(aw_cur.id)].push_back(aw_cur.lock);
    end
    if (vif.ar_valid && vif.ar_ready) begin
      ar_busy = 0;
      n_ar++;
      rd_taken++;
      r_seen = 0;
    end
    // A response valid in this edge counts as seen, also when it is taken in this edge.
    if (vif.b_valid) b_seen = 1;
    if (vif.r_valid) r_seen = 1;
    if (vif.w_valid && vif.w_ready) begin
      w_busy = 0;
      n_w++;
      w_beat++;
      if (w_beat == w_q[0].beats()) begin
        aw_shown.delete(w_q[0].serial);
        w_lead_ok.delete(w_q[0].serial);
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end
    if (vif.b_valid && vif.b_ready) begin
      int unsigned id = int'(vif.b_id);
      n_b++;
      if (wr_out > 0) wr_out--;
      if (wr_taken > 0) wr_taken--;
      if (wr_lock_q.exists(id) && wr_lock_q[id].size() != 0) begin
        if (wr_lock_q[id].pop_front()) begin
          if (!excl_wr_done.exists(id)) excl_wr_done[id] = 0;
          excl_wr_done[id]++;
        end
      end
    end
    if (vif.r_valid && vif.r_ready && vif.r_last) begin
      int unsigned id = int'(vif.r_id);
      n_rlast++;
      if (rd_out > 0) rd_out--;
      if (rd_taken > 0) rd_taken--;
      if (rd_lock_q.exists(id) && rd_lock_q[id].size() != 0) begin
        if (rd_lock_q[id].pop_front()) begin
          if (!excl_rd_done.exists(id)) excl_rd_done[id] = 0;
          excl_rd_done[id]++;
        end
      end
    end
  endfunction

  function void drive_aw();
    dnb_axi_txn t;
    if (aw_busy) return;
    if (!enabled || aw_q.size() == 0 || wr_out >= knobs.max_outstanding || dnb_axi_seq::pct(
            knobs.valid_gap_pct
        ) != 0) begin
      vif.aw_valid <= 1'b0;
      return;
    end
    t = aw_q[0];
    if (t.lock && excl_wr_need[t.serial] != 0 && (!excl_rd_done.exists(
            int'(t.id)
        ) || excl_rd_done[int'(t.id)] < excl_wr_need[t.serial])) begin
      vif.aw_valid <= 1'b0;
      return;
    end
    void'(aw_q.pop_front());
    aw_cur = t;
    if (t.lock) excl_wr_need.delete(t.serial);
    vif.aw_valid <= 1'b1;
    vif.aw_id <= IDW'(t.id);
    vif.aw_addr <= AW'(t.addr);
    vif.aw_len <= t.len;
    vif.aw_size <= t.size;
    vif.aw_burst <= t.burst;
    vif.aw_lock <= t.lock;
    vif.aw_cache <= t.cache;
    vif.aw_prot <= t.prot;
    vif.aw_qos <= t.qos;
    vif.aw_region <= t.region;
    aw_shown[t.serial] = 1;
    aw_busy = 1;
    wr_out++;
  endfunction

  function void drive_w();
    dnb_axi_txn t;
    if (w_busy) return;
    if (!enabled || w_q.size() == 0 || dnb_axi_seq::pct(
            knobs.valid_gap_pct
        ) != 0 || dnb_axi_seq::pct(
            knobs.w_gap_pct
        ) != 0) begin
      vif.w_valid <= 1'b0;
      return;
    end
    t = w_q[0];
    if (!aw_shown.exists(t.serial) && !w_lead_ok[t.serial]) begin
      vif.w_valid <= 1'b0;
      return;
    end
    vif.w_valid <= 1'b1;
    vif.w_data  <= DW'(t.data[w_beat]);
    vif.w_strb  <= SW'(t.strb[w_beat]);
    vif.w_last  <= (w_beat + 1 == t.beats());
    w_busy = 1;
  endfunction

  function void drive_ar();
    dnb_axi_txn t;
    if (ar_busy) return;
    if (!enabled || ar_q.size() == 0 || rd_out >= knobs.max_outstanding || dnb_axi_seq::pct(
            knobs.valid_gap_pct
        ) != 0) begin
      vif.ar_valid <= 1'b0;
      return;
    end
    t = ar_q[0];
    if (t.lock && excl_rd_need[t.serial] != 0 && (!excl_wr_done.exists(
            int'(t.id)
        ) || excl_wr_done[int'(t.id)] < excl_rd_need[t.serial])) begin
      vif.ar_valid <= 1'b0;
      return;
    end
    void'(ar_q.pop_front());
    if (t.lock) excl_rd_need.delete(t.serial);
    rd_lock_q[int'(t.id)].push_back(t.lock);
    vif.ar_valid <= 1'b1;
    vif.ar_id <= IDW'(t.id);
    vif.ar_addr <= AW'(t.addr);
    vif.ar_len <= t.len;
    vif.ar_size <= t.size;
    vif.ar_burst <= t.burst;
    vif.ar_lock <= t.lock;
    vif.ar_cache <= t.cache;
    vif.ar_prot <= t.prot;
    vif.ar_qos <= t.qos;
    vif.ar_region <= t.region;
    ar_busy = 1;
    rd_out++;
  endfunction

  // BREADY waits for an RVALID (knobs.b_ready_wait_r).
  function bit b_wait();
    return knobs.b_ready_wait_r && rd_taken != 0 && !r_seen;
  endfunction

  // RREADY waits for a BVALID (knobs.r_ready_wait_b).
  function bit r_wait();
    return knobs.r_ready_wait_b && wr_taken != 0 && !b_seen;
  endfunction

  // One rising edge: sample, then drive.
  function void cycle();
    if (!vif.rst_ni) begin
      reset_outputs();
      return;
    end
    sample ();
    drive_aw();
    drive_w();
    drive_ar();
    vif.b_ready <= !knobs.b_ready_hold && !b_wait() && 1'(dnb_axi_seq::pct(knobs.ready_pct));
    vif.r_ready <= !knobs.r_ready_hold && !r_wait() && 1'(dnb_axi_seq::pct(knobs.ready_pct));
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      cycle();
    end
  endtask
endclass
