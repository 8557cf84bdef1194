// dnb_axi_sub_driver: AXI4 subordinate driver with a memory model (part of
// dnb_axi_agent_pkg). AWREADY, WREADY and ARREADY are random at knobs.ready_pct (each channel
// independent, so W may be taken before its AW). A write is done when its AW and all its W
// beats are in: the strobed bytes are written to the memory and its B is queued after a random
// delay of 0 to knobs.rsp_delay_max cycles. A read is queued after such a delay when its AR is
// taken; its data is read from the memory beat by beat as it is sent. Responses of one ID
// leave in request order; among IDs with a response ready one is picked at random, and with
// knobs.r_interleave_pct an R burst may be paused for another ID's. knobs.err_pct of the
// responses are SLVERR (an exclusive write answered SLVERR writes nothing). With an error map
// (err_map, dnb_axi_err_map) a read beat in one of its windows gets the window's response and a
// write into one gets SLVERR or DECERR and writes nothing (an exclusive read with a beat in a
// window sets no monitor, and its other beats get OKAY). With knobs.rsp_stall_pct a response
// waits up to knobs.rsp_stall_max cycles more, so that responses of other IDs overtake it.
// Exclusive accesses (AMBA AXI protocol specification, exclusive accesses section), with
// knobs.excl_support: one monitor per ID. An exclusive read, when its AR is taken, sets its
// ID's monitor to the bytes it covers (address aligned to the total, LEN+1 beats of SIZE) and
// gets EXOKAY. An exclusive write, when its AW and last W beat are in, succeeds only when its
// ID's monitor holds exactly its own address range: it gets EXOKAY and writes memory; else it
// gets OKAY and memory is unchanged. Every write that changes a byte (including a successful
// exclusive one, and local_write(), another manager of the same memory) clears every monitor
// whose range holds that byte. Without knobs.excl_support exclusive accesses are answered OKAY
// and handled as normal ones (the fail-safe of a subordinate with no monitor).
// With knobs.ar_ready_wait_wlast ARREADY stays low while a write whose AW was taken still
// waits for its last W beat (AXI4 lets a subordinate make ARREADY wait on any other channel).
// Timing: cycle() per rising edge, sample then drive (nonblocking); valid holds until ready.
// flush() forgets everything in flight (a reset of the subordinate's domain).
class dnb_axi_sub_driver #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW  = 48,
    parameter int unsigned DW  = 1024
);
  typedef virtual dnb_axi_vif #(
      .ID_BITS  (IDW),
      .ADDR_BITS(AW),
      .DATA_BITS(DW)
  ) vif_t;
  localparam int unsigned SB = DW / 8;

  vif_t vif;
  dnb_axi_knobs knobs;
  dnb_axi_mem mem;
  dnb_axi_err_map err_map;  // error windows (null: none)
  longint unsigned cyc;
  dnb_axi_txn aw_q[$];  // AWs waiting for their W beats, in order
  bit [MAX_DATA_BITS-1:0] wd_q[$];  // W beats not yet matched to an AW
  bit [MAX_STRB_BITS-1:0] ws_q[$];
  dnb_axi_txn b_q[int unsigned][$];  // per ID: writes to answer, in order
  dnb_axi_txn r_q[int unsigned][$];  // per ID: reads to answer, in order
  int unsigned r_beat[int unsigned];  // per ID: next beat of the head read
  bit b_busy;
  bit r_busy;
  int unsigned r_cur;  // ID of the R beat on the bus
  int unsigned r_open;  // ID of the burst in progress
  bit r_open_valid;
  int unsigned n_wr;
  int unsigned n_rd;
  bit accept;  // take requests (else all readies low)
  longint unsigned hold_until;  // no response before this cycle
  bit [MAX_ADDR_BITS-1:0] mon_lo[int unsigned];  // ID -> first byte its monitor holds
  bit [MAX_ADDR_BITS-1:0] mon_hi[int unsigned];  // ID -> last byte
  int unsigned n_excl_ok;  // exclusive writes that succeeded
  int unsigned n_excl_fail;  // exclusive writes that failed (OKAY, memory unchanged)

  function new(vif_t v, dnb_axi_knobs k, dnb_axi_mem m);
    vif = v;
    knobs = k;
    mem = m;
    cyc = 0;
    b_busy = 0;
    r_busy = 0;
    r_open_valid = 0;
    n_wr = 0;
    n_rd = 0;
    accept = 1;
    hold_until = 0;
    n_excl_ok = 0;
    n_excl_fail = 0;
    err_map = null;
  endfunction

  // Response of a write from the error windows: DECERR when a transfer address lies in a DECERR
  // window, else SLVERR when one lies in an SLVERR window, else OKAY.
  function bit [1:0] write_window(dnb_axi_txn t);
    bit [1:0] w = RESP_OKAY;
    if (err_map == null) return RESP_OKAY;
    for (int unsigned k = 0; k < t.beats(); k++) begin
      bit [1:0] c = err_map.code_at(t.beat_addr(k));
      if (c == RESP_DECERR || (c == RESP_SLVERR && w == RESP_OKAY)) w = c;
    end
    return w;
  endfunction

  // A beat of the read lies in an error window.
  function bit read_in_window(dnb_axi_txn t);
    if (err_map == null) return 0;
    for (int unsigned k = 0; k < t.beats(); k++) begin
      if (err_map.code_at(t.beat_addr(k)) != RESP_OKAY) return 1;
    end
    return 0;
  endfunction

  // Cycle from which a response taken in this cycle may leave.
  function longint unsigned due();
    longint unsigned at = cyc + longint'($urandom_range(knobs.rsp_delay_max));
    if (knobs.rsp_stall_pct != 0 && dnb_axi_seq::pct(knobs.rsp_stall_pct) != 0) begin
      at += longint'($urandom_range(knobs.rsp_stall_max));
    end
    return at;
  endfunction

  // Byte range of an exclusive access (its address is aligned to the total by the rules).
  function void excl_range(dnb_axi_txn t, output bit [MAX_ADDR_BITS-1:0] lo,
                           output bit [MAX_ADDR_BITS-1:0] hi);
    lo = t.addr;
    hi = t.addr + MAX_ADDR_BITS'(t.beats() * t.size_bytes()) - 1;
  endfunction

  // A byte changes: every monitor holding it is cleared.
  function void touch(bit [MAX_ADDR_BITS-1:0] a);
    int unsigned ids[$];
    foreach (mon_lo[i]) begin
      if (a >= mon_lo[i] && a <= mon_hi[i]) ids.push_back(i);
    end
    foreach (ids[i]) begin
      mon_lo.delete(ids[i]);
      mon_hi.delete(ids[i]);
    end
  endfunction

  // Another manager of the same memory writes n bytes from a (data d, byte i at [8i +: 8]).
  function void local_write(bit [MAX_ADDR_BITS-1:0] a, int unsigned n, bit [MAX_DATA_BITS-1:0] d);
    for (int unsigned i = 0; i < n; i++) begin
      mem.write_byte(a + MAX_ADDR_BITS'(i), d[8*i+:8]);
      touch(a + MAX_ADDR_BITS'(i));
    end
  endfunction

  // Write the strobed bytes of a complete write into memory, clearing the monitors they hit.
  function void commit_write(dnb_axi_txn t);
    bit [MAX_ADDR_BITS-1:0] base;
    for (int unsigned k = 0; k < t.beats(); k++) begin
      base = t.beat_addr(k) & ~MAX_ADDR_BITS'(SB - 1);
      for (int unsigned b = 0; b < SB; b++) begin
        if (t.strb[k][b]) touch(base + MAX_ADDR_BITS'(b));
      end
      mem.write_beat(t, k, SB);
    end
  endfunction

  // A complete write: its response, and its effect on memory and the monitors.
  function bit [1:0] finish_write(dnb_axi_txn t);
    bit [MAX_ADDR_BITS-1:0] lo;
    bit [MAX_ADDR_BITS-1:0] hi;
    int unsigned id = int'(t.id);
    bit err = 1'(dnb_axi_seq::pct(knobs.err_pct));
    bit [1:0] w = write_window(t);
    if (w != RESP_OKAY) return w;
    if (!(t.lock && knobs.excl_support)) begin
      commit_write(t);
      return err ? RESP_SLVERR : RESP_OKAY;
    end
    if (err) return RESP_SLVERR;
    excl_range(t, lo, hi);
    if (mon_lo.exists(id) && mon_lo[id] == lo && mon_hi[id] == hi) begin
      commit_write(t);
      n_excl_ok++;
      return RESP_EXOKAY;
    end
    n_excl_fail++;
    return RESP_OKAY;
  endfunction

  // Response of a read when its AR is taken; an exclusive read sets its ID's monitor.
  function bit [1:0] start_read(dnb_axi_txn t);
    bit [MAX_ADDR_BITS-1:0] lo;
    bit [MAX_ADDR_BITS-1:0] hi;
    if (dnb_axi_seq::pct(knobs.err_pct) != 0) return RESP_SLVERR;
    if (!(t.lock && knobs.excl_support) || read_in_window(t)) return RESP_OKAY;
    excl_range(t, lo, hi);
    mon_lo[int'(t.id)] = lo;
    mon_hi[int'(t.id)] = hi;
    return RESP_EXOKAY;
  endfunction

  function bit idle();
    return aw_q.size() == 0 && wd_q.size() == 0 && b_q.size() == 0 && r_q.size() == 0 &&
        !b_busy && !r_busy;
  endfunction

  function void reset_outputs();
    vif.aw_ready <= 1'b0;
    vif.w_ready  <= 1'b0;
    vif.ar_ready <= 1'b0;
    vif.b_valid  <= 1'b0;
    vif.r_valid  <= 1'b0;
    b_busy = 0;
    r_busy = 0;
  endfunction

  // Forget every request in flight and every monitor (the subordinate's domain is reset; the
  // memory keeps its contents).
  function void flush();
    aw_q.delete();
    wd_q.delete();
    ws_q.delete();
    b_q.delete();
    r_q.delete();
    r_beat.delete();
    mon_lo.delete();
    mon_hi.delete();
    r_open_valid = 0;
    b_busy = 0;
    r_busy = 0;
  endfunction

  function void sample_req();
    dnb_axi_txn t;
    bit [1:0] rd_resp;
    if (vif.aw_valid && vif.aw_ready) begin
      t = new();
      t.is_write = 1;
      t.id = MAX_ID_BITS'(vif.aw_id);
      t.addr = MAX_ADDR_BITS'(vif.aw_addr);
      t.len = vif.aw_len;
      t.size = vif.aw_size;
      t.burst = vif.aw_burst;
      t.lock = vif.aw_lock;
      t.serial = n_wr++;
      aw_q.push_back(t);
    end
    if (vif.w_valid && vif.w_ready) begin
      wd_q.push_back(MAX_DATA_BITS'(vif.w_data));
      ws_q.push_back(MAX_STRB_BITS'(vif.w_strb));
    end
    if (vif.ar_valid && vif.ar_ready) begin
      t = new();
      t.is_write = 0;
      t.id = MAX_ID_BITS'(vif.ar_id);
      t.addr = MAX_ADDR_BITS'(vif.ar_addr);
      t.len = vif.ar_len;
      t.size = vif.ar_size;
      t.burst = vif.ar_burst;
      t.lock = vif.ar_lock;
      t.serial = n_rd++;
      t.t_start = due();
      rd_resp = start_read(t);
      t.resp.push_back(rd_resp);
      // Per-beat responses: a beat in an error window gets the window's.
      for (int unsigned k = 0; err_map != null && k < t.beats(); k++) begin
        bit [1:0] c = err_map.code_at(t.beat_addr(k));
        if (k != 0) t.resp.push_back(rd_resp);
        if (c != RESP_OKAY) t.resp[k] = c;
      end
      r_q[int'(t.id)].push_back(t);
    end
    // A write whose beats are all in is written and answered.
    while (aw_q.size() != 0 && wd_q.size() >= aw_q[0].beats()) begin
      t = aw_q.pop_front();
      for (int unsigned k = 0; k < t.beats(); k++) begin
        t.data.push_back(wd_q.pop_front());
        t.strb.push_back(ws_q.pop_front());
      end
      t.t_start = due();
      t.resp.push_back(finish_write(t));
      b_q[int'(t.id)].push_back(t);
    end
  endfunction

  function void sample_rsp();
    // A handshake of a response that flush() has forgotten only frees the channel.
    if (vif.b_valid && vif.b_ready) begin
      b_busy = 0;
      if (b_q.exists(r_id_b) && b_q[r_id_b].size() != 0) void'(b_q[r_id_b].pop_front());
      if (b_q.exists(r_id_b) && b_q[r_id_b].size() == 0) b_q.delete(r_id_b);
    end
    if (vif.r_valid && vif.r_ready && !(r_q.exists(r_cur) && r_q[r_cur].size() != 0)) begin
      r_busy = 0;
    end else if (vif.r_valid && vif.r_ready) begin
      r_busy = 0;
      r_beat[r_cur]++;
      if (r_beat[r_cur] == r_q[r_cur][0].beats()) begin
        void'(r_q[r_cur].pop_front());
        if (r_q[r_cur].size() == 0) r_q.delete(r_cur);
        r_beat[r_cur] = 0;
        r_open_valid  = 0;
      end
    end
  endfunction

  int unsigned r_id_b;  // ID of the B on the bus

  // IDs whose head response is due.
  function void ready_ids(ref dnb_axi_txn q[int unsigned][$], output int unsigned ids[$]);
    ids.delete();
    foreach (q[i]) begin
      if (q[i].size() != 0 && q[i][0].t_start <= cyc) ids.push_back(i);
    end
  endfunction

  function void drive_b();
    int unsigned ids[$];
    dnb_axi_txn  t;
    if (b_busy) return;
    ready_ids(b_q, ids);
    if (ids.size() == 0 || cyc < hold_until || dnb_axi_seq::pct(knobs.valid_gap_pct) != 0) begin
      vif.b_valid <= 1'b0;
      return;
    end
    r_id_b = ids[$urandom_range(ids.size()-1)];
    t = b_q[r_id_b][0];
    vif.b_valid <= 1'b1;
    vif.b_id <= IDW'(t.id);
    vif.b_resp <= t.resp[0];
    b_busy = 1;
  endfunction

  function void drive_r();
    int unsigned ids[$];
    dnb_axi_txn  t;
    int unsigned k;
    if (r_busy) return;
    ready_ids(r_q, ids);
    if (ids.size() == 0 || cyc < hold_until || dnb_axi_seq::pct(knobs.valid_gap_pct) != 0) begin
      vif.r_valid <= 1'b0;
      return;
    end
    if (!r_open_valid || dnb_axi_seq::pct(knobs.r_interleave_pct) != 0) begin
      r_open = ids[$urandom_range(ids.size()-1)];
      r_open_valid = 1;
    end
    r_cur = r_open;
    t = r_q[r_cur][0];
    if (!r_beat.exists(r_cur)) r_beat[r_cur] = 0;
    k = r_beat[r_cur];
    vif.r_valid <= 1'b1;
    vif.r_id <= IDW'(t.id);
    vif.r_data <= DW'(mem.read_beat(t, k, SB));
    vif.r_resp <= (k < t.resp.size()) ? t.resp[k] : t.resp[0];
    vif.r_last <= (k + 1 == t.beats());
    r_busy = 1;
  endfunction

  // ARREADY waits for the last W beat of a write taken on AW (knobs.ar_ready_wait_wlast).
  function bit ar_wait();
    return knobs.ar_ready_wait_wlast && aw_q.size() != 0;
  endfunction

  function void cycle();
    cyc++;
    if (!vif.rst_ni) begin
      reset_outputs();
      return;
    end
    sample_req();
    sample_rsp();
    drive_b();
    drive_r();
    vif.aw_ready <= accept && 1'(dnb_axi_seq::pct(knobs.ready_pct));
    vif.w_ready  <= accept && 1'(dnb_axi_seq::pct(knobs.ready_pct));
    vif.ar_ready <= accept && !ar_wait() && 1'(dnb_axi_seq::pct(knobs.ready_pct));
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      cycle();
    end
  endtask
endclass
