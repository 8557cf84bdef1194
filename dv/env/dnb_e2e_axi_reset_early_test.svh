// dnb_e2e_axi_reset_early_test: requests offered by die A's SoC from the first AXI clock edge
// after a reset of die A's AXI clock domain alone ends (part of dnb_env_pkg). AMBA AXI4 (reset):
// a manager may drive AWVALID, WVALID and ARVALID high, and a stream source TVALID, from the
// first rising ACLK edge after ARESETn is high. The test holds die A's arst_ni low for 20 AXI
// cycles on a quiet link, releases it between two edges, and from the next edge on drives die
// A's subordinate port itself (the agents are off): one write (AW, ID WR_ID, and its single W
// beat), one read (AR, ID RD_ID, one beat) and one stream beat, each valid held until its
// handshake, BREADY and RREADY high. The bench's AXI checkers of die A follow arst_ni itself
// (ctrl.chk_on_request), so they check the port from the release on. Checked, from the
// requirements (every request gets exactly one response) and the protocol section (link loss:
// new requests while the link is down get SLVERR without leaving the die):
//  - within RSP_MAX AXI cycles of the release, AW, W, AR and the stream beat are each taken
//    (a port that holds its ready low for ever hangs the SoC);
//  - the write gets exactly one B and the read exactly one R beat with RLAST, SLVERR when the
//    link was down at the request's handshake (else the scoreboard checks the response);
//    no second response arrives in the DUP_WAIT cycles after the first;
//  - both links go down and train again, fresh random traffic both ways, stream included,
//    passes the scoreboard, and on a quiet link every credit counter is back at its pool and
//    OUTSTANDING reads zero on both dies.
// The stream beat is taken while the link is down, so it may be dropped (protocol section, link
// loss): only its handshake is checked. Each wait is bounded.
class dnb_e2e_axi_reset_early_test #(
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
  // AXI cycles from the release by which every request is taken and answered.
  localparam int unsigned RSP_MAX = 2000;
  // AXI cycles after the last expected response in which no further response may arrive.
  localparam int unsigned DUP_WAIT = 500;
  localparam bit [IDW-1:0] WR_ID = IDW'(3);
  localparam bit [IDW-1:0] RD_ID = IDW'(5);
  localparam bit [AW-1:0] WR_ADDR = AW'(48'h1000);
  localparam bit [AW-1:0] RD_ADDR = AW'(48'h2000);
  localparam bit [2:0] FULL_SIZE = 3'($clog2(DW / 8));

  // What the early requests saw, per request: AXI cycle of the handshake after the release (0:
  // not taken), the link state and the port's synchronized reset at that edge.
  int unsigned aw_cyc;
  int unsigned w_cyc;
  int unsigned ar_cyc;
  int unsigned t_cyc;
  bit aw_link;
  bit ar_link;
  bit aw_in_rst;
  bit w_in_rst;
  bit ar_in_rst;
  bit t_in_rst;
  int unsigned n_b;  // B handshakes of WR_ID
  int unsigned n_rlast;  // R handshakes of RD_ID with RLAST
  int unsigned n_r;  // R handshakes of RD_ID
  bit [1:0] b_resp;
  bit [1:0] r_resp;
  bit down_seen[2];

  function new();
    super.new();
  endfunction

  // Drives the valids still owed and both readies, with nonblocking assignments just after an
  // edge, so that they replace what the (disabled or reset) agents drove at that edge.
  function void drive(bit aw_pend, bit w_pend, bit ar_pend, bit t_pend);
    env.s_vif[0].aw_valid <= aw_pend;
    env.s_vif[0].aw_id <= WR_ID;
    env.s_vif[0].aw_addr <= WR_ADDR;
    env.s_vif[0].aw_len <= 8'd0;
    env.s_vif[0].aw_size <= FULL_SIZE;
    env.s_vif[0].aw_burst <= BURST_INCR;
    env.s_vif[0].aw_lock <= 1'b0;
    env.s_vif[0].aw_cache <= 4'd0;
    env.s_vif[0].aw_prot <= 3'd0;
    env.s_vif[0].aw_qos <= 4'd0;
    env.s_vif[0].aw_region <= 4'd0;
    env.s_vif[0].w_valid <= w_pend;
    env.s_vif[0].w_data <= {(DW / 32) {32'hA5E1_0003}};
    env.s_vif[0].w_strb <= '1;
    env.s_vif[0].w_last <= 1'b1;
    env.s_vif[0].ar_valid <= ar_pend;
    env.s_vif[0].ar_id <= RD_ID;
    env.s_vif[0].ar_addr <= RD_ADDR;
    env.s_vif[0].ar_len <= 8'd0;
    env.s_vif[0].ar_size <= FULL_SIZE;
    env.s_vif[0].ar_burst <= BURST_INCR;
    env.s_vif[0].ar_lock <= 1'b0;
    env.s_vif[0].ar_cache <= 4'd0;
    env.s_vif[0].ar_prot <= 3'd0;
    env.s_vif[0].ar_qos <= 4'd0;
    env.s_vif[0].ar_region <= 4'd0;
    env.s_vif[0].b_ready <= 1'b1;
    env.s_vif[0].r_ready <= 1'b1;
    env.src_drv[0].vif.t_valid <= t_pend;
    env.src_drv[0].vif.t_data <= {(DW / 32) {32'h5EA1_0001}};
    env.src_drv[0].vif.t_keep <= '1;
    env.src_drv[0].vif.t_last <= 1'b1;
    env.src_drv[0].vif.t_dest <= '0;
    env.src_drv[0].vif.t_user <= '0;
  endfunction

  // Called just after the first AXI edge after the release: offers the requests from then on
  // and counts handshakes and responses at die A's port pins until every request is taken and
  // answered and DUP_WAIT more cycles have passed, or RSP_MAX cycles.
  task early_requests();
    bit aw_pend = 1;
    bit w_pend = 1;
    bit ar_pend = 1;
    bit t_pend = 1;
    int unsigned cyc = 0;
    int unsigned done_cyc = 0;
    aw_cyc = 0;
    w_cyc = 0;
    ar_cyc = 0;
    t_cyc = 0;
    n_b = 0;
    n_r = 0;
    n_rlast = 0;
    // The disabled manager driver still samples the port once its reset has ended: it is given
    // the write, so that it counts the W beat against it.
    env.mgr_drv[0].w_q.push_back(
        env.seq[0].make(1, MAX_ID_BITS'(WR_ID), MAX_ADDR_BITS'(WR_ADDR), 8'd0, FULL_SIZE, BURST_INCR
        ));
    while (cyc < RSP_MAX && (done_cyc == 0 || cyc < done_cyc + DUP_WAIT)) begin
      drive(aw_pend, w_pend, ar_pend, t_pend);
      @(posedge env.s_vif[0].clk_i);
      cyc++;
      for (int d = 0; d < 2; d++) if (!env.probe[d].link_up) down_seen[d] = 1;
      if (aw_pend && env.s_vif[0].aw_valid && env.s_vif[0].aw_ready) begin
        aw_pend = 0;
        aw_cyc = cyc;
        aw_link = env.probe[0].link_up;
        aw_in_rst = !env.s_vif[0].rst_ni;
      end
      if (w_pend && env.s_vif[0].w_valid && env.s_vif[0].w_ready) begin
        w_pend = 0;
        w_cyc = cyc;
        w_in_rst = !env.s_vif[0].rst_ni;
      end
      if (ar_pend && env.s_vif[0].ar_valid && env.s_vif[0].ar_ready) begin
        ar_pend = 0;
        ar_cyc = cyc;
        ar_link = env.probe[0].link_up;
        ar_in_rst = !env.s_vif[0].rst_ni;
      end
      if (t_pend && env.src_drv[0].vif.t_valid && env.src_drv[0].vif.t_ready) begin
        t_pend = 0;
        t_cyc = cyc;
        t_in_rst = !env.s_vif[0].rst_ni;
      end
      if (env.s_vif[0].b_valid && env.s_vif[0].b_ready && env.s_vif[0].b_id == WR_ID) begin
        n_b++;
        b_resp = env.s_vif[0].b_resp;
        rpt.info(
            $sformatf(
            "early: B of ID %0d resp %0d at AXI cycle %0d after the release", WR_ID, b_resp, cyc));
      end
      if (env.s_vif[0].r_valid && env.s_vif[0].r_ready && env.s_vif[0].r_id == RD_ID) begin
        n_r++;
        r_resp = env.s_vif[0].r_resp;
        if (env.s_vif[0].r_last) n_rlast++;
        rpt.info($sformatf(
                 "early: R of ID %0d resp %0d last %0b at AXI cycle %0d after the release",
                 RD_ID,
                 r_resp,
                 env.s_vif[0].r_last,
                 cyc
                 ));
      end
      if (done_cyc == 0 && !aw_pend && !w_pend && !ar_pend && !t_pend && n_b != 0 &&
          n_rlast != 0) begin
        done_cyc = cyc;
      end
      #1ps;
    end
    drive(0, 0, 0, 0);
    rpt.info($sformatf(
             {
               "early: handshakes at AXI cycles after the release (0: none): AW %0d W %0d AR %0d ",
               "stream %0d; taken in the port's synchronized reset: AW %0b W %0b AR %0b stream %0b"
             },
             aw_cyc,
             w_cyc,
             ar_cyc,
             t_cyc,
             aw_in_rst,
             w_in_rst,
             ar_in_rst,
             t_in_rst
             ));
  endtask

  task check_early();
    rpt.check(aw_cyc != 0, $sformatf(
              "early: AW of ID %0d not taken in %0d AXI cycles", WR_ID, RSP_MAX));
    rpt.check(w_cyc != 0, $sformatf(
              "early: W beat of ID %0d not taken in %0d AXI cycles", WR_ID, RSP_MAX));
    rpt.check(ar_cyc != 0, $sformatf(
              "early: AR of ID %0d not taken in %0d AXI cycles", RD_ID, RSP_MAX));
    rpt.check(t_cyc != 0, $sformatf("early: stream beat not taken in %0d AXI cycles", RSP_MAX));
    if (aw_cyc != 0) begin
      rpt.check(n_b == 1, $sformatf(
                {
                  "early: write ID %0d taken on AW at AXI cycle %0d after the release (port's ",
                  "synchronized reset %0s): %0d B responses, expected exactly 1"
                },
                WR_ID,
                aw_cyc,
                aw_in_rst ? "still low" : "high",
                n_b
                ));
      if (n_b != 0 && !aw_link) begin
        rpt.check(b_resp == RESP_SLVERR, $sformatf(
                  "early: write ID %0d taken with the link down answered %0d, expected SLVERR",
                  WR_ID,
                  b_resp
                  ));
      end
    end
    if (ar_cyc != 0) begin
      rpt.check(n_r == 1 && n_rlast == 1, $sformatf(
                {
                  "early: read ID %0d taken on AR at AXI cycle %0d after the release (port's ",
                  "synchronized reset %0s): %0d R beats (%0d with RLAST), expected exactly 1"
                },
                RD_ID,
                ar_cyc,
                ar_in_rst ? "still low" : "high",
                n_r,
                n_rlast
                ));
      if (n_r != 0 && !ar_link) begin
        rpt.check(r_resp == RESP_SLVERR, $sformatf(
                  "early: read ID %0d taken with the link down answered %0d, expected SLVERR",
                  RD_ID,
                  r_resp
                  ));
      end
    end
  endtask

  virtual task body();
    int unsigned waited;
    axis_mon_t   str_out;  // die B's stream output monitor, set aside while not compared
    axis_mon_t   str_none;  // stands in for it: never sampled, so nothing is compared
    set_backpressure(100, 0);
    reset_and_train();
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wr(1, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    traffic(8, "before the AXI reset");
    // Die A's checkers follow arst_ni itself from here on; the agents of die A's SoC stop.
    ctrl.chk_on_request <= 2'b01;
    @(posedge env.s_vif[0].clk_i);
    #1ps;
    env.mgr_drv[0].enabled = 0;
    env.src_drv[0].enabled = 0;
    env.sb[0].model.link_lost = 1;
    env.sb[1].model.link_lost = 1;
    // Stream beats of die A from here on are taken while the link is down: not compared.
    str_out = env.sb[0].dst_axis;
    str_none = new(env.sink_drv[1].vif);
    env.sb[0].dst_axis = str_none;
    down_seen = '{0, 0};
    ctrl.axi_rst_n <= 2'b10;
    ctrl.chk_rst_n <= 2'b10;
    waited = 0;
    while (env.s_vif[0].rst_ni && waited < 1000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(!env.s_vif[0].rst_ni, "die A's AXI port did not enter reset");
    // Die A's SoC is reset with its domain: it forgets what it held.
    env.sb[0].src_reset();
    env.mgr_drv[0].flush();
    env.src_drv[0].q.delete();
    env.flush_manager(0);
    env.sub_drv[0].flush();
    repeat (AXI_RESET_CYCLES) @(posedge env.s_vif[0].clk_i);
    #1ps;
    // arst_ni rises between two edges; from the next edge on die A's SoC drives its valids.
    ctrl.axi_rst_n <= 2'b11;
    ctrl.chk_rst_n <= 2'b11;
    @(posedge env.s_vif[0].clk_i);
    #1ps;
    rpt.info($sformatf("early: die A's arst_ni released; requests offered from link cycle %0d", lcyc
             ));
    early_requests();
    check_early();
    env.sb[0].model.s_q.delete();  // the stream beat, taken while the link is down
    env.mgr_drv[0].flush();  // also the write, if its W beat was taken in the reset
    env.mgr_drv[0].enabled = 1;
    env.src_drv[0].enabled = 1;
    // Both links down (seen at any point since the reset request) and up again.
    waited = 0;
    while (!(down_seen[0] && down_seen[1]) && waited < 200000) begin
      for (int d = 0; d < 2; d++) if (!env.probe[d].link_up) down_seen[d] = 1;
      wait_lclk(1);
      waited++;
    end
    rpt.check(
        down_seen[0] && down_seen[1], $sformatf(
        "early: link of die %s never went down after die A's AXI reset", down_seen[0] ? "B" : "A"));
    wait_links_up(200000, "early: after die A's AXI reset", waited);
    rpt.info($sformatf("early: links up again %0d link cycles after the requests", waited));
    release_stalls();
    wait_quiet(400000, "early: after die A's AXI reset");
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
    traffic(n_bursts / 2, "early: fresh traffic after die A's AXI reset");
    check_in_step("early: after die A's AXI reset");
  endtask
endclass
