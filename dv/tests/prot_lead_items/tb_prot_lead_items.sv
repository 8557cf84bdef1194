// tb_prot_lead_items: two dies' protocol layers over the FDI loopback model (tb_prot_bench)
// exchange random AXI4 and stream traffic shaped to reach every FDI item shape that the
// interfaces section (FDI transmit items) allows: AW with its burst's first W beat, W beats
// with WS slots (partial strobes in full, narrow and unaligned INCR, WRAP and FIXED bursts),
// narrow beats on their implied strobes, AR between W beats, R groups of 1 to 8 beats and B,
// stream packets with a new TDEST every beat and short TKEEP on TLAST beats, random TUSER.
// The scoreboards of tb_prot_env compare every port with the reference model; per direction
// tb_lead_fdi_mon decodes the sending die's FDI items and checks the request stream against
// the test's writes with implied strobes computed by the test bench (tb_lead_strb), the
// message structure of the other classes, and the credit and slot accounting (BEAT_SLOTS plus
// the lead count per beat item); dnb_fdi_chk checks each FDI's handshakes and lead slots.
// Phases: random traffic with valid gaps and backpressure, then the same mix with every ready
// high (long groups, items back to back). The scenarios that any item format reaches are
// checked in every run; +lead_shapes=1 also requires the lead-item shapes (a header leading
// its first beat, WS slots leading their beat), which only a bridge that sends lead items
// reaches. +bursts=N sets the bursts per die and phase.
module tb_prot_lead_items #(
    parameter bit RFCTL = 1'b0
);
  import dnb_axi_agent_pkg::*;
  import tb_prot_pkg::*;
  import tb_prot_lead_pkg::*;
  import dnb_dv_pkg::*;

  localparam dnb_cfg_pkg::dnb_cfg_t CFG =
      RFCTL ? dnb_cfg_pkg::DNB_CFG_RFCTL : dnb_cfg_pkg::DNB_CFG_BBDFE;
  // Flit times and FDI-to-FDI delay as in prot_loopback: 68-byte flits over 16 lanes take
  // 4.25 cycles each at RF-control, and its credits travel in CTRL flits.
  localparam int unsigned FLIT_NUM = RFCTL ? 4 : 1;
  localparam int unsigned FLIT_DEN = RFCTL ? 17 : 1;
  localparam int unsigned DELAY = RFCTL ? 24 : 14;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned BUS_BYTES = DW / 8;
  localparam int unsigned NCL = dnb_pkg::NUM_CLASSES;
  localparam int unsigned ML = dnb_pkg::MAX_LEAD_SLOTS;
  localparam int unsigned SB = dnb_cfg_pkg::SLOT_BITS;
  localparam int unsigned NPARTS = dnb_cfg_pkg::strb_slots(CFG);
  localparam int unsigned STREAM_DESTS = 4;
  // Cycles for the last credit counts to come back after the traffic: a flit header's rotation
  // at 256-byte flits, the periodic CTRL flit (16 x 64 + 15 cycles) at 68-byte flits.
  localparam int unsigned SETTLE = RFCTL ? 2500 : 200;

  tb_prot_bench #(
      .CFG          (CFG),
      .DELAY        (DELAY),
      .FLIT_NUM     (FLIT_NUM),
      .FLIT_DEN     (FLIT_DEN),
      .KEEP_CHECK_IN(1'b1),
      .MAX_CYCLES   (600000),
      .NAME         ("prot_lead_items")
  ) u_bench ();

  // FDI protocol checkers on both dies' FDIs.
  dnb_fdi_chk #(
      .CFG(CFG)
  ) u_fdi_chk_0 (
      .clk_i        (u_bench.lclk),
      .rst_ni       (u_bench.lrst_n),
      .tx_valid     (u_bench.fdi[0].tx_valid),
      .tx_ready     (u_bench.fdi[0].tx_ready),
      .tx_hdr       (u_bench.fdi[0].tx_hdr),
      .tx_data      (u_bench.fdi[0].tx_data),
      .tx_lead_count(u_bench.fdi[0].tx_lead_count),
      .tx_lead      (u_bench.fdi[0].tx_lead),
      .rx_count     (u_bench.fdi[0].rx_count),
      .rx_hdr       (u_bench.fdi[0].rx_hdr),
      .rx_slot      (u_bench.fdi[0].rx_slot),
      .cred_released(u_bench.fdi[0].cred_released),
      .cred_partner (u_bench.fdi[0].cred_partner),
      .link_up      (u_bench.fdi[0].link_up)
  );
  dnb_fdi_chk #(
      .CFG(CFG)
  ) u_fdi_chk_1 (
      .clk_i        (u_bench.lclk),
      .rst_ni       (u_bench.lrst_n),
      .tx_valid     (u_bench.fdi[1].tx_valid),
      .tx_ready     (u_bench.fdi[1].tx_ready),
      .tx_hdr       (u_bench.fdi[1].tx_hdr),
      .tx_data      (u_bench.fdi[1].tx_data),
      .tx_lead_count(u_bench.fdi[1].tx_lead_count),
      .tx_lead      (u_bench.fdi[1].tx_lead),
      .rx_count     (u_bench.fdi[1].rx_count),
      .rx_hdr       (u_bench.fdi[1].rx_hdr),
      .rx_slot      (u_bench.fdi[1].rx_slot),
      .cred_released(u_bench.fdi[1].cred_released),
      .cred_partner (u_bench.fdi[1].cred_partner),
      .link_up      (u_bench.fdi[1].link_up)
  );

  dnb_dv_report rpt;
  tb_lead_fdi_mon mon[2];  // direction d: die d's transmit items to die 1-d
  bit mon_on;

  // One direction's sample of this edge: the sender's handshakes, the receiver's slots and
  // both credit counts.
  function automatic void sample_dir(
      int d, logic [NCL-1:0] valid, logic [NCL-1:0] ready, logic [NCL-1:0] hdr,
      logic [NCL-1:0][DW-1:0] data, logic [NCL-1:0][dnb_pkg::LEAD_COUNT_BITS-1:0] lead_count,
      logic [NCL-1:0][ML-1:0][SB-1:0] lead,
      logic [NCL-1:0][$clog2(
      dnb_cfg_pkg::flit_slots(CFG) + 1)-1:0] rx_count,
      logic [NCL-1:0][dnb_cfg_pkg::flit_slots(CFG)-1:0] rx_hdr,
      logic [NCL-1:0][dnb_cfg_pkg::flit_slots(CFG)-1:0][SB-1:0] rx_slot,
      logic [NCL-1:0][11:0] partner, logic [NCL-1:0][11:0] released);
    for (int c = 0; c < NCL; c++) begin
      if (valid[c] && ready[c]) begin
        tb_lead_fdi_mon::slot_t l[ML];
        for (int k = 0; k < ML; k++) l[k] = lead[c][k];
        mon[d].item(c, hdr[c], MAX_DATA_BITS'(data[c]), int'(lead_count[c]), l);
      end
      begin
        int unsigned nb = 0;
        for (int j = 0; j < int'(rx_count[c]); j++) begin
          if (c == int'(dnb_pkg::CL_RSP) && rx_hdr[c][j] &&
              rx_slot[c][j][3:0] == 4'(dnb_pkg::MSG_B)) begin
            nb++;
          end
        end
        mon[d].received(c, int'(rx_count[c]), nb);
      end
      mon[d].credits(c, partner[c], released[c]);
    end
  endfunction

  always @(posedge u_bench.lclk) begin
    if (mon_on === 1'b1 && u_bench.fdi[0].link_up === 1'b1 && u_bench.fdi[1].link_up === 1'b1) begin
      sample_dir(0, u_bench.fdi[0].tx_valid, u_bench.fdi[0].tx_ready, u_bench.fdi[0].tx_hdr,
                 u_bench.fdi[0].tx_data, u_bench.fdi[0].tx_lead_count, u_bench.fdi[0].tx_lead,
                 u_bench.fdi[1].rx_count, u_bench.fdi[1].rx_hdr, u_bench.fdi[1].rx_slot,
                 u_bench.fdi[0].cred_partner, u_bench.fdi[1].cred_released);
      sample_dir(1, u_bench.fdi[1].tx_valid, u_bench.fdi[1].tx_ready, u_bench.fdi[1].tx_hdr,
                 u_bench.fdi[1].tx_data, u_bench.fdi[1].tx_lead_count, u_bench.fdi[1].tx_lead,
                 u_bench.fdi[0].rx_count, u_bench.fdi[0].rx_hdr, u_bench.fdi[0].rx_slot,
                 u_bench.fdi[1].cred_partner, u_bench.fdi[0].cred_released);
    end
  end

  // Queue one write or read on die d; writes are also the FDI monitor's expected AW order
  // (the manager driver presents AW in the order of send()).
  function automatic void send(int d, dnb_axi_txn t);
    u_bench.env.mgr[d].send(t);
    if (t.is_write) mon[d].exp_wr.push_back(t);
  endfunction

  // Stream beats whose TDEST changes every beat: packets on STREAM_DESTS TDESTs in turn, each
  // 1 to 10 beats long; a TLAST beat keeps 1 to all bytes from byte 0; TUSER random.
  function automatic void stream_interleaved(int d, int unsigned rounds);
    int unsigned  len = $urandom_range(10, 1);
    dnb_axis_beat b;
    for (int unsigned r = 0; r < rounds || r % len != 0; r++) begin
      if (r % len == 0 && r != 0) len = $urandom_range(10, 1);
      for (int unsigned dest = 0; dest < STREAM_DESTS; dest++) begin
        b = new();
        for (int unsigned w = 0; w < MAX_DATA_BITS / 32; w++) b.data[32*w+:32] = $urandom;
        b.dest = 8'(dest);
        b.user = 8'($urandom);
        b.last = (r % len) == len - 1;
        b.keep = u_bench.env.sseq[d].ones(b.last ? $urandom_range(BUS_BYTES, 1) : BUS_BYTES);
        u_bench.env.src[d].send(b);
      end
    end
  endfunction

  // One phase on both dies: n bursts (writes and reads at random, a few of 256 beats) and
  // stream traffic, with the agents' timing knobs; waits until everything was answered.
  task automatic phase(string what, int unsigned n, bit gaps);
    bit ok;
    dnb_axi_txn t;
    for (int d = 0; d < 2; d++) begin
      u_bench.env.mk[d].id_count = 6;
      u_bench.env.mk[d].max_len = 20;
      u_bench.env.mk[d].wrap_pct = 20;
      u_bench.env.mk[d].fixed_pct = 12;
      u_bench.env.mk[d].narrow_pct = 30;
      u_bench.env.mk[d].unaligned_pct = 35;
      u_bench.env.mk[d].sparse_pct = gaps ? 35 : 20;
      u_bench.env.mk[d].lock_pct = 0;
      u_bench.env.mk[d].excl_pair_pct = 0;
      u_bench.env.mk[d].w_lead_pct = 40;
      u_bench.env.mk[d].valid_gap_pct = gaps ? 25 : 0;
      u_bench.env.mk[d].w_gap_pct = gaps ? 15 : 0;
      u_bench.env.mk[d].ready_pct = gaps ? 70 : 100;
      u_bench.env.sk[d].ready_pct = gaps ? 70 : 100;
      u_bench.env.sk[d].valid_gap_pct = gaps ? 30 : 0;
      u_bench.env.sk[d].rsp_delay_max = gaps ? 12 : 2;
      u_bench.env.sk[d].err_pct = 5;
      u_bench.env.sk[d].r_interleave_pct = gaps ? 20 : 0;
      u_bench.env.src[d].valid_gap_pct = gaps ? 25 : 0;
      u_bench.env.snk[d].ready_pct = gaps ? 70 : 100;
      u_bench.env.sseq[d].dest_count = 5;
      u_bench.env.sseq[d].short_last_pct = 50;
      u_bench.env.sseq[d].bad_keep_pct = 0;
      for (int unsigned i = 0; i < n; i++) begin
        send(d, u_bench.env.seq[d].next(1'($urandom_range(1))));
        if (i % 50 == 0) begin
          // A long burst now and then: 256 beats of 16 or 8 bytes in one 4 KB page.
          t = u_bench.env.seq[d].make(
              1'($urandom_range(
                  1
              )),
              8'(i % 6),
              (48'(d) << 32) + 48'h20000 + 48'h1000 * 48'(i % 8),
              8'd255,
              3'd4 - 3'($urandom_range(
                  1
              )),
              BURST_INCR
          );
          send(d, t);
        end
      end
      for (int unsigned i = 0; i < n / 8; i++) begin
        dnb_axis_beat q[$];
        u_bench.env.sseq[d].packet(q);
        foreach (q[k]) u_bench.env.src[d].send(q[k]);
        if (i % 4 == 0) stream_interleaved(d, 8);
      end
    end
    u_bench.u_loop.ready_pct = gaps ? 80 : 100;
    u_bench.u_loop.idle_pct  = gaps ? 10 : 0;
    u_bench.wait_quiet(200000, ok);
    rpt.check(ok, $sformatf("%s: not every request answered or beat delivered", what));
  endtask

  initial begin
    int unsigned n;
    int unsigned lead_shapes;
    int unsigned missed;
    int unsigned errs;
    bit [11:0] partner[2][NCL];
    bit [11:0] released[2][NCL];
    rpt = new("prot_lead_items");
    mon_on = 1'b0;
    if (!$value$plusargs("bursts=%d", n)) n = 300;
    if (!$value$plusargs("lead_shapes=%d", lead_shapes)) lead_shapes = 0;
    for (int d = 0; d < 2; d++) begin
      mon[d] = new($sformatf("fdi_%0d_to_%0d", d, 1 - d), BUS_BYTES, NPARTS, CFG.CREDIT_SLOTS);
    end
    u_bench.wait_ready();
    mon_on = 1'b1;
    u_bench.link_up = 1'b1;
    repeat (20) @(posedge u_bench.lclk);
    phase("random phase", n, 1'b1);
    // The AXI clock at the link clock's frequency, offset in phase: items back to back.
    u_bench.aclk_half_ps = 1000;
    repeat (10) @(posedge u_bench.aclk);
    phase("full-rate phase", n, 1'b0);
    repeat (SETTLE) @(posedge u_bench.lclk);
    for (int c = 0; c < NCL; c++) begin
      partner[0][c]  = u_bench.fdi[0].cred_partner[c];
      released[0][c] = u_bench.fdi[1].cred_released[c];
      partner[1][c]  = u_bench.fdi[1].cred_partner[c];
      released[1][c] = u_bench.fdi[0].cred_released[c];
    end
    for (int d = 0; d < 2; d++) begin
      mon[d].print();
      mon[d].final_check(partner[d], released[d]);
      mon[d].cover_base();
    end
    u_bench.env.final_check();
    u_bench.u_loop.rpt.summary();
    errs = dnb_dv_report::total_errors;
    if (lead_shapes != 0) begin
      missed = mon[0].cover_leads() + mon[1].cover_leads();
      // Judged only on an otherwise clean run, so that this known failure cannot hide another.
      if (errs != 0) begin
        rpt.error($sformatf("lead-item shapes not judged: the run has %0d other errors", errs));
      end else begin
        rpt.check(missed == 0, $sformatf(
                  "%0d lead-item shapes never reached (LEADMON lines above)", missed));
      end
    end
    for (int d = 0; d < 2; d++) mon[d].rpt.summary();
    rpt.summary();
    u_bench.done = 1'b1;
    dnb_dv_report::final_report("prot_lead_items");
    $finish;
  end
endmodule
