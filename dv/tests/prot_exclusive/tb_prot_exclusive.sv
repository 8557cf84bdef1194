// tb_prot_exclusive: exclusive accesses through two dies' protocol layers (protocol section:
// exclusive accesses pass through, the partner's subordinate decides). The partner's SoC is the
// subordinate agent with one exclusive monitor per ID (AMBA AXI protocol specification,
// exclusive accesses section); the expected outcomes come from tb_prot_excl_model, keyed by
// the requester's original IDs.
// Directed phase, per direction, one request at a time, after a few plain reads and writes:
//  - a pair alone: exclusive read EXOKAY, exclusive write EXOKAY, the read-back has its data;
//  - a competing write of another ID through the bridge between the pair: the exclusive write
//    gets OKAY and leaves memory as the competing write left it;
//  - a competing write by another manager of the partner's memory: OKAY, memory unchanged;
//  - a write elsewhere between the pair: EXOKAY;
//  - two IDs read the same range exclusively: the first write EXOKAY, the second OKAY;
//  - a narrow multi-beat pair: EXOKAY.
// Then a partner without monitors: both parts OKAY and the write lands. Random phase: both
// dies send random traffic rich in exclusive pairs over a small address window, with the
// scoreboards and the protocol checkers (the pair rule on every manager port: an exclusive
// write must carry its read's ID); at least one exclusive write must succeed at the partners.
module tb_prot_exclusive;
  import dnb_axi_agent_pkg::*;
  import tb_prot_pkg::*;
  import dnb_dv_pkg::*;

  localparam dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned SB = DW / 8;

  tb_prot_bench #(
      .CFG (CFG),
      .NAME("prot_exclusive")
  ) u_bench ();

  dnb_dv_report rpt;
  tb_prot_excl_model model[2];
  int unsigned n_exokay;
  int unsigned n_okay;

  // Responses seen on each die's subordinate port: B as {ID, BRESP}, R beats as {ID, RRESP}
  // with their data.
  bit [1:0] b_resp_q[2][$];
  bit [1:0] r_resp_q[2][$];
  bit [MAX_DATA_BITS-1:0] r_data_q[2][$];

  for (genvar g = 0; g < 2; g++) begin : g_cap
    always @(posedge u_bench.aclk) begin
      if (u_bench.g_die[g].s_vif.b_valid && u_bench.g_die[g].s_vif.b_ready) begin
        b_resp_q[g].push_back(u_bench.g_die[g].s_vif.b_resp);
      end
      if (u_bench.g_die[g].s_vif.r_valid && u_bench.g_die[g].s_vif.r_ready) begin
        r_resp_q[g].push_back(u_bench.g_die[g].s_vif.r_resp);
        r_data_q[g].push_back(MAX_DATA_BITS'(u_bench.g_die[g].s_vif.r_data));
      end
    end
  end

  // Send one burst on die d and wait until it is answered.
  task automatic run_one(int d, dnb_axi_txn t);
    int unsigned n;
    b_resp_q[d].delete();
    r_resp_q[d].delete();
    r_data_q[d].delete();
    u_bench.env.mgr[d].send(t);
    n = 0;
    do begin
      @(posedge u_bench.aclk);
      n++;
    end while (!u_bench.env.mgr[d].idle() && n < 20000);
    rpt.check(u_bench.env.mgr[d].idle(), $sformatf("die %0d: %s not answered", d, t.req_str()));
    repeat (2) @(posedge u_bench.aclk);
  endtask

  function automatic string resp_name(bit [1:0] r);
    return r == RESP_OKAY ? "OKAY" : r == RESP_EXOKAY ? "EXOKAY" : r == RESP_SLVERR ? "SLVERR" :
        "DECERR";
  endfunction

  // An exclusive read of die d: every beat's RRESP as the model expects.
  task automatic excl_read(int d, dnb_axi_txn t, string what);
    bit [1:0] e = model[d].excl_read(t);
    run_one(d, t);
    rpt.check(r_resp_q[d].size() == t.beats(), $sformatf(
              "%s: %0d R beats for %0d", what, r_resp_q[d].size(), t.beats()));
    foreach (r_resp_q[d][k]) begin
      rpt.check(r_resp_q[d][k] == e, $sformatf(
                "%s: exclusive read beat %0d %s, expected %s",
                what,
                k,
                resp_name(
                    r_resp_q[d][k]
                ),
                resp_name(
                    e
                )
                ));
    end
  endtask

  // An exclusive write of die d: BRESP as the model expects.
  task automatic excl_write(int d, dnb_axi_txn t, string what);
    bit [1:0] e = model[d].excl_write(t, SB);
    run_one(d, t);
    rpt.check(b_resp_q[d].size() == 1, $sformatf("%s: %0d B responses", what, b_resp_q[d].size()));
    if (b_resp_q[d].size() != 0) begin
      rpt.check(b_resp_q[d][0] == e, $sformatf(
                "%s: exclusive write %s, expected %s", what, resp_name(b_resp_q[d][0]), resp_name(e)
                ));
      if (b_resp_q[d][0] == RESP_EXOKAY) n_exokay++;
      else n_okay++;
    end
  endtask

  // A plain write of die d, answered OKAY.
  task automatic plain_write(int d, dnb_axi_txn t, string what);
    model[d].write(t, SB);
    run_one(d, t);
    rpt.check(b_resp_q[d].size() == 1 && b_resp_q[d][0] == RESP_OKAY, $sformatf(
              "%s: plain write not answered OKAY once", what));
  endtask

  // Read back the range of t on die d with ID id and compare every byte the model knows.
  task automatic read_back(int d, bit [MAX_ID_BITS-1:0] id, dnb_axi_txn t, string what);
    dnb_axi_txn  r = u_bench.env.seq[d].make(1'b0, id, t.addr, t.len, t.size, t.burst);
    int unsigned known = 0;
    run_one(d, r);
    rpt.check(r_data_q[d].size() == r.beats(), $sformatf("%s: read-back beats", what));
    for (int unsigned k = 0; k < r.beats() && k < r_data_q[d].size(); k++) begin
      bit [MAX_ADDR_BITS-1:0] base = r.beat_addr(k) & ~MAX_ADDR_BITS'(SB - 1);
      bit [MAX_STRB_BITS-1:0] lanes = r.lane_mask(k, SB);
      for (int unsigned b = 0; b < SB; b++) begin
        bit [7:0] v;
        if (lanes[b] && model[d].expect_byte(base + MAX_ADDR_BITS'(b), v)) begin
          known++;
          rpt.check(r_data_q[d][k][8*b+:8] == v, $sformatf(
                    "%s: byte %h reads %h, expected %h",
                    what,
                    base + MAX_ADDR_BITS'(b),
                    r_data_q[d][k][8*b+:8],
                    v
                    ));
        end
      end
    end
    rpt.check(known != 0, $sformatf("%s: no byte of the read-back known to the model", what));
  endtask

  // The directed cases from die d to its partner.
  task automatic directed(int d);
    bit [MAX_ADDR_BITS-1:0] base = (MAX_ADDR_BITS'(d) << 32) + 48'h4000;
    dnb_axi_seq seq = u_bench.env.seq[d];
    dnb_axi_txn r;
    dnb_axi_txn w;
    dnb_axi_txn c;
    string s;
    // Plain traffic first, with more reads than writes.
    for (int i = 0; i < 3; i++) begin
      run_one(d, seq.make(1'b0, 8'(i), base + 48'h2000 + 48'h80 * i, 8'd0, 3'd7, BURST_INCR));
    end
    plain_write(d, seq.make(1'b1, 8'd9, base + 48'h3000, 8'd0, 3'd7, BURST_INCR), "warm-up");
    // A pair alone.
    s = $sformatf("die %0d pair alone", d);
    r = seq.make(1'b0, 8'd1, base + 48'h000, 8'd0, 3'd7, BURST_INCR);
    r.lock = 1'b1;
    excl_read(d, r, s);
    w = seq.excl_write(r);
    excl_write(d, w, s);
    read_back(d, 8'd2, w, s);
    // A competing write of another ID through the bridge.
    s = $sformatf("die %0d competing write through the bridge", d);
    r = seq.make(1'b0, 8'd3, base + 48'h100, 8'd1, 3'd5, BURST_INCR);
    r.lock = 1'b1;
    excl_read(d, r, s);
    c = seq.make(1'b1, 8'd4, base + 48'h100, 8'd0, 3'd3, BURST_INCR);
    plain_write(d, c, s);
    w = seq.excl_write(r);
    excl_write(d, w, s);
    read_back(d, 8'd4, w, s);
    // A competing write by another manager of the partner's memory.
    s = $sformatf("die %0d competing write at the partner", d);
    r = seq.make(1'b0, 8'd5, base + 48'h200, 8'd0, 3'd6, BURST_INCR);
    r.lock = 1'b1;
    excl_read(d, r, s);
    begin
      bit [MAX_DATA_BITS-1:0] v;
      for (int i = 0; i < 4; i++) v[32*i+:32] = $urandom;
      model[d].local_write(base + 48'h210, 16, v);
      u_bench.env.sub[1-d].local_write(base + 48'h210, 16, v);
    end
    w = seq.excl_write(r);
    excl_write(d, w, s);
    read_back(d, 8'd5, w, s);
    // A write elsewhere between the pair.
    s = $sformatf("die %0d write elsewhere", d);
    r = seq.make(1'b0, 8'd6, base + 48'h300, 8'd0, 3'd7, BURST_INCR);
    r.lock = 1'b1;
    excl_read(d, r, s);
    plain_write(d, seq.make(1'b1, 8'd7, base + 48'h380, 8'd0, 3'd7, BURST_INCR), s);
    w = seq.excl_write(r);
    excl_write(d, w, s);
    // Two IDs on one range: the first write wins.
    s = $sformatf("die %0d two IDs on one range", d);
    r = seq.make(1'b0, 8'd8, base + 48'h400, 8'd0, 3'd6, BURST_INCR);
    r.lock = 1'b1;
    excl_read(d, r, s);
    c = seq.make(1'b0, 8'd10, base + 48'h400, 8'd0, 3'd6, BURST_INCR);
    c.lock = 1'b1;
    excl_read(d, c, s);
    excl_write(d, seq.excl_write(r), s);
    w = seq.excl_write(c);
    excl_write(d, w, s);
    read_back(d, 8'd11, w, s);
    // A narrow pair of 8 beats of 16 bytes.
    s = $sformatf("die %0d narrow pair", d);
    r = seq.make(1'b0, 8'd12, base + 48'h500, 8'd7, 3'd4, BURST_INCR);
    r.lock = 1'b1;
    excl_read(d, r, s);
    w = seq.excl_write(r);
    excl_write(d, w, s);
    read_back(d, 8'd12, w, s);
  endtask

  // Exclusive fallback (protocol section, ID remap and tracker: exclusive fallback), from die d.
  // The partner's subordinate holds every response while IDs 1 and 2 take the two pins with
  // exclusive reads, so each pin keeps a read outstanding. ID 3's exclusive read then finds no
  // pin, and an ordinary read of ID 4 waits behind it. Once ID 3's read reaches the partner the
  // subordinate answers everything except the pinned reads, which stay held until ID 3 is
  // answered. Checks: the pinned reads reach the partner with ARLOCK 1; ID 3's read reaches it
  // with ARLOCK 0 (the scoreboard counts one fallback, on an ordinary tag), more than EXCL_WAIT
  // cycles after its AR (the bound starts when the tracker takes the read, after the AR) and
  // within EXCL_WAIT plus twice the largest AR forward latency measured before plus 16; it is
  // answered with one beat, OKAY, while neither pinned read has been answered; then the pinned
  // reads and the pinned IDs' exclusive writes are answered as the exclusive model expects
  // (EXOKAY: no write touched their ranges), ID 4's read is answered, and so is every request.
  localparam int unsigned EXCL_WAIT = 1024;  // the protocol section's bound, AXI cycles
  bit fb_on = 1'b0;  // the fallback phase watches die fb_die
  int unsigned fb_die;
  bit fb_measuring;  // forward latencies of reads are measured
  bit [MAX_ADDR_BITS-1:0] fb_base;
  bit [MAX_ADDR_BITS-1:0] fb_z_addr;  // address of ID 3's exclusive read
  bit [MAX_ADDR_BITS-1:0] fb_pin_addr[2];  // addresses of the pinned reads (IDs 1 and 2)
  longint unsigned fb_fwd_max;  // largest AR forward latency before ID 3's read
  longint unsigned fb_ar_cyc[bit [MAX_ADDR_BITS-1:0]];  // AR handshakes at die fb_die
  longint unsigned fb_z_sent;
  longint unsigned fb_z_fwd;
  bit fb_z_lock;
  bit fb_z_seen;
  int unsigned fb_z_tag;
  bit fb_z_done;
  bit fb_z_resp_bad;
  int unsigned fb_z_beats;
  int unsigned fb_pin_seen;  // pinned reads at the partner
  int unsigned fb_pin_unlocked;  // of them, with ARLOCK 0
  int unsigned fb_pin_beats;  // R beats of IDs 1 and 2 at die fb_die
  bit [1:0] fb_pin_resp[2];  // their RRESP

  // AR handshakes at die fb_die and at the partner's manager port; R beats of IDs 1 to 3.
  always @(posedge u_bench.aclk) begin
    if (fb_on) begin
      automatic int unsigned d = fb_die;
      if (u_bench.env.s_vif[d].ar_valid && u_bench.env.s_vif[d].ar_ready) begin
        fb_ar_cyc[u_bench.env.s_vif[d].ar_addr] = u_bench.acyc;
        if (u_bench.env.s_vif[d].ar_addr == fb_z_addr) fb_z_sent = u_bench.acyc;
      end
      if (u_bench.env.sub[1-d].vif.ar_valid && u_bench.env.sub[1-d].vif.ar_ready) begin
        automatic bit [MAX_ADDR_BITS-1:0] a = u_bench.env.sub[1-d].vif.ar_addr;
        if (a == fb_z_addr) begin
          fb_z_seen = 1'b1;
          fb_z_lock = u_bench.env.sub[1-d].vif.ar_lock;
          fb_z_tag  = int'(u_bench.env.sub[1-d].vif.ar_id);
          fb_z_fwd  = u_bench.acyc - fb_z_sent;
        end else begin
          if (a == fb_pin_addr[0] || a == fb_pin_addr[1]) begin
            fb_pin_seen++;
            if (!u_bench.env.sub[1-d].vif.ar_lock) fb_pin_unlocked++;
          end
          if (fb_measuring && fb_ar_cyc.exists(a) && u_bench.acyc - fb_ar_cyc[a] > fb_fwd_max)
            fb_fwd_max = u_bench.acyc - fb_ar_cyc[a];
        end
      end
      if (u_bench.env.s_vif[d].r_valid && u_bench.env.s_vif[d].r_ready) begin
        if (u_bench.env.s_vif[d].r_id == 3) begin
          fb_z_beats++;
          if (u_bench.env.s_vif[d].r_resp != RESP_OKAY) fb_z_resp_bad = 1'b1;
          if (u_bench.env.s_vif[d].r_last) fb_z_done = 1'b1;
        end
        if (u_bench.env.s_vif[d].r_id == 1 || u_bench.env.s_vif[d].r_id == 2) begin
          fb_pin_beats++;
          fb_pin_resp[u_bench.env.s_vif[d].r_id-1] = u_bench.env.s_vif[d].r_resp;
        end
      end
    end
  end

  // The partner's subordinate: the pinned reads it has taken start their response at cycle
  // `start` (held: the largest cycle).
  function automatic void fb_pin_start(int d, longint unsigned start);
    foreach (u_bench.env.sub[1-d].r_q[tag]) begin
      foreach (u_bench.env.sub[1-d].r_q[tag][k]) begin
        automatic dnb_axi_txn t = u_bench.env.sub[1-d].r_q[tag][k];
        if (t.addr == fb_pin_addr[0] || t.addr == fb_pin_addr[1]) t.t_start = start;
      end
    end
  endfunction

  task automatic fallback(int d);
    dnb_axi_seq seq = u_bench.env.seq[d];
    dnb_axi_txn pin[2];
    dnb_axi_txn t;
    bit [1:0] pin_exp[2];
    int unsigned n_fb_before = u_bench.env.asb[d].n_excl_fallback;
    int unsigned c;
    bit ok;
    fb_die = d;
    fb_base = (MAX_ADDR_BITS'(d) << 32) + 48'hC000;
    fb_z_addr = fb_base + 48'h3000;
    for (int i = 0; i < 2; i++) fb_pin_addr[i] = fb_base + 48'h1000 * (i + 1) + 48'h800;
    fb_fwd_max = 0;
    fb_ar_cyc.delete();
    fb_z_sent = 0;
    fb_z_fwd = 0;
    fb_z_lock = 1'b1;
    fb_z_seen = 1'b0;
    fb_z_tag = 0;
    fb_z_done = 1'b0;
    fb_z_resp_bad = 1'b0;
    fb_z_beats = 0;
    fb_pin_seen = 0;
    fb_pin_unlocked = 0;
    fb_pin_beats = 0;
    fb_measuring = 1'b1;
    fb_on = 1'b1;
    // Ordinary reads answered as usual: the forward latency of a read.
    for (int i = 0; i < 6; i++) begin
      u_bench.env.mgr[d].send(seq.make(
                              1'b0, 8'(5 + i), fb_base + 48'h100 * i, 8'd0, 3'd7, BURST_INCR));
    end
    c = 0;
    while (!u_bench.env.mgr[d].idle() && c < 20000) begin
      @(posedge u_bench.aclk);
      c++;
    end
    rpt.check(u_bench.env.mgr[d].idle(), $sformatf(
              "die %0d fallback: the ordinary reads before the pins not answered", d));
    // The pins: every response held at the partner, then exclusive reads of IDs 1 and 2.
    u_bench.env.sub[1-d].hold_until = '1;
    for (int i = 0; i < 2; i++) begin
      pin[i] = seq.make(1'b0, 8'(i + 1), fb_pin_addr[i], 8'd0, 3'd7, BURST_INCR);
      pin[i].lock = 1'b1;
      pin_exp[i] = model[d].excl_read(pin[i]);
      u_bench.env.mgr[d].send(pin[i]);
    end
    c = 0;
    while (fb_pin_seen < 2 && c < 20000) begin
      @(posedge u_bench.aclk);
      c++;
    end
    fb_measuring = 1'b0;
    rpt.check(fb_pin_seen == 2 && fb_pin_unlocked == 0, $sformatf(
              "die %0d fallback: %0d pinned reads at the partner, %0d of them with ARLOCK 0",
              d,
              fb_pin_seen,
              fb_pin_unlocked
              ));
    // ID 3's exclusive read, and an ordinary read of ID 4 behind it.
    t = seq.make(1'b0, 8'd3, fb_z_addr, 8'd0, 3'd7, BURST_INCR);
    t.lock = 1'b1;
    u_bench.env.mgr[d].send(t);
    u_bench.env.mgr[d].send(seq.make(1'b0, 8'd4, fb_base + 48'h3800, 8'd0, 3'd7, BURST_INCR));
    c = 0;
    while (!fb_z_seen && c < 8 * EXCL_WAIT) begin
      @(posedge u_bench.aclk);
      c++;
    end
    // Everything but the pinned reads is answered from here on.
    fb_pin_start(d, '1);
    u_bench.env.sub[1-d].hold_until = 0;
    c = 0;
    while (!fb_z_done && c < 20000) begin
      @(posedge u_bench.aclk);
      c++;
    end
    rpt.check(fb_fwd_max != 0, $sformatf("die %0d fallback: no read forward latency measured", d));
    rpt.check(fb_z_seen && fb_z_done, $sformatf(
              "die %0d fallback: ID 3's exclusive read not sent within %0d cycles or not answered",
              d,
              8 * EXCL_WAIT
              ));
    rpt.check(!fb_z_lock, $sformatf(
              "die %0d fallback: ID 3's read reached the partner with ARLOCK 1 (no fallback)", d));
    rpt.check(fb_z_fwd > EXCL_WAIT && fb_z_fwd <= EXCL_WAIT + 2 * fb_fwd_max + 16, $sformatf(
              "die %0d fallback: ID 3's read at the partner %0d cycles after its AR (%0d to %0d)",
              d,
              fb_z_fwd,
              EXCL_WAIT + 1,
              EXCL_WAIT + 2 * fb_fwd_max + 16
              ));
    rpt.check(
        fb_z_beats == 1 && !fb_z_resp_bad, $sformatf(
        "die %0d fallback: ID 3's read answered with %0d beats, not 1 beat OKAY", d, fb_z_beats));
    rpt.check(fb_pin_beats == 0, $sformatf(
              "die %0d fallback: %0d pinned read beats before ID 3's answer", d, fb_pin_beats));
    rpt.info($sformatf(
             "die %0d fallback: ID 3's read on tag %0d after %0d cycles (EXCL_WAIT %0d, %s %0d)",
             d,
             fb_z_tag,
             fb_z_fwd,
             EXCL_WAIT,
             "forward latency at most",
             fb_fwd_max
             ));
    // The pinned reads answered, then the pinned IDs' exclusive writes.
    fb_pin_start(d, 0);
    c = 0;
    while (!u_bench.env.mgr[d].idle() && c < 20000) begin
      @(posedge u_bench.aclk);
      c++;
    end
    rpt.check(u_bench.env.mgr[d].idle(), $sformatf(
              "die %0d fallback: the pinned reads or ID 4's read not answered", d));
    for (int i = 0; i < 2; i++) begin
      rpt.check(fb_pin_resp[i] == pin_exp[i], $sformatf(
                "die %0d fallback: ID %0d's exclusive read %s, expected %s",
                d,
                i + 1,
                resp_name(
                    fb_pin_resp[i]
                ),
                resp_name(
                    pin_exp[i]
                )
                ));
      excl_write(d, seq.excl_write(pin[i]), $sformatf("die %0d fallback, pinned ID %0d", d, i + 1));
    end
    u_bench.wait_quiet(200000, ok);
    rpt.check(ok, $sformatf("die %0d fallback: not every request answered afterwards", d));
    rpt.check(u_bench.env.asb[d].n_excl_fallback == n_fb_before + 1, $sformatf(
              "die %0d fallback: the scoreboard counts %0d fallbacks, 1 expected",
              d,
              u_bench.env.asb[d].n_excl_fallback - n_fb_before
              ));
    fb_on = 1'b0;
  endtask

  initial begin
    bit ok;
    int unsigned ok_before;
    rpt = new("prot_exclusive");
    fb_on = 1'b0;
    n_exokay = 0;
    n_okay = 0;
    u_bench.wait_ready();
    u_bench.link_up = 1'b1;
    repeat (20) @(posedge u_bench.lclk);
    for (int d = 0; d < 2; d++) begin
      model[d] = new(1'b1);
      u_bench.env.mk[d].valid_gap_pct = 10;
      u_bench.env.mk[d].ready_pct = 90;
      u_bench.env.sk[d].ready_pct = 80;
      u_bench.env.sk[d].rsp_delay_max = 6;
      u_bench.env.sk[d].err_pct = 0;
    end
    if ($test$plusargs("fallback")) begin
      for (int d = 0; d < 2; d++) fallback(d);
      u_bench.env.final_check();
      u_bench.u_loop.rpt.summary();
      rpt.summary();
      u_bench.done = 1'b1;
      dnb_dv_report::final_report("prot_exclusive");
      $finish;
    end
    for (int d = 0; d < 2; d++) directed(d);
    rpt.check(n_exokay != 0 && n_okay != 0, $sformatf(
              "directed: %0d EXOKAY and %0d OKAY exclusive writes, both expected", n_exokay, n_okay
              ));
    // A partner without exclusive monitors: both parts OKAY, the write lands.
    for (int d = 0; d < 2; d++) begin
      dnb_axi_txn r;
      dnb_axi_txn w;
      automatic string s = $sformatf("die %0d partner without monitors", d);
      model[d].support = 1'b0;
      u_bench.env.sk[1-d].excl_support = 1'b0;
      r = u_bench.env.seq[d].make(1'b0, 8'd1, (48'(d) << 32) + 48'h4600, 8'd0, 3'd7, BURST_INCR);
      r.lock = 1'b1;
      excl_read(d, r, s);
      w = u_bench.env.seq[d].excl_write(r);
      excl_write(d, w, s);
      read_back(d, 8'd1, w, s);
      u_bench.env.sk[1-d].excl_support = 1'b1;
    end
    // Random phase: many pairs, few IDs, a small window so that writes compete.
    ok_before = u_bench.env.sub[0].n_excl_ok + u_bench.env.sub[1].n_excl_ok;
    for (int d = 0; d < 2; d++) begin
      u_bench.env.mk[d].id_count = 4;
      u_bench.env.mk[d].lock_pct = 40;
      u_bench.env.mk[d].excl_pair_pct = 60;
      u_bench.env.mk[d].max_len = 8;
      u_bench.env.mk[d].addr_base = (48'(d) << 32) + 48'h8000;
      u_bench.env.mk[d].addr_span = 48'h400;
      u_bench.env.mk[d].ready_pct = 70;
      u_bench.env.sk[d].ready_pct = 70;
      u_bench.env.sk[d].err_pct = 3;
      u_bench.env.sk[d].r_interleave_pct = 30;
      u_bench.env.traffic(d, 150, 10);
    end
    u_bench.u_loop.ready_pct = 80;
    u_bench.u_loop.idle_pct  = 10;
    u_bench.wait_quiet(100000, ok);
    rpt.check(ok, "random phase: not every request answered or beat delivered");
    rpt.check(u_bench.env.sub[0].n_excl_ok + u_bench.env.sub[1].n_excl_ok > ok_before, $sformatf(
              "random phase: no exclusive write succeeded at the partners (%0d failed)",
              u_bench.env.sub[0].n_excl_fail + u_bench.env.sub[1].n_excl_fail
              ));
    rpt.info($sformatf(
             "exclusive writes at the partners: %0d EXOKAY, %0d OKAY",
             u_bench.env.sub[0].n_excl_ok + u_bench.env.sub[1].n_excl_ok,
             u_bench.env.sub[0].n_excl_fail + u_bench.env.sub[1].n_excl_fail
             ));
    u_bench.env.final_check();
    u_bench.u_loop.rpt.summary();
    rpt.summary();
    u_bench.done = 1'b1;
    dnb_dv_report::final_report("prot_exclusive");
    $finish;
  end
endmodule
