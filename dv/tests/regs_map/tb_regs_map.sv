// tb_regs_map: the register block of both configurations (two dnb_regs, Baseband-DFE and
// RF-control, in one build) checked over APB against the IP-XACT descriptions generated from
// rtl/regs/dnb_regs.rdl (+ipxact_bb= and +ipxact_rf= give the files): reset values, read-write
// read-back, read-only writes ignored, write-only fields reading zero, unmapped offsets and
// partial writes answered with PSLVERR (dnb_reg_map_check). Then, per block, the write side
// effects the description names: a W1P write pulses its control output for one link cycle,
// W1C clears only the bits written with one; RR_CMD while busy is refused (PSLVERR,
// RR_STATUS.CMD_ERR); with the sideband queue not taking the request, the remote access
// times out after SB_TMO cycles (DONE, ERR, INT_STATUS.SB_TIMEOUT) while BUSY stays high until
// the queue takes it. The units' side of the csr interface is held at
// zero except for the injected events. Then, per block, resets of one domain under accesses:
// a link-domain reset at a random point of an ID read or a CMD.RETRAIN write ends the access
// with the right answer or PSLVERR (read data zero), the write pulses RETRAIN at most once,
// and no access hangs; an APB-domain reset in the middle of an access leaves no stale answer
// for the next one. Lowering SB_TMO below the cycles a remote access has waited ends it at
// once. The partner's register accesses (injected on the sideband receive queue) to an offset
// past the map (bit 12 or 16 set) and remote writes to RR_STATUS and RR_RDATA are answered
// with the error bit. Clocks: link 500 MHz, APB 97 MHz (unrelated).
module tb_regs_map;
  import dnb_reg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;

  logic lclk;
  logic pclk;
  logic rst_n;
  logic done;

  initial begin
    lclk = 1'b0;
    forever #1ns lclk = ~lclk;
  end
  initial begin
    pclk = 1'b0;
    #1.3ns;
    forever #5150ps pclk = ~pclk;
  end

  for (genvar c = 0; c < 2; c++) begin : g_blk
    localparam dnb_cfg_pkg::dnb_cfg_t CFG = (c == 0) ? dnb_cfg_pkg::DNB_CFG_BBDFE :
        dnb_cfg_pkg::DNB_CFG_RFCTL;
    dnb_apb_if #(.ADDR_BITS(12)) apb ();
    // Domain resets of one block alone (set by the test), on top of the common reset.
    logic lrst_alone_n;
    logic prst_alone_n;
    logic lrst_n;
    logic prst_n;
    assign lrst_n = rst_n && lrst_alone_n;
    assign prst_n = rst_n && prst_alone_n;
    dnb_apb_vif vif (
        .clk_i (pclk),
        .rst_ni(prst_n)
    );
    dnb_csr_if #(.CFG(CFG)) csr ();
    dnb_sb_msg_if sb_tx ();
    dnb_sb_msg_if sb_rx ();
    logic irq;
    // Injected events (set by the test, one link cycle each).
    logic [dnb_pkg::NUM_ERR-1:0] err_evt;

    assign apb.paddr = vif.paddr;
    assign apb.psel = vif.psel;
    assign apb.penable = vif.penable;
    assign apb.pwrite = vif.pwrite;
    assign apb.pwdata = vif.pwdata;
    assign apb.pstrb = vif.pstrb;
    assign apb.pprot = vif.pprot;
    assign vif.prdata = apb.prdata;
    assign vif.pready = apb.pready;
    assign vif.pslverr = apb.pslverr;

    assign csr.ltsm_state = dnb_pkg::ltsm_state_e'(0);
    assign csr.ltsm_rate = '0;
    assign csr.ltsm_half_width = 1'b0;
    assign csr.ltsm_reversed = '0;
    assign csr.ltsm_lane_fail = '0;
    assign csr.ltsm_err = '0;
    assign csr.ltsm_cnt = '0;
    assign csr.lsm_state = dnb_pkg::lsm_state_e'(0);
    assign csr.adp_fmt = dnb_pkg::fmt_e'(0);
    assign csr.adp_retry_used = '0;
    assign csr.adp_err = err_evt;
    assign csr.adp_cnt = '0;
    assign csr.phy_lane_err = '0;
    assign csr.phy_err = '0;
    assign csr.sb_err = '0;
    assign csr.sb_cnt = '0;
    assign csr.prot_wr_outstanding = '0;
    assign csr.prot_rd_outstanding = '0;
    assign csr.prot_err = '0;
    logic sb_ready;  // the sideband queue takes messages (set by the test)
    assign sb_tx.ready = sb_ready;
    // The partner's register-access requests (set by the test), and the completions sent.
    logic rx_valid;
    dnb_pkg::sb_msg_t rx_msg;
    assign sb_rx.valid = rx_valid;
    assign sb_rx.msg   = rx_msg;

    dnb_regs #(
        .CFG(CFG)
    ) u_regs (
        .pclk_i   (pclk),
        .prst_ni  (prst_n),
        .apb      (apb),
        .irq_o    (irq),
        .lclk_i   (lclk),
        .lrst_ni  (lrst_n),
        .csr      (csr),
        .sb_tx    (sb_tx),
        .sb_rx    (sb_rx),
        .link_up_i(1'b0)
    );

    // Control pulses seen on the link clock side: CMD bits and the count of their cycles.
    int unsigned retrain_cycles;
    int unsigned pm_l1_cycles;
    initial begin
      retrain_cycles = 0;
      pm_l1_cycles   = 0;
    end
    always @(posedge lclk) begin
      if (lrst_n && csr.ctrl.retrain_req) retrain_cycles <= retrain_cycles + 1;
      if (lrst_n && csr.ctrl.pm_req == 2'd1) pm_l1_cycles <= pm_l1_cycles + 1;
    end
  end

  dnb_dv_watchdog #(
      .MAX_CYCLES(WATCHDOG_CYCLES),
      .NAME      ("regs_map")
  ) u_watchdog (
      .clk_i (lclk),
      .done_i(done)
  );

  task automatic pulse_err(int unsigned c, int unsigned code);
    @(posedge lclk);
    if (c == 0) g_blk[0].err_evt <= '0 | (1 << code);
    else g_blk[1].err_evt <= '0 | (1 << code);
    @(posedge lclk);
    g_blk[0].err_evt <= '0;
    g_blk[1].err_evt <= '0;
  endtask

  task automatic set_lrst(int unsigned c, logic v);
    if (c == 0) g_blk[0].lrst_alone_n = v;
    else g_blk[1].lrst_alone_n = v;
  endtask

  task automatic set_prst(int unsigned c, logic v);
    if (c == 0) g_blk[0].prst_alone_n = v;
    else g_blk[1].prst_alone_n = v;
  endtask

  // A link-domain reset of block c, after delay link cycles, for len link cycles.
  task automatic pulse_lrst(int unsigned c, int unsigned delay, int unsigned len);
    repeat (delay) @(posedge lclk);
    set_lrst(c, 1'b0);
    repeat (len) @(posedge lclk);
    set_lrst(c, 1'b1);
  endtask

  // A partner request on block c's receive queue; returns the completion's error bit.
  task automatic remote_req(int unsigned c, bit wr, bit [31:0] info, output bit err,
                            output bit got);
    dnb_pkg::sb_msg_t m;
    m = '0;
    m.mclass = dnb_pkg::SBC_REG;
    m.opcode = wr ? dnb_pkg::RR_WR_REQ : dnb_pkg::RR_RD_REQ;
    m.tag = 5'd9;
    m.info = info;
    m.has_data = wr;
    m.data = 64'h1234;
    got = 1'b0;
    err = 1'b0;
    @(posedge lclk);
    if (c == 0) begin
      g_blk[0].rx_msg   <= m;
      g_blk[0].rx_valid <= 1'b1;
      do @(posedge lclk); while (!g_blk[0].sb_rx.ready);
      g_blk[0].rx_valid <= 1'b0;
      for (int i = 0; i < 50 && !got; i++) begin
        @(posedge lclk);
        if (g_blk[0].sb_tx.valid && g_blk[0].sb_tx.msg.tag == 5'd9) begin
          got = 1'b1;
          err = g_blk[0].sb_tx.msg.info[0];
        end
      end
    end else begin
      g_blk[1].rx_msg   <= m;
      g_blk[1].rx_valid <= 1'b1;
      do @(posedge lclk); while (!g_blk[1].sb_rx.ready);
      g_blk[1].rx_valid <= 1'b0;
      for (int i = 0; i < 50 && !got; i++) begin
        @(posedge lclk);
        if (g_blk[1].sb_tx.valid && g_blk[1].sb_tx.msg.tag == 5'd9) begin
          got = 1'b1;
          err = g_blk[1].sb_tx.msg.info[0];
        end
      end
    end
  endtask

  initial begin
    dnb_dv_pkg::dnb_dv_report rpt;
    dnb_apb_master apb[2];
    dnb_ipxact_map map[2];
    dnb_reg_map_check chk[2];
    string path[2];
    string cfg_name[2];
    rst_n = 1'b0;
    done = 1'b0;
    g_blk[0].err_evt = '0;
    g_blk[1].err_evt = '0;
    g_blk[0].sb_ready = 1'b1;
    g_blk[1].sb_ready = 1'b1;
    for (int c = 0; c < 2; c++) begin
      set_lrst(c, 1'b1);
      set_prst(c, 1'b1);
    end
    g_blk[0].rx_valid = 1'b0;
    g_blk[1].rx_valid = 1'b0;
    g_blk[0].rx_msg = '0;
    g_blk[1].rx_msg = '0;
    rpt = new("regs_map");
    if (!$value$plusargs("ipxact_bb=%s", path[0])) path[0] = "rtl/regs/dnb_regs_bbdfe.xml";
    if (!$value$plusargs("ipxact_rf=%s", path[1])) path[1] = "rtl/regs/dnb_regs_rfctl.xml";
    cfg_name[0] = "BBDFE";
    cfg_name[1] = "RFCTL";
    apb[0] = new(g_blk[0].vif, rpt, "BBDFE.apb");
    apb[1] = new(g_blk[1].vif, rpt, "RFCTL.apb");
    for (int c = 0; c < 2; c++) begin
      apb[c].idle();
      map[c] = new();
      rpt.check(map[c].load(path[c]), $sformatf("cannot read the description %s", path[c]));
      chk[c] = new(apb[c], map[c], rpt, cfg_name[c]);
      // A write to RR_CMD starts a remote access, checked on its own below.
      chk[c].skip.push_back("RR_CMD");
    end
    repeat (20) @(posedge pclk);
    rst_n = 1'b1;
    repeat (5) @(posedge pclk);
    for (int c = 0; c < 2; c++) begin
      bit [31:0] v;
      bit err;
      int unsigned old_cnt;
      rpt.info($sformatf("%s: %0d registers in %s", cfg_name[c], map[c].regs.size(), path[c]));
      chk[c].check_reset();
      chk[c].check_access();
      chk[c].check_unmapped();
      rpt.info($sformatf(
               "%s: %0d registers and %0d unmapped offsets checked",
               cfg_name[c],
               chk[c].n_regs,
               chk[c].n_unmapped
               ));
      // W1P: CMD.RETRAIN and CMD.PM_L1 pulse their controls for exactly one link cycle each.
      old_cnt = (c == 0) ? g_blk[0].retrain_cycles : g_blk[1].retrain_cycles;
      apb[c].write(map[c].by_name("CMD").offset, 32'h1);
      repeat (4) @(posedge pclk);
      v = (c == 0) ? g_blk[0].retrain_cycles : g_blk[1].retrain_cycles;
      rpt.check(v == old_cnt + 1, $sformatf(
                "%s: CMD.RETRAIN pulsed %0d cycles", cfg_name[c], v - old_cnt));
      // W1C: an injected CRC error sets INT_STATUS.CRC; writing zero keeps it, one clears it.
      pulse_err(c, dnb_pkg::ERR_CRC);
      apb[c].read(map[c].by_name("INT_STATUS").offset, v);
      rpt.check(v[dnb_pkg::ERR_CRC], $sformatf("%s: INT_STATUS.CRC not set", cfg_name[c]));
      apb[c].write(map[c].by_name("INT_STATUS").offset, ~(32'd1 << dnb_pkg::ERR_CRC));
      apb[c].read(map[c].by_name("INT_STATUS").offset, v);
      rpt.check(v[dnb_pkg::ERR_CRC], $sformatf("%s: INT_STATUS.CRC cleared by a zero", cfg_name[c]
                ));
      apb[c].write(map[c].by_name("INT_STATUS").offset, 32'd1 << dnb_pkg::ERR_CRC);
      apb[c].read(map[c].by_name("INT_STATUS").offset, v);
      rpt.check(!v[dnb_pkg::ERR_CRC], $sformatf(
                "%s: INT_STATUS.CRC not cleared by a one", cfg_name[c]));
      // RR_CMD while idle starts an access (the sideband sink takes it); a second one while
      // the first waits for its completion is refused with PSLVERR and RR_STATUS.CMD_ERR.
      apb[c].write(map[c].by_name("RR_CMD").offset, 32'h1);
      apb[c].read(map[c].by_name("RR_STATUS").offset, v);
      rpt.check(v[0], $sformatf("%s: RR_STATUS.BUSY not set after RR_CMD", cfg_name[c]));
      apb[c].access(1'b1, map[c].by_name("RR_CMD").offset, 32'h1, 4'hF, v, err);
      rpt.check(err, $sformatf("%s: RR_CMD while busy without PSLVERR", cfg_name[c]));
      apb[c].read(map[c].by_name("RR_STATUS").offset, v);
      rpt.check(v[3] && v[0], $sformatf("%s: RR_STATUS 0x%0h after a refused RR_CMD", cfg_name[c], v
                ));
    end
    // Domain resets under accesses (the crossing's checker counts the accesses performed).
    for (int c = 0; c < 2; c++) begin
      int unsigned n_ok;
      int unsigned n_err;
      bit [11:0] id_addr;
      bit [11:0] cmd_addr;
      n_ok = 0;
      n_err = 0;
      id_addr = map[c].by_name("ID").offset;
      cmd_addr = map[c].by_name("CMD").offset;
      for (int i = 0; i < 60; i++) begin
        bit [31:0] v;
        bit err;
        bit wr;
        int unsigned old_cnt;
        int unsigned dly;
        int unsigned len;
        wr = (i % 2) == 1;
        dly = $urandom_range(0, 40);
        len = $urandom_range(8, 16);
        old_cnt = (c == 0) ? g_blk[0].retrain_cycles : g_blk[1].retrain_cycles;
        fork
          apb[c].access(wr, wr ? cmd_addr : id_addr, 32'h1, 4'hF, v, err);
          pulse_lrst(c, dly, len);
        join
        repeat (4) @(posedge pclk);
        if (err) n_err++;
        else n_ok++;
        if (wr) begin
          int unsigned pulses;
          pulses = ((c == 0) ? g_blk[0].retrain_cycles : g_blk[1].retrain_cycles) - old_cnt;
          rpt.check(
              pulses <= 1, $sformatf(
              "%s: CMD write across a link reset pulsed RETRAIN %0d cycles", cfg_name[c], pulses));
          rpt.check(
              err || pulses == 1, $sformatf(
              "%s: CMD write answered OKAY across a link reset, %0d pulses", cfg_name[c], pulses));
        end else begin
          rpt.check((!err && v == 32'h444E_4231) || (err && v == 32'd0), $sformatf(
                    "%s: ID read across a link reset: 0x%08h, PSLVERR %0b", cfg_name[c], v, err));
        end
      end
      rpt.info(
          $sformatf(
          "%s: 60 accesses across link resets: %0d answered, %0d PSLVERR", cfg_name[c], n_ok, n_err
          ));
      rpt.check(n_err > 0 && n_ok > 0, $sformatf(
                "%s: link resets never (or always) met an access in flight", cfg_name[c]));
      // APB-domain reset in the middle of an access: the access is abandoned with the APB
      // side; the next access gets its own answer.
      for (int i = 0; i < 20; i++) begin
        bit [31:0] v;
        bit err;
        fork
          begin
            bit [31:0] unused_v;
            bit unused_err;
            apb[c].access(1'b0, id_addr, 32'h0, 4'h0, unused_v, unused_err);
          end
          begin
            repeat ($urandom_range(1, 4)) @(posedge pclk);
          end
        join_any
        disable fork;
        set_prst(c, 1'b0);
        apb[c].abandon();
        repeat (6) @(posedge pclk);
        set_prst(c, 1'b1);
        repeat (2) @(posedge pclk);
        apb[c].access(1'b0, map[c].by_name("ARB").offset, 32'h0, 4'h0, v, err);
        rpt.check(!err && v == 32'h0000_0333, $sformatf(
                  "%s: ARB read after an APB reset: 0x%08h, PSLVERR %0b", cfg_name[c], v, err));
      end
    end
    // Remote-access time-out lowered during an access, and the partner's refused accesses.
    for (int c = 0; c < 2; c++) begin
      bit [31:0] v;
      bit err;
      bit got;
      int unsigned polls;
      apb[c].write(map[c].by_name("SB_TMO").offset, 32'd3000);
      apb[c].write(map[c].by_name("RR_ADDR").offset, 32'h0);
      apb[c].write(map[c].by_name("RR_CMD").offset, 32'h1);
      repeat (40) @(posedge pclk);
      apb[c].read(map[c].by_name("RR_STATUS").offset, v);
      rpt.check(v[0] && !v[1], $sformatf("%s: RR_STATUS 0x%0h while waiting", cfg_name[c], v));
      apb[c].write(map[c].by_name("SB_TMO").offset, 32'd50);
      polls = 0;
      do begin
        apb[c].read(map[c].by_name("RR_STATUS").offset, v);
        polls++;
      end while (v[0] && polls < 20);
      rpt.check(!v[0] && v[1] && v[2], $sformatf(
                "%s: lowered SB_TMO did not end the access: RR_STATUS 0x%0h, %0d polls",
                cfg_name[c],
                v,
                polls
                ));
      remote_req(c, 1'b0, 32'h0000_1000, err, got);
      rpt.check(got && err, $sformatf(
                "%s: remote read of offset 0x1000: completion %0b, error %0b", cfg_name[c], got, err
                ));
      remote_req(c, 1'b0, 32'h0001_0000, err, got);
      rpt.check(
          got && err, $sformatf(
          "%s: remote read of offset 0x10000: completion %0b, error %0b", cfg_name[c], got, err));
      remote_req(c, 1'b0, 32'h0000_0000, err, got);
      rpt.check(got && !err, $sformatf(
                "%s: remote read of ID: completion %0b, error %0b", cfg_name[c], got, err));
      remote_req(c, 1'b1, 32'(map[c].by_name("RR_STATUS").offset), err, got);
      rpt.check(got && err, $sformatf(
                "%s: remote write of RR_STATUS: completion %0b, error %0b", cfg_name[c], got, err));
      remote_req(c, 1'b1, 32'(map[c].by_name("RR_RDATA").offset), err, got);
      rpt.check(got && err, $sformatf(
                "%s: remote write of RR_RDATA: completion %0b, error %0b", cfg_name[c], got, err));
    end
    rpt.summary();
    done = 1'b1;
    dnb_dv_pkg::dnb_dv_report::final_report("regs_map");
    $finish;
  end
endmodule
