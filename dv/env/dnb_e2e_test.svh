// dnb_e2e_test: base of the end-to-end tests of two dies back to back (part of dnb_env_pkg).
// A test is a class derived from this one, one per file, that implements body(); the bench
// creates it by name (+test=<name>, dnb_e2e_test_factory). The base holds what every test
// uses: reset and training of both dies, random traffic and backpressure, waiting until every
// request and beat was delivered and answered as the reference model says, the register
// description (the IP-XACT file generated from the register source, +ipxact=<file>) with
// register access by name on either die, and the device-model configurations (lanes, PLLs,
// sideband), which a test changes to inject its faults. run() starts the processes, calls
// body() and ends with the checks common to every test.
class dnb_e2e_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
);
  typedef dnb_e2e_env#(
      .IDW(IDW),
      .AW(AW),
      .DW(DW),
      .MIDW(MIDW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) env_t;
  typedef virtual dnb_e2e_ctrl_if ctrl_t;

  env_t env;
  ctrl_t ctrl;
  dnb_fe_pkg::dnb_fe_lane_cfg lane_cfg[2];  // channel A to B and B to A (set by the bench)
  dnb_fe_pkg::dnb_fe_pll_cfg pll_cfg[2];  // PLL of die A and die B
  dnb_fe_pkg::dnb_fe_sb_cfg sb_cfg[2];  // sideband A to B and B to A
  dnb_dv_pkg::dnb_dv_report rpt;
  dnb_ipxact_map map;  // the register description of the configuration
  string cfg_name;
  string test_name;
  int unsigned beat_slots;
  int unsigned raw_bytes;  // raw lane bytes per link cycle, per direction
  int unsigned outstanding;  // the configuration's OUTSTANDING
  int unsigned num_modules;
  int unsigned lanes;  // data lanes per module
  int unsigned phy_lanes;  // data and spare lanes per module
  int unsigned n_bursts;  // bursts per die and kind (+bursts=N)
  bit expect_traffic;  // the test sends AXI requests (checked at the end)
  longint unsigned lcyc;  // link clock cycles since the start
  longint unsigned crc_errs;  // flits received with a CRC error, both dies
  // FDI-to-FDI latency of stream beats, die A to die B
  longint unsigned fdi_tx_q[$];
  int unsigned fdi_rx_acc;
  longint unsigned fdi_lat_max;
  longint unsigned fdi_lat_min;
  int unsigned fdi_lat_n;
  dnb_e2e_soc_cfg soc;  // SoC behaviours of the run (+soc_* plusargs; off by default)

  function new();
    soc = new();
    lcyc = 0;
    crc_errs = 0;
    expect_traffic = 1;
    if (!$value$plusargs("bursts=%d", n_bursts)) n_bursts = 100;
    fdi_lat_reset();
  endfunction

  function void setup(env_t e, ctrl_t c, dnb_dv_pkg::dnb_dv_report r, string name, string test,
                      dnb_cfg_pkg::dnb_cfg_t cfg);
    string path;
    env = e;
    ctrl = c;
    rpt = r;
    cfg_name = name;
    test_name = test;
    beat_slots = dnb_cfg_pkg::beat_slots(cfg);
    raw_bytes = cfg.NUM_MODULES * cfg.LANES * cfg.LANE_WORD_BITS / 8;
    outstanding = cfg.OUTSTANDING;
    num_modules = cfg.NUM_MODULES;
    lanes = cfg.LANES;
    phy_lanes = dnb_cfg_pkg::phy_lanes(cfg);
    map = new();
    if (!$value$plusargs("ipxact=%s", path)) begin
      path = (name == "BBDFE") ? "rtl/regs/dnb_regs_bbdfe.xml" : "rtl/regs/dnb_regs_rfctl.xml";
    end
    rpt.check(map.load(path), $sformatf("cannot read the register description %s", path));
  endfunction

  // The test itself.
  virtual task body();
    rpt.error("dnb_e2e_test: body() not implemented");
  endtask

  // Register access by the description's names -------------------------------------------------
  function bit [11:0] reg_offset(string r);
    dnb_ipxact_reg x = map.by_name(r);
    if (x == null) begin
      rpt.error($sformatf("register %s not in the description", r));
      return 12'hFFC;
    end
    return x.offset;
  endfunction

  function dnb_ipxact_field field(string r, string f);
    dnb_ipxact_reg x = map.by_name(r);
    if (x != null) foreach (x.fields[i]) if (x.fields[i].name == f) return x.fields[i];
    rpt.error($sformatf("field %s.%s not in the description", r, f));
    return null;
  endfunction

  // The field's value in a register word.
  function bit [31:0] fget(string r, string f, bit [31:0] v);
    dnb_ipxact_field x = field(r, f);
    if (x == null) return '0;
    return (v & x.mask()) >> x.lsb;
  endfunction

  // A register word with only the field set to val.
  function bit [31:0] fval(string r, string f, bit [31:0] val);
    dnb_ipxact_field x = field(r, f);
    if (x == null) return '0;
    return (val << x.lsb) & x.mask();
  endfunction

  task rd(int unsigned d, string r, output bit [31:0] v);
    env.apb[d].read(reg_offset(r), v);
  endtask

  task wr(int unsigned d, string r, bit [31:0] v);
    env.apb[d].write(reg_offset(r), v);
  endtask

  // One field of a register of die d.
  task rd_field(int unsigned d, string r, string f, output bit [31:0] v);
    bit [31:0] w;
    rd(d, r, w);
    v = fget(r, f, w);
  endtask

  // Remote register access from die d to its partner, as the driver in sw/ performs it: wait
  // until RR_STATUS.BUSY is low, start, fail on RR_STATUS.CMD_ERR, then poll until BUSY is low
  // with DONE set and take ERR (and RR_RDATA for a read). err is set on any failure; polls
  // bounds each wait in APB reads.
  task remote(int unsigned d, bit write, bit [15:0] offset, bit [31:0] wdata,
              output bit [31:0] rdata, output bit err, input int unsigned polls = 400);
    bit [31:0] st;
    int unsigned n;
    rdata = '0;
    err = 1;
    n = 0;
    do begin
      rd(d, "RR_STATUS", st);
      n++;
    end while (fget(
        "RR_STATUS", "BUSY", st
    ) != 0 && n < polls);
    if (fget("RR_STATUS", "BUSY", st) != 0) return;
    wr(d, "RR_ADDR", 32'(offset));
    if (write) wr(d, "RR_WDATA", wdata);
    wr(d, "RR_CMD", write ? fval("RR_CMD", "WRITE", 1) : fval("RR_CMD", "READ", 1));
    n = 0;
    forever begin
      rd(d, "RR_STATUS", st);
      n++;
      if (fget("RR_STATUS", "CMD_ERR", st) != 0) return;
      if (fget("RR_STATUS", "BUSY", st) == 0 && fget("RR_STATUS", "DONE", st) != 0) break;
      if (n >= polls) return;
    end
    err = fget("RR_STATUS", "ERR", st) != 0;
    if (!write) rd(d, "RR_RDATA", rdata);
  endtask

  function void fdi_lat_reset();
    fdi_tx_q.delete();
    fdi_rx_acc  = 0;
    fdi_lat_max = 0;
    fdi_lat_min = '1;
    fdi_lat_n   = 0;
  endfunction

  // Link clock process: cycle count and the FDI latency of stream beats from die A to die B.
  task lclk_loop();
    forever begin
      @(posedge ctrl.clk_i);
      lcyc++;
      crc_errs += longint'(env.probe[0].crc_err) + longint'(env.probe[1].crc_err);
      if (!env.probe[0].link_up || !env.probe[1].link_up) begin
        fdi_tx_q.delete();
        fdi_rx_acc = 0;
        continue;
      end
      if (env.probe[0].fdi_tx_beat) fdi_tx_q.push_back(lcyc);
      fdi_rx_acc += env.probe[1].fdi_rx_slots;
      while (fdi_rx_acc >= beat_slots && fdi_tx_q.size() != 0) begin
        longint unsigned lat = lcyc - fdi_tx_q.pop_front();
        fdi_rx_acc -= beat_slots;
        fdi_lat_n++;
        if (lat > fdi_lat_max) fdi_lat_max = lat;
        if (lat < fdi_lat_min) fdi_lat_min = lat;
      end
    end
  endtask

  // Prints every LTSM and LSM state change of both dies (the log of a failing run shows the
  // path the link took).
  task state_log();
    dnb_pkg::ltsm_state_e lt_q[2];
    dnb_pkg::lsm_state_e  ls_q[2];
    for (int d = 0; d < 2; d++) begin
      lt_q[d] = env.probe[d].ltsm_state;
      ls_q[d] = env.probe[d].lsm_state;
    end
    forever begin
      @(posedge ctrl.clk_i);
      if (lcyc < 200) continue;  // the first reset is still reaching every flop
      for (int d = 0; d < 2; d++) begin
        if (env.probe[d].ltsm_state != lt_q[d] || env.probe[d].lsm_state != ls_q[d]) begin
          $display("STATE @%0d die %s: LTSM %s LSM %s", lcyc, (d == 0) ? "A" : "B",
                   env.probe[d].ltsm_state.name(), env.probe[d].lsm_state.name());
        end
        lt_q[d] = env.probe[d].ltsm_state;
        ls_q[d] = env.probe[d].lsm_state;
      end
    end
  endtask

  // The failed-lane mask of module m, receive direction of die d, from LANE_FAIL.
  task lane_fail_mask(int unsigned d, int unsigned m, output bit [127:0] mask);
    bit [31:0] w;
    mask = '0;
    for (int unsigned k = 0; k < (phy_lanes + 31) / 32; k++) begin
      wr(d, "LANE_FAIL_SEL", fval("LANE_FAIL_SEL", "WORD", k) | fval("LANE_FAIL_SEL", "MODULE", m));
      rd(d, "LANE_FAIL", w);
      mask[32*k+:32] = w;
    end
  endtask

  task wait_lclk(int unsigned n);
    repeat (n) @(posedge ctrl.clk_i);
  endtask

  function bit links_up();
    return env.probe[0].link_up && env.probe[1].link_up;
  endfunction

  // Wait up to max_cycles for both links up; returns the cycles waited.
  task wait_links_up(int unsigned max_cycles, string what, output int unsigned waited);
    waited = 0;
    while (!links_up() && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(links_up(), $sformatf(
              "%s: links not up within %0d cycles (LTSM %s / %s, LSM %s / %s)",
              what,
              max_cycles,
              env.probe[0].ltsm_state.name(),
              env.probe[1].ltsm_state.name(),
              env.probe[0].lsm_state.name(),
              env.probe[1].lsm_state.name()
              ));
  endtask

  // Wait up to max_cycles until the LSMs of both dies are in state s; ok says whether they are.
  task wait_both(dnb_pkg::lsm_state_e s, int unsigned max_cycles, string what, output bit ok);
    int unsigned waited = 0;
    while (!(env.probe[0].lsm_state == s && env.probe[1].lsm_state == s) &&
           waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    ok = env.probe[0].lsm_state == s && env.probe[1].lsm_state == s;
    rpt.check(ok, $sformatf(
              "%s: LSMs %s / %s after %0d cycles, expected %s",
              what,
              env.probe[0].lsm_state.name(),
              env.probe[1].lsm_state.name(),
              max_cycles,
              s.name()
              ));
  endtask

  // Reset both dies and wait until both links are up.
  task reset_and_train(int unsigned max_cycles = 400000);
    int unsigned waited;
    ctrl.rst_n <= 1'b0;
    wait_lclk(100);
    env.flush();
    ctrl.rst_n <= 1'b1;
    wait_links_up(max_cycles, "after reset", waited);
    rpt.info($sformatf(
             "%s: links up %0d cycles after reset, format %s, rate %0d, half width %0b",
             cfg_name,
             waited,
             env.probe[0].fmt.name(),
             env.probe[0].rate,
             env.probe[0].half_width
             ));
  endtask

  // Wait until every driver is idle and both directions are drained.
  task wait_quiet(int unsigned max_cycles, string what);
    int unsigned waited = 0;
    while (!env.quiet() && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.quiet(), $sformatf(
              "%s: traffic not drained after %0d cycles (%s; %s)",
              what,
              max_cycles,
              env.sb[0].summary(),
              env.sb[1].summary()
              ));
    if (!env.quiet()) env.dump();
  endtask

  function void queue_random(int unsigned d, int unsigned writes, int unsigned reads,
                             int unsigned packets);
    for (int unsigned i = 0; i < writes; i++) env.mgr_drv[d].send(env.seq[d].next(1));
    for (int unsigned i = 0; i < reads; i++) env.mgr_drv[d].send(env.seq[d].next(0));
    for (int unsigned i = 0; i < packets; i++) begin
      dnb_axis_beat q[$];
      env.sseq[d].packet(q);
      foreach (q[k]) env.src_drv[d].send(q[k]);
    end
  endfunction

  function void set_backpressure(int unsigned ready_pct, int unsigned gap_pct);
    for (int d = 0; d < 2; d++) begin
      env.mgr_knobs[d].ready_pct = ready_pct;
      env.mgr_knobs[d].valid_gap_pct = gap_pct;
      env.sub_knobs[d].ready_pct = ready_pct;
      env.sub_knobs[d].valid_gap_pct = gap_pct;
      env.src_drv[d].valid_gap_pct = gap_pct;
      env.sink_drv[d].ready_pct = ready_pct;
    end
  endfunction

  // Random traffic both ways with backpressure, and the wait until it drained.
  task traffic(int unsigned n, string what, int unsigned max_cycles = 400000);
    for (int d = 0; d < 2; d++) queue_random(d, n, n, n / 4);
    wait_quiet(max_cycles, what);
  endtask

  // Die A's SoC queues n writes and n reads of len+1 beats each (IDs 0 to 7) while die B's SoC
  // takes no request, and waits until die A's subordinate port has taken all of them (they
  // are then outstanding). Returns 1 when all 2 n were taken within max_cycles.
  task fill_outstanding(int unsigned n, int unsigned len, output bit all_taken,
                        input int unsigned max_cycles = 50000);
    int unsigned waited = 0;
    int unsigned wr0 = env.sb[0].model.n_wr;
    int unsigned rd0 = env.sb[0].model.n_rd;
    env.sub_drv[1].accept = 0;
    for (int unsigned i = 0; i < n; i++) begin
      env.mgr_drv[0].send(
          env.seq[0].make(
          1, MAX_ID_BITS'(i % 8), MAX_ADDR_BITS'(i * 4096), 8'(len), 3'($clog2(DW / 8)), BURST_INCR
          ));
      env.mgr_drv[0].send(env.seq[0].make(
                          0,
                          MAX_ID_BITS'(i % 8),
                          MAX_ADDR_BITS'(i * 4096 + 2048),
                          8'(len),
                          3'($clog2(
                              DW / 8
                          )),
                          BURST_INCR
                          ));
    end
    while ((env.sb[0].model.n_wr - wr0 < n || env.sb[0].model.n_rd - rd0 < n) &&
           waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    all_taken = (env.sb[0].model.n_wr - wr0 == n) && (env.sb[0].model.n_rd - rd0 == n);
    rpt.check(all_taken, $sformatf(
              "die A took %0d writes and %0d reads of %0d each",
              env.sb[0].model.n_wr - wr0,
              env.sb[0].model.n_rd - rd0,
              n
              ));
  endtask

  // After a link loss with every request of die A outstanding: each gets exactly one
  // response, SLVERR (the model checks one response per request and counts the SLVERRs).
  task check_all_slverr(int unsigned n, string what, int unsigned max_cycles = 400000);
    int unsigned waited = 0;
    int unsigned b0 = env.sb[0].model.n_slverr;
    while (env.sb[0].model.outstanding() != 0 && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.sb[0].model.outstanding() == 0, $sformatf(
              "%s: %0d requests without a response %0d cycles after the loss",
              what,
              env.sb[0].model.outstanding(),
              max_cycles
              ));
    rpt.check(env.sb[0].model.n_slverr - b0 == 2 * n, $sformatf(
              "%s: %0d SLVERR responses for %0d requests outstanding",
              what,
              env.sb[0].model.n_slverr - b0,
              2 * n
              ));
    rpt.info($sformatf(
             "%s: %0d SLVERR responses, %0d cycles after the loss",
             what,
             env.sb[0].model.n_slverr,
             waited
             ));
    wait_lclk(2000);
    rpt.check(env.sb[0].model.outstanding() == 0 && env.sb[0].model.n_slverr - b0 == 2 * n,
              $sformatf("%s: a second response to a request", what));
  endtask

  // After a link drop: waits until both dies have had their link down (a die may stay in
  // RETRAIN with its link up for a while) and then until both links are up again, each wait
  // at most max_cycles (+relink_max=N overrides it).
  task wait_relinked(string what, int unsigned max_cycles = 1000000);
    int unsigned waited = 0;
    bit down[2] = '{0, 0};
    void'($value$plusargs("relink_max=%d", max_cycles));  // a run may bound the wait
    while (!(down[0] && down[1]) && waited < max_cycles) begin
      for (int d = 0; d < 2; d++) if (!env.probe[d].link_up) down[d] = 1;
      wait_lclk(1);
      waited++;
    end
    rpt.check(down[0] && down[1], $sformatf(
              "%s: link of die %s never went down", what, down[0] ? "B" : "A"));
    wait_links_up(max_cycles, what, waited);
    rpt.info($sformatf("%s: links up again %0d cycles after both went down", what, waited));
  endtask

  // Lets every stalled SoC model take its requests and answer again, and waits until the
  // manager-port drivers have answered them (so that the AXI checkers' end-of-test check sees
  // nothing left).
  task release_stalls(int unsigned max_cycles = 100000);
    int unsigned waited = 0;
    for (int d = 0; d < 2; d++) begin
      env.sub_drv[d].accept = 1;
      env.sub_drv[d].hold_until = 0;
    end
    while (!(env.sub_drv[0].idle() && env.sub_drv[1].idle()) && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.sub_drv[0].idle() && env.sub_drv[1].idle(),
              "manager-port requests still unanswered at the end");
  endtask

  task run();
    rpt.info($sformatf("%s: test %s, %0d bursts", cfg_name, test_name, n_bursts));
    ctrl.rst_n <= 1'b0;
    ctrl.die_rst_n <= 2'b11;
    ctrl.done <= 1'b0;
    fork
      lclk_loop();
      state_log();
    join_none
    env.apb[0].idle();
    env.apb[1].idle();
    soc.read_plusargs();
    if (soc.any()) begin
      soc.apply(env.mgr_knobs, env.sub_knobs, '{env.sb[1].model, env.sb[0].model}, DW / 8);
      for (int d = 0; d < 2; d++) env.sub_drv[d].err_map = soc.err_map[d];
      rpt.info(soc.str());
    end
    env.run();
    body();
    rpt.info(env.sb[0].summary());
    rpt.info(env.sb[1].summary());
    if (expect_traffic) begin
      rpt.check(env.sb[0].model.n_wr + env.sb[1].model.n_wr > 0, "no request was sent");
    end
    ctrl.done <= 1'b1;
  endtask
endclass
