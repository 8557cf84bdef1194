// dnb_e2e_axi_reset_test: a reset of die A's AXI clock domain alone (its arst_ni, 20 AXI
// cycles) while one of its ports is backed up, with die A's SoC dropping that port's valid in
// the cycle the reset request asserts (part of dnb_env_pkg). AMBA AXI4 (reset): a manager
// drives AWVALID, ARVALID and WVALID low in reset, a subordinate BVALID and RVALID, an
// AXI4-Stream source TVALID, and ARESETn may assert asynchronously; the integration section
// (resets) allows the AXI domain to be reset alone under traffic. Modes (the factory sets one):
//  - aw: die B's SoC takes no request, so die A's writes back up to its subordinate port
//    (AWVALID high, AWREADY low); die A's SoC then drops AWVALID (and WVALID) with the reset;
//  - stream: die B's stream sink holds TREADY low, so die A's stream input backs up (TVALID
//    high, TREADY low); die A's stream source drops TVALID with the reset;
//  - r: die B reads from die A and holds RREADY low, so the R data backs up to die A's
//    manager port (RVALID high, RREADY low); die A's SoC subordinate model drops RVALID with
//    the reset.
// The bench's AXI checkers of die A enter reset with the request (ctrl.chk_rst_n); the
// design's bound checkers must accept the drop. Checked, from the integration section (AXI
// domain alone): no assertion fires; both links go down and train again; every request of
// die B gets exactly one response (mode r: each of its reads SLVERR); no response reaches die A for
// a request from before its reset (the reference model has forgotten them); then fresh random
// traffic both ways, stream included, passes the scoreboard, and on a quiet link every credit
// counter is back at its pool and OUTSTANDING reads zero on both dies. Stream beats in flight
// at the reset may be lost or cut (protocol section, link loss) and are not compared. Each
// wait is bounded in link cycles.
class dnb_e2e_axi_reset_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_domain_reset_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  typedef dnb_axis_monitor#(
      .DW(DW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) axis_mon_t;

  // AXI cycles die A's arst_ni is held low: at least 8 cycles of the slower of aclk and lclk
  // (integration section, resets).
  localparam int unsigned AXI_RESET_CYCLES = 20;
  // AXI cycles the port must show valid high and ready low in a row before the reset.
  localparam int unsigned BACKED_UP_CYCLES = 32;
  localparam int unsigned BACKUP_MAX = 50000;  // link cycles to wait for the backed-up port
  localparam int unsigned READ_LEN = 63;  // LEN of die B's reads in mode r: 64 beats

  string mode;  // aw, stream or r

  function new(string m);
    super.new();
    mode = m;
  endfunction

  // The valid and ready of the port the mode backs up, as they stand between two AXI edges.
  function bit port_backed_up();
    case (mode)
      "aw": return env.s_vif[0].aw_valid && !env.s_vif[0].aw_ready;
      "stream": return env.src_drv[0].vif.t_valid && !env.src_drv[0].vif.t_ready;
      default: return env.sub_drv[0].vif.r_valid && !env.sub_drv[0].vif.r_ready;
    endcase
  endfunction

  // Waits until the port has been backed up for BACKED_UP_CYCLES AXI cycles in a row, then,
  // one AXI cycle later (valid high and ready low sampled at that edge), drops the port's
  // valid and asserts die A's AXI reset request together, between two edges, so that the
  // next edge samples both. ok is 0 when the port never backed up.
  task drop_with_reset(output bit ok);
    int unsigned run = 0;
    longint unsigned t0 = lcyc;
    ok = 0;
    while (lcyc - t0 < BACKUP_MAX) begin
      @(posedge env.s_vif[0].clk_i);
      #1ps;
      if (port_backed_up()) run++;
      else run = 0;
      if (run >= BACKED_UP_CYCLES) begin
        ok = 1;
        break;
      end
    end
    rpt.check(ok, $sformatf(
              "%s: die A's port not backed up (valid high, ready low %0d AXI cycles) in %0d cycles",
              mode,
              BACKED_UP_CYCLES,
              BACKUP_MAX
              ));
    if (!ok) return;
    @(posedge env.s_vif[0].clk_i);
    #1ps;
    // Die A's SoC: the manager, the stream source and the manager-port subordinate model all
    // drive their valids low from the reset request on and forget what they held.
    env.mgr_drv[0].flush();
    env.mgr_drv[0].reset_outputs();
    env.mgr_drv[0].enabled = 0;
    env.src_drv[0].q.delete();
    env.src_drv[0].busy = 0;
    env.src_drv[0].enabled = 0;
    env.src_drv[0].vif.t_valid <= 1'b0;
    env.sub_drv[0].accept = 0;
    env.sub_drv[0].flush();
    env.sub_drv[0].reset_outputs();
    ctrl.axi_rst_n <= 2'b10;
    ctrl.chk_rst_n <= 2'b10;
    rpt.info($sformatf(
             "%s: die A's valid dropped with its AXI reset request at link cycle %0d", mode, lcyc));
  endtask

  virtual task body();
    int unsigned waited;
    int unsigned b_slverr0;
    int unsigned b_out;
    bit ok;
    axis_mon_t str_out;  // die B's stream output monitor, set aside while not compared
    axis_mon_t str_none;  // stands in for it: never sampled, so nothing is compared
    set_backpressure(100, 0);
    reset_and_train();
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wr(1, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    traffic(8, "before the AXI reset");
    // Back up the mode's port.
    case (mode)
      "aw": begin
        env.sub_drv[1].accept = 0;
        for (int unsigned i = 0; i < 4 * outstanding; i++) begin
          env.mgr_drv[0].send(
              env.seq[0].make(
              1, MAX_ID_BITS'(i % 4), MAX_ADDR_BITS'(i * 4096), 8'd3, 3'($clog2(DW / 8)), BURST_INCR
              ));
        end
      end
      "stream": begin
        env.sink_drv[1].ready_pct = 0;
        env.src_drv[0].valid_gap_pct = 0;
        for (int unsigned i = 0; i < 64; i++) begin
          dnb_axis_beat q[$];
          env.sseq[0].packet(q);
          foreach (q[k]) env.src_drv[0].send(q[k]);
        end
      end
      default: begin
        env.mgr_knobs[1].r_ready_hold = 1;
        for (int unsigned i = 0; i < outstanding; i++) begin
          env.mgr_drv[1].send(env.seq[1].make(
                              0,
                              MAX_ID_BITS'(i),
                              MAX_ADDR_BITS'(i * 4096),
                              8'(READ_LEN),
                              3'($clog2(
                                  DW / 8
                              )),
                              BURST_INCR
                              ));
        end
      end
    endcase
    str_out = env.sb[0].dst_axis;
    drop_with_reset(ok);
    if (!ok) return;
    b_out = env.sb[1].model.outstanding();
    b_slverr0 = env.sb[1].model.n_slverr;
    env.sb[0].model.link_lost = 1;
    env.sb[1].model.link_lost = 1;
    // Stream beats of die A in flight at the reset may be lost or cut: not compared.
    str_none = new(env.sink_drv[1].vif);
    env.sb[0].dst_axis = str_none;
    env.sb[0].model.s_q.delete();
    waited = 0;
    while (env.s_vif[0].rst_ni && waited < 1000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(!env.s_vif[0].rst_ni, "die A's AXI port did not enter reset");
    // Die A's SoC is reset with its domain: it forgets its requests, and die B's it held.
    env.sb[0].src_reset();
    env.mgr_drv[0].flush();
    env.src_drv[0].q.delete();
    env.flush_manager(0);
    env.sub_drv[0].flush();
    repeat (AXI_RESET_CYCLES) @(posedge env.s_vif[0].clk_i);
    ctrl.axi_rst_n <= 2'b11;
    ctrl.chk_rst_n <= 2'b11;
    env.mgr_drv[0].enabled = 1;
    env.src_drv[0].enabled = 1;
    env.sub_drv[0].accept  = 1;
    rpt.info($sformatf("%s: die A's AXI domain out of reset", mode));
    // Die B's SoC takes and answers again (what it takes of die A's old requests is answered
    // into a link that discards it), and its stream sink takes beats again.
    env.mgr_knobs[1].r_ready_hold = 0;
    env.sink_drv[1].ready_pct = 100;
    env.sub_drv[1].accept = 1;
    wait_relinked({mode, ": after die A's AXI reset"}, 200000);
    waited = 0;
    while (env.sb[1].model.outstanding() != 0 && waited < 200000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.sb[1].model.outstanding() == 0, $sformatf(
              "%s: %0d requests of die B without a response %0d cycles after die A's AXI reset",
              mode,
              env.sb[1].model.outstanding(),
              waited
              ));
    if (mode == "r") begin
      rpt.check(b_out == outstanding, $sformatf(
                "r: %0d reads of die B outstanding at the reset, expected %0d", b_out, outstanding
                ));
      rpt.check(env.sb[1].model.n_slverr - b_slverr0 == b_out, $sformatf(
                "r: %0d SLVERR responses for die B's %0d reads outstanding at die A's AXI reset",
                env.sb[1].model.n_slverr - b_slverr0,
                b_out
                ));
    end
    rpt.info($sformatf(
             "%s: %0d requests of die B outstanding at the reset, %0d SLVERR responses after it",
             mode,
             b_out,
             env.sb[1].model.n_slverr - b_slverr0
             ));
    release_stalls();
    wait_quiet(400000, {mode, ": after die A's AXI reset"});
    // Die B's stream output quiet for 2,000 cycles: what was in flight has left.
    waited = 0;
    while (waited < 2000) begin
      wait_lclk(1);
      waited = (env.sink_drv[1].vif.t_valid) ? 0 : waited + 1;
    end
    str_out.q.delete();
    env.sb[0].dst_axis = str_out;
    env.sb[0].model.s_q.delete();
    env.sb[0].model.link_lost = 0;
    env.sb[1].model.link_lost = 0;
    traffic(n_bursts / 2, {mode, ": fresh traffic after die A's AXI reset"});
    check_in_step({mode, ": after die A's AXI reset"});
  endtask
endclass
