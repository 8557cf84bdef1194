// tb_regs_edges: edge cases of the register block (one dnb_regs at RF-control) over APB and its
// register-access sideband queues, expected values from the registers section, offsets from
// the IP-XACT description generated from the SystemRDL source (+ipxact_rf= gives the file):
//  remote    the partner's RR_RD_REQ/RR_WR_REQ with an offset that has a bit set above the
//            map's 12 offset bits (the low bits name STATUS and CTRL) answer with the error
//            bit and perform nothing (CTRL unchanged); remote writes to RR_STATUS and RR_RDATA
//            answer with the error bit; a remote read of CTRL answers without it;
//  timeout   a remote read taken by the queue and never answered, SB_TMO lowered from 4,096 to
//            64 after 300 link cycles: DONE and ERR within a few cycles of the write;
//  err_clr   an error (ERR_CRC) raised in exactly the link cycle of the ERR_CLR clear (the
//            register file's clear pulse, probed) while ERR_FIRST holds an earlier one:
//            ERR_FIRST is valid with ERR_CRC's code afterwards;
//  cnt_clr   a CNT_FLIT_TX event in exactly the cycle of the CNT_CLR clear: the counter reads 1.
// The units' side of the csr interface is zero except for the injected events. Clocks: link
// 500 MHz, APB 97 MHz (unrelated). A cycle watchdog fails the run.
module tb_regs_edges;
  import dnb_reg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL;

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

  dnb_apb_if #(.ADDR_BITS(12)) apb ();
  dnb_apb_vif vif (
      .clk_i (pclk),
      .rst_ni(rst_n)
  );
  dnb_csr_if #(.CFG(CFG)) csr ();
  dnb_sb_msg_if sb_tx ();
  dnb_sb_msg_if sb_rx ();
  logic                                    irq;
  // Injected events: err_evt/cnt_evt for one link cycle each; with err_at_clr/cnt_at_clr set,
  // the error ERR_CRC (the counter event CNT_FLIT_TX) in the cycle of the clear pulse.
  logic             [dnb_pkg::NUM_ERR-1:0] err_evt;
  logic             [dnb_pkg::NUM_CNT-1:0] cnt_evt;
  logic                                    err_at_clr;
  logic                                    cnt_at_clr;
  logic                                    err_clr_seen;
  logic                                    cnt_clr_seen;
  // Partner's register-access messages and the block's answers.
  logic                                    rx_valid;
  dnb_pkg::sb_msg_t                        rx_msg;
  dnb_pkg::sb_msg_t                        cpl_q        [$];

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
  // The clear pulses are the register file's own (probed), so that an event lands in exactly
  // their cycle; they depend on the APB access only, not on these inputs.
  assign err_clr_seen = u_regs.u_file.err_clr;
  assign cnt_clr_seen = u_regs.u_file.cnt_clr;
  assign csr.adp_err = err_evt |
      ((err_at_clr && err_clr_seen) ? dnb_pkg::NUM_ERR'(1 << dnb_pkg::ERR_CRC) : '0);
  assign csr.adp_cnt = cnt_evt |
      ((cnt_at_clr && cnt_clr_seen) ? dnb_pkg::NUM_CNT'(1 << dnb_pkg::CNT_FLIT_TX) : '0);
  assign csr.phy_lane_err = '0;
  assign csr.phy_err = '0;
  assign csr.sb_err = '0;
  assign csr.sb_cnt = '0;
  assign csr.prot_wr_outstanding = '0;
  assign csr.prot_rd_outstanding = '0;
  assign csr.prot_err = '0;
  assign sb_tx.ready = 1'b1;
  assign sb_rx.valid = rx_valid;
  assign sb_rx.msg = rx_msg;

  dnb_regs #(
      .CFG(CFG)
  ) u_regs (
      .pclk_i   (pclk),
      .prst_ni  (rst_n),
      .apb      (apb),
      .irq_o    (irq),
      .lclk_i   (lclk),
      .lrst_ni  (rst_n),
      .csr      (csr),
      .sb_tx    (sb_tx),
      .sb_rx    (sb_rx),
      .link_up_i(1'b0)
  );

  // Every message the block sends is kept (the queue always takes it).
  always @(posedge lclk) begin
    if (rst_n && sb_tx.valid) cpl_q.push_back(sb_tx.msg);
  end

  dnb_dv_watchdog #(
      .MAX_CYCLES(WATCHDOG_CYCLES),
      .NAME      ("regs_edges")
  ) u_watchdog (
      .clk_i (lclk),
      .done_i(done)
  );

  dnb_dv_pkg::dnb_dv_report rpt;
  dnb_apb_master            mst;
  dnb_ipxact_map            map;

  function automatic bit [11:0] off(string name);
    return 12'(map.by_name(name).offset);
  endfunction

  task automatic pulse_err(int unsigned code);
    @(posedge lclk);
    err_evt <= '0 | (1 << code);
    @(posedge lclk);
    err_evt <= '0;
  endtask

  task automatic pulse_cnt(int unsigned k);
    @(posedge lclk);
    cnt_evt <= '0 | (1 << k);
    @(posedge lclk);
    cnt_evt <= '0;
  endtask

  // One partner request (class SBC_REG, formats section: register access messages) and its
  // completion, which must come with the request's tag within a bound of link cycles.
  task automatic remote(bit write, bit [15:0] offset, bit [31:0] data, bit [4:0] tag,
                        output bit err, output bit [31:0] rdata);
    dnb_pkg::sb_msg_t m;
    int unsigned      n;
    m          = '0;
    m.mclass   = dnb_pkg::SBC_REG;
    m.opcode   = write ? dnb_pkg::RR_WR_REQ : dnb_pkg::RR_RD_REQ;
    m.tag      = tag;
    m.info     = 32'(offset);
    m.has_data = write;
    m.data     = 64'(data);
    cpl_q.delete();
    @(posedge lclk);
    rx_valid <= 1'b1;
    rx_msg   <= m;
    n = 0;
    do begin
      @(posedge lclk);
      n++;
    end while (!sb_rx.ready && n < 1000);
    rx_valid <= 1'b0;
    n = 0;
    while (cpl_q.size() == 0 && n < 2000) begin
      @(posedge lclk);
      n++;
    end
    err   = 1'b1;
    rdata = '0;
    if (cpl_q.size() == 0) begin
      rpt.error($sformatf("remote: no completion for offset 0x%0h", offset));
      return;
    end
    rpt.check(
        cpl_q[0].mclass == dnb_pkg::SBC_REG && cpl_q[0].tag == tag &&
                  cpl_q[0].opcode == (write ? dnb_pkg::RR_WR_CPL : dnb_pkg::RR_RD_CPL),
        $sformatf(
        "remote: completion class %0d opcode %0d tag %0d for offset 0x%0h",
        cpl_q[0].mclass,
        cpl_q[0].opcode,
        cpl_q[0].tag,
        offset
        ));
    err   = cpl_q[0].info[0];
    rdata = cpl_q[0].data[31:0];
  endtask

  task automatic t_remote();
    bit        err;
    bit [31:0] v;
    bit [31:0] ctrl0;
    mst.read(off("CTRL"), ctrl0);
    remote(1'b0, 16'(off("CTRL")), 32'd0, 5'd1, err, v);
    rpt.check(!err && v == ctrl0, $sformatf(
              "remote: read of CTRL err %0b data 0x%0h, CTRL 0x%0h", err, v, ctrl0));
    remote(1'b0, 16'h1000 | 16'(off("STATUS")), 32'd0, 5'd2, err, v);
    rpt.check(err, "remote: read of an offset past the map answered without the error bit");
    remote(1'b1, 16'h1000 | 16'(off("CTRL")), ~ctrl0, 5'd3, err, v);
    rpt.check(err, "remote: write to an offset past the map answered without the error bit");
    remote(1'b1, 16'h8000 | 16'(off("CTRL")), ~ctrl0, 5'd4, err, v);
    rpt.check(err, "remote: write to an offset with bit 15 set answered without the error bit");
    mst.read(off("CTRL"), v);
    rpt.check(v == ctrl0, $sformatf(
              "remote: CTRL 0x%0h after writes past the map, was 0x%0h (aliased)", v, ctrl0));
    remote(1'b1, 16'(off("RR_STATUS")), 32'hFFFF_FFFF, 5'd5, err, v);
    rpt.check(err, "remote: write to RR_STATUS answered without the error bit");
    remote(1'b1, 16'(off("RR_RDATA")), 32'h1234_5678, 5'd6, err, v);
    rpt.check(err, "remote: write to RR_RDATA answered without the error bit");
    mst.read(off("RR_RDATA"), v);
    rpt.check(v != 32'h1234_5678, "remote: a remote write changed RR_RDATA");
  endtask

  task automatic t_timeout();
    bit [31:0] v;
    int unsigned n;
    int unsigned t0;
    mst.write(off("SB_TMO"), 32'd4096);
    mst.write(off("RR_ADDR"), 32'(off("CTRL")));
    mst.write(off("RR_CMD"), 32'h1);
    repeat (300) @(posedge lclk);
    mst.read(off("RR_STATUS"), v);
    rpt.check(v[0] && !v[1], $sformatf("timeout: RR_STATUS 0x%0h before SB_TMO is lowered", v));
    t0 = 0;
    mst.write(off("SB_TMO"), 32'd64);
    // RR_STATUS: [0] BUSY, [1] DONE, [2] ERR. Polled over APB (about 20 link cycles a read).
    n = 0;
    do begin
      mst.read(off("RR_STATUS"), v);
      n++;
    end while (!v[1] && n < 20);
    rpt.check(v[1] && v[2] && n <= 3, $sformatf(
              "timeout: RR_STATUS 0x%0h after %0d reads since SB_TMO fell below the wait", v, n));
    $display("MEASURED regs_edges timeout_reads_after_lowering %0d%s (RR_STATUS reads, bound 3)",
             n, v[1] ? "" : "+");
  endtask

  task automatic t_err_clr();
    bit [31:0] v;
    // ERR_FIRST: [3:0] code, [15] valid. Cleared first (the time-out above logged one).
    mst.write(off("ERR_CLR"), 32'h1);
    repeat (8) @(posedge pclk);
    mst.read(off("ERR_FIRST"), v);
    rpt.check(!v[15], $sformatf("err_clr: ERR_FIRST 0x%0h after ERR_CLR", v));
    pulse_err(dnb_pkg::ERR_REPLAY_ESC);
    repeat (8) @(posedge pclk);
    mst.read(off("ERR_FIRST"), v);
    rpt.check(v[15] && v[3:0] == 4'(dnb_pkg::ERR_REPLAY_ESC), $sformatf(
              "err_clr: ERR_FIRST 0x%0h after ERR_REPLAY_ESC", v));
    err_at_clr = 1'b1;
    mst.write(off("ERR_CLR"), 32'h1);
    repeat (8) @(posedge pclk);
    err_at_clr = 1'b0;
    mst.read(off("ERR_FIRST"), v);
    rpt.check(v[15] && v[3:0] == 4'(dnb_pkg::ERR_CRC), $sformatf(
              "err_clr: ERR_FIRST 0x%0h after an ERR_CRC in the cycle of ERR_CLR", v));
  endtask

  task automatic t_cnt_clr();
    bit [31:0] v;
    for (int k = 0; k < 3; k++) pulse_cnt(dnb_pkg::CNT_FLIT_TX);
    repeat (8) @(posedge pclk);
    mst.read(off("CNT_FLIT_TX"), v);
    rpt.check(v == 32'd3, $sformatf("cnt_clr: CNT_FLIT_TX %0d after 3 events", v));
    cnt_at_clr = 1'b1;
    mst.write(off("CNT_CLR"), 32'h1);
    repeat (8) @(posedge pclk);
    cnt_at_clr = 1'b0;
    mst.read(off("CNT_FLIT_TX"), v);
    rpt.check(v == 32'd1, $sformatf(
              "cnt_clr: CNT_FLIT_TX %0d after an event in the cycle of CNT_CLR, expected 1", v));
  endtask

  initial begin
    string path;
    rst_n = 1'b0;
    done = 1'b0;
    err_evt = '0;
    cnt_evt = '0;
    err_at_clr = 1'b0;
    cnt_at_clr = 1'b0;
    rx_valid = 1'b0;
    rx_msg = '0;
    rpt = new("regs_edges");
    if (!$value$plusargs("ipxact_rf=%s", path)) path = "rtl/regs/dnb_regs_rfctl.xml";
    mst = new(vif, rpt, "RFCTL.apb");
    mst.idle();
    map = new();
    rpt.check(map.load(path), $sformatf("cannot read the description %s", path));
    repeat (20) @(posedge pclk);
    rst_n = 1'b1;
    repeat (5) @(posedge pclk);
    t_remote();
    t_timeout();
    t_err_clr();
    t_cnt_clr();
    rpt.summary();
    done = 1'b1;
    dnb_dv_pkg::dnb_dv_report::final_report("regs_edges");
    $finish;
  end
endmodule
