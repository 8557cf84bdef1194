// dnb_e2e_starve_test: a lone request or response behind saturated stream traffic of the same
// direction (part of dnb_env_pkg). With FLIT_TMR.PARTIAL_FLIT_TIMEOUT = T (+pft=T, 8 by
// default) on both dies, the adapter section emits a destination's partial DATA flit once its
// slots have waited T cycles since they arrived or since that destination's last DATA flit; a
// memory-mapped slot and stream slots never share a flit, so stream flits must not hold a
// lone AR or B back. Die A's stream input is offered a beat every AXI cycle (random packets,
// TREADY of die B's output always high) while, one at a time, +lone=N times each:
//  - die A's SoC sends a single-beat read: latency from its AR handshake on die A's s_axi to
//    ARVALID on die B's m_axi;
//  - die B's SoC sends a single-beat write: latency of its B, from the B handshake on die A's
//    m_axi to BVALID on die B's s_axi (the B travels with the stream).
// Bound, in link cycles (the AXI clock at the link clock's frequency): the adapter section's
// partial-flit bound, T + A + 1 with A the arbitration wait of the item's class (the other
// three requesters' ARB weights + 1 each, plus 3) in flit times F, plus the AXI-to-AXI
// latency of the performance section: 32 with 14 of them FDI to FDI at 256-byte flits; at
// 68-byte flits FDI to FDI is about 24 (performance section, credit round trip), so 42. F is
// the flit's bytes over the raw lane bytes per cycle, rounded up (1 at Baseband-DFE, 5 at
// RF-control). The items are first measured on an idle link against the same bound. An item
// not there within +lone_max=N cycles fails the run. Figures are printed as MEASURED lines,
// with the bound and, for comparison, T + one flit + the AXI-to-AXI latency.
class dnb_e2e_starve_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  localparam int unsigned AXI_TO_AXI = 32;  // performance section, target 3
  localparam int unsigned FDI_TO_FDI_256 = 14;  // its latency budget, 256-byte flits
  localparam int unsigned FDI_TO_FDI_68 = 24;  // its credit round trip, 68-byte flits
  localparam int unsigned FULL_SIZE = $clog2(DW / 8);  // AxSIZE of a full-width beat

  int unsigned pft;
  int unsigned n_lone;
  int unsigned lone_max;
  longint unsigned bound[2];  // AR (REQ class), B (RSP class)
  longint unsigned tight;  // T + one flit + AXI to AXI
  bit feeding;
  // Latency measurement of the item in flight (one at a time).
  bit ar_wait;
  bit b_wait;
  longint unsigned ar_t0;
  longint unsigned b_t0;
  longint unsigned ar_lat[$];
  longint unsigned b_lat[$];
  longint unsigned win_cycles;  // AXI cycles of the loaded window
  longint unsigned win_tvalid_low;  // of them, cycles without TVALID on die A's s_axis
  bit in_window;

  function new();
    super.new();
    if (!$value$plusargs("pft=%d", pft)) pft = 8;
    if (!$value$plusargs("lone=%d", n_lone)) n_lone = 6;
    if (!$value$plusargs("lone_max=%d", lone_max)) lone_max = 5000;
    feeding = 0;
    ar_wait = 0;
    b_wait = 0;
    win_cycles = 0;
    win_tvalid_low = 0;
    in_window = 0;
  endfunction

  // The handshakes and valids of the measured paths, at each AXI clock edge.
  task watch();
    forever begin
      @(posedge env.s_vif[0].clk_i);
      if (ar_wait && env.sub_drv[1].vif.ar_valid) begin
        ar_lat.push_back(lcyc - ar_t0);
        ar_wait = 0;
      end
      if (env.s_vif[0].ar_valid && env.s_vif[0].ar_ready) begin
        ar_t0   = lcyc;
        ar_wait = 1;
      end
      if (b_wait && env.s_vif[1].b_valid) begin
        b_lat.push_back(lcyc - b_t0);
        b_wait = 0;
      end
      if (env.sub_drv[0].vif.b_valid && env.sub_drv[0].vif.b_ready) begin
        b_t0   = lcyc;
        b_wait = 1;
      end
      if (in_window) begin
        win_cycles++;
        if (!env.src_drv[0].vif.t_valid) win_tvalid_low++;
      end
    end
  endtask

  // Keeps die A's stream source backlogged while feeding is set.
  task feed();
    while (feeding) begin
      if (env.src_drv[0].q.size() < 64) begin
        dnb_axis_beat q[$];
        env.sseq[0].packet(q);
        foreach (q[k]) env.src_drv[0].send(q[k]);
      end
      wait_lclk(1);
    end
  endtask

  // One lone item: a read of die A (is_ar) or a write of die B, then the wait until the
  // measured item reached the partner's port and the wait until its requester is idle again.
  task lone(bit is_ar, int unsigned k, output bit ok);
    int unsigned n0 = is_ar ? ar_lat.size() : b_lat.size();
    int unsigned waited = 0;
    int unsigned d = is_ar ? 0 : 1;
    dnb_axi_txn  t;
    t = env.seq[d].make(
        !is_ar,
        MAX_ID_BITS'(1 + k % 3),
        MAX_ADDR_BITS'(32'h0020_0000 + 4096 * k),
        8'd0,
        3'(FULL_SIZE),
        BURST_INCR
    );
    env.mgr_drv[d].send(t);
    while ((is_ar ? ar_lat.size() : b_lat.size()) == n0 && waited < lone_max) begin
      wait_lclk(1);
      waited++;
    end
    ok = (is_ar ? ar_lat.size() : b_lat.size()) != n0;
    rpt.check(ok, $sformatf(
              "lone %s not at the partner's port %0d cycles after it was queued",
              is_ar ? "AR" : "B",
              lone_max
              ));
    waited = 0;
    while (!env.mgr_drv[d].idle() && waited < lone_max) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.mgr_drv[d].idle(), $sformatf(
              "lone %s: not answered within %0d cycles", is_ar ? "read" : "write", lone_max));
    ok = ok && env.mgr_drv[d].idle();
  endtask

  function longint unsigned qmax(longint unsigned q[$], int unsigned from);
    longint unsigned m = 0;
    for (int unsigned i = from; i < q.size(); i++) if (q[i] > m) m = q[i];
    return m;
  endfunction

  // Checks and prints the latencies from entry from of each queue on.
  function void report(string what, int unsigned from_ar, int unsigned from_b, int unsigned n);
    longint unsigned ar_max = qmax(ar_lat, from_ar);
    longint unsigned b_max = qmax(b_lat, from_b);
    $display(
        "MEASURED top_starve %s %s lone_ar_cycles %0d bound %0d (one-flit figure %0d, %0d items)",
        cfg_name, what, ar_max, bound[0], tight, ar_lat.size() - from_ar);
    $display(
        "MEASURED top_starve %s %s lone_b_cycles %0d bound %0d (one-flit figure %0d, %0d items)",
        cfg_name, what, b_max, bound[1], tight, b_lat.size() - from_b);
    rpt.check(ar_lat.size() - from_ar == n && b_lat.size() - from_b == n, $sformatf(
              "%s: %0d AR and %0d B latencies measured of %0d each",
              what,
              ar_lat.size() - from_ar,
              b_lat.size() - from_b,
              n
              ));
    rpt.check(ar_max <= bound[0], $sformatf(
              "%s: lone AR latency %0d above the bound %0d", what, ar_max, bound[0]));
    rpt.check(b_max <= bound[1], $sformatf(
              "%s: lone B latency %0d above the bound %0d", what, b_max, bound[1]));
  endfunction

  // The bounds from the trained format and the ARB weights of die A (the sender).
  task set_bounds();
    bit [31:0] arb;
    int unsigned w[4];  // REQ, RSP, STREAM, credit return
    int unsigned flit_bytes;
    int unsigned flit_time;
    int unsigned fixed;
    rd(0, "ARB", arb);
    w[0] = fget("ARB", "REQ", arb);
    w[1] = fget("ARB", "RSP", arb);
    w[2] = fget("ARB", "STREAM", arb);
    w[3] = fget("ARB", "CREDIT", arb);
    flit_bytes = (env.probe[0].fmt == dnb_pkg::FMT_256) ? 256 : 68;
    flit_time = (flit_bytes + raw_bytes - 1) / raw_bytes;
    fixed = AXI_TO_AXI - FDI_TO_FDI_256;
    fixed += (env.probe[0].fmt == dnb_pkg::FMT_256) ? FDI_TO_FDI_256 : FDI_TO_FDI_68;
    for (int c = 0; c < 2; c++) begin
      int unsigned a = 3;
      for (int o = 0; o < 4; o++) if (o != c) a += w[o] + 1;
      bound[c] = longint'(pft + (a + 1) * flit_time + fixed);
      rpt.info($sformatf(
               "starve: %s bound %0d = timeout %0d + (A %0d + 1) x flit %0d + AXI to AXI %0d",
               c == 0 ? "AR" : "B",
               bound[c],
               pft,
               a,
               flit_time,
               fixed
               ));
    end
    tight = longint'(pft + flit_time + fixed);
  endtask

  virtual task body();
    bit [31:0] v;
    bit ok;
    int unsigned ar0;
    int unsigned b0;
    int unsigned sent0;
    set_backpressure(100, 0);
    for (int d = 0; d < 2; d++) env.sub_knobs[d].rsp_delay_max = 0;
    reset_and_train();
    for (int d = 0; d < 2; d++) begin
      rd(d, "FLIT_TMR", v);
      v = (v & ~field("FLIT_TMR", "PARTIAL_FLIT_TIMEOUT").mask()) |
          fval("FLIT_TMR", "PARTIAL_FLIT_TIMEOUT", pft);
      wr(d, "FLIT_TMR", v);
      rd_field(d, "FLIT_TMR", "PARTIAL_FLIT_TIMEOUT", v);
      rpt.check(v == pft, $sformatf("die %0d: PARTIAL_FLIT_TIMEOUT reads %0d", d, v));
    end
    rpt.check(env.probe[0].fmt != dnb_pkg::FMT_RAW, "starve: the link trained in Raw format");
    set_bounds();
    fork
      watch();
    join_none
    // Idle link.
    for (int unsigned k = 0; k < 3; k++) begin
      lone(1, k, ok);
      lone(0, k, ok);
      wait_lclk(200);
    end
    report("idle", 0, 0, 3);
    // Saturated stream, die A to die B.
    ar0 = ar_lat.size();
    b0 = b_lat.size();
    feeding = 1;
    fork
      feed();
    join_none
    wait_lclk(1000);
    sent0 = env.src_drv[0].n_sent;
    in_window = 1;
    for (int unsigned k = 0; k < n_lone; k++) begin
      lone(1, 3 + k, ok);
      if (!ok) break;
      lone(0, 3 + k, ok);
      if (!ok) break;
      wait_lclk(100);
    end
    in_window = 0;
    feeding   = 0;
    $display("MEASURED top_starve %s stream_beats_per_cycle %0.3f (%0d cycles, TVALID low in %0d)",
             cfg_name, real'(env.src_drv[0].n_sent - sent0) / real'(win_cycles), win_cycles,
             win_tvalid_low);
    rpt.check(win_tvalid_low == 0, $sformatf(
              "the stream was not offered every cycle (TVALID low in %0d cycles)", win_tvalid_low));
    report("stream", ar0, b0, n_lone);
    wait_quiet(200000, "starve");
  endtask
endclass
