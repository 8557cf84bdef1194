// dnb_e2e_irq_test: interrupts and first-error capture at the top, each raised by injecting
// its error through the device models or the agents (part of dnb_env_pkg). For each event:
// the INT_STATUS bit is set on the die that detects it, irq rises when the bit is enabled in
// INT_ENABLE, writing zero leaves the bit, writing one clears it and irq falls. Injected here,
// in this order:
//  - LINK_UP on both dies (training);
//  - CRC on die B (bit errors A to B under traffic);
//  - SB_PACKET on die B (a corrupted sideband packet A to B), the SB_TIMEOUT and RR_DONE of
//    the remote read it carried on die A; ERR_FIRST on die B holds the CRC error (with the
//    LTSM and LSM states of ACTIVE) over the later SB_PACKET, and after ERR_CLR captures the
//    next one (SB_PACKET);
//  - PROTO on die A (stream packets with TKEEP patterns the TX bridge does not carry, from die
//    A's SoC), with ERR_FIRST on die A;
//  - PM_NAK on die A (the sideband packet with die A's LM_PM_REQ dropped: the LSM's time-out
//    gives PM entry up as if refused, adapter section), with ERR_FIRST on die A;
//  - PM_NAK on die A from an LM_PM_NAK: die A's LM_PM_REQ is dropped again and the bench
//    delivers an LM_PM_NAK to die A while it waits for the answer (a packet built by the
//    formats section's rules, check byte included, through the sideband model; no LSM of this
//    release sends one): PM_NAK far earlier than the time-out, die A back in ACTIVE, with
//    ERR_FIRST on die A;
//  - PHY_LINK on die B (module 0's forwarded clock A to B lost for 100 cycles in ACTIVE);
//  - REPLAY_ESC on die A (a data lane A to B dies under traffic; the retrain repairs it);
//  - no SB_STALE on die A from the sideband B to A stalled during a training for longer than
//    the LTSM's request repeat: the late duplicates of the previous state's response that
//    arrive (counted in the packets die B sent) are dropped silently (link training section);
//  - SB_STALE on die A from stale training messages replayed to it in ACTIVE by the sideband
//    model (die B's SBINIT response and MT_DESKEW request of that training, messages of
//    neither the current state nor the previous one), each with ERR_FIRST on die A; the
//    link stays ACTIVE;
//  - LINK_DOWN_ERR, AXI_LINKLOSS and LINK_DOWN on die A (die B reset alone with die A's
//    requests outstanding, each answered once with SLVERR);
//  - TRAIN_TIMEOUT on die A (CMD.RETRAIN with the sideband stalled both ways, a test-length
//    TRAIN_TMO);
//  - PARAM_MISMATCH on die A (no common flit format).
// Every packet the bench builds or replays has its check byte verified first against the
// formats section's CRC-8, which is also checked on every packet die B sent meanwhile.
// TRAIN_FAIL is raised in dnb_e2e_irq_train_fail_test. Not raised at the top: SEQ (only the
// 256-byte format has the seq field, which RF-control does not carry, and the CRC covers the
// sequence number, so no channel or sideband fault of the device models makes a flit with a
// good CRC and a wrong sequence number).
class dnb_e2e_irq_test #(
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
  typedef dnb_fe_pkg::dnb_fe_sb_packet_t sb_packet_t;

  // CRC-8 of a sideband packet (formats section, sideband packets): polynomial 0x07, initial
  // zero, MSB first, over header bits [55:0] then, with data, data bits [63:0], byte 0 first.
  function bit [7:0] sb_check_byte(bit [63:0] hdr, bit [63:0] data, bit has_data);
    bit [7:0] c = '0;
    int unsigned n = has_data ? 15 : 7;
    for (int unsigned b = 0; b < n; b++) begin
      bit [7:0] x = (b < 7) ? hdr[8*b+:8] : data[8*(b-7)+:8];
      for (int i = 7; i >= 0; i--) begin
        bit fb = c[7] ^ x[i];
        c = c << 1;
        if (fb) c = c ^ dnb_spec_consts_pkg::SPEC_SB_CRC8_POLY;
      end
    end
    return c;
  endfunction

  function bit [63:0] sb_header(sb_packet_t p);
    return {p.words[1], p.words[0]};
  endfunction

  // The packet's length and check byte as the formats section defines them.
  function bit sb_packet_ok(sb_packet_t p);
    bit [63:0] h = sb_header(p);
    bit [63:0] data = {p.words[3], p.words[2]};
    return p.n_words == (h[10] ? 4 : 2) && h[63:56] == sb_check_byte(h, data, h[10]);
  endfunction

  // A packet without data: opcode, class and info, the check byte computed here.
  function sb_packet_t sb_build(bit [7:0] opcode, logic [1:0] mclass, bit [31:0] info);
    sb_packet_t p;
    bit [63:0] h = '0;
    h[7:0] = opcode;
    h[9:8] = mclass;
    h[47:16] = info;
    h[63:56] = sb_check_byte(h, '0, 1'b0);
    p.words = '{h[31:0], h[63:32], 32'h0, 32'h0};
    p.n_words = 2;
    p.dropped = 1'b0;
    p.t = 0;
    return p;
  endfunction

  // The first packet of class c with this opcode in the log of direction d (-1 if none).
  function int sb_find(int unsigned d, logic [1:0] c, bit [7:0] opcode);
    foreach (sb_cfg[d].sent[i]) begin
      bit [63:0] h = sb_header(sb_cfg[d].sent[i]);
      if (h[9:8] == c && h[7:0] == opcode) return i;
    end
    return -1;
  endfunction

  // Every packet logged in direction d has the check byte and length of the formats section.
  function void sb_log_check(int unsigned d, string what);
    int unsigned bad = 0;
    foreach (sb_cfg[d].sent[i]) if (!sb_packet_ok(sb_cfg[d].sent[i])) bad++;
    rpt.check(sb_cfg[d].sent.size() != 0 && bad == 0, $sformatf(
              "%s: %0d of %0d sideband packets logged without the check byte computed here",
              what,
              bad,
              sb_cfg[d].sent.size()
              ));
  endfunction

  // Delivers packet p to the receiver of direction d and waits until the model sent it.
  task sb_inject(int unsigned d, sb_packet_t p, string what);
    int unsigned n0 = sb_cfg[d].packets_injected;
    int unsigned waited = 0;
    rpt.check(sb_packet_ok(p), $sformatf("%s: the packet to inject fails its own check", what));
    sb_cfg[d].inject.push_back(p);
    while (sb_cfg[d].packets_injected == n0 && waited < 20000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(sb_cfg[d].packets_injected == n0 + 1, $sformatf(
              "%s: the sideband model did not deliver the injected packet", what));
  endtask

  // Waits for INT_STATUS.f on die d, checks irq with the bit enabled, W1C, irq low after.
  task irq_check(int unsigned d, string f, string what);
    bit [31:0] v;
    int unsigned waited = 0;
    bit [31:0] bit_v = fval("INT_STATUS", f, 1);
    do begin
      rd(d, "INT_STATUS", v);
      waited++;
    end while ((v & bit_v) == 0 && waited < 2000);
    rpt.check((v & bit_v) != 0, $sformatf(
              "%s: die %0d INT_STATUS.%s not set (0x%08h)", what, d, f, v));
    wr(d, "INT_ENABLE", bit_v);
    wait_lclk(20);
    rpt.check(env.probe[d].irq == 1'b1, $sformatf("%s: die %0d irq low with %s enabled", what, d, f
              ));
    wr(d, "INT_STATUS", 32'h0);
    rd(d, "INT_STATUS", v);
    rpt.check((v & bit_v) != 0, $sformatf("%s: INT_STATUS.%s cleared by writing zero", what, f));
    wr(d, "INT_STATUS", bit_v);
    rd(d, "INT_STATUS", v);
    rpt.check((v & bit_v) == 0, $sformatf("%s: INT_STATUS.%s not cleared by writing one", what, f));
    wait_lclk(20);
    rpt.check(env.probe[d].irq == 1'b0, $sformatf(
              "%s: die %0d irq still high after the clear", what, d));
    wr(d, "INT_ENABLE", 32'h0);
  endtask

  // Polls INT_STATUS of die d until field f is set (at most max_cycles link cycles).
  task wait_int(int unsigned d, string f, int unsigned max_cycles);
    bit [31:0] v;
    longint unsigned t0 = lcyc;
    do begin
      rd(d, "INT_STATUS", v);
    end while (fget(
        "INT_STATUS", f, v
    ) == 0 && lcyc - t0 < max_cycles);
    rpt.check(fget("INT_STATUS", f, v) != 0, $sformatf(
              "die %0d: INT_STATUS.%s not set within %0d cycles", d, f, max_cycles));
  endtask

  // Both dies stop training (CTRL.LINK_EN low) and settle in RESET.
  task stop_training();
    bit [31:0] c;
    for (int d = 0; d < 2; d++) begin
      rd(d, "CTRL", c);
      wr(d, "CTRL", c & ~fval("CTRL", "LINK_EN", 1));
    end
    wait_lclk(30000);
  endtask

  // ERR_FIRST of die d holds code (valid).
  task first_check(int unsigned d, dnb_pkg::err_code_e code, string what);
    bit [31:0] v;
    rd(d, "ERR_FIRST", v);
    rpt.check(fget("ERR_FIRST", "VALID", v) == 1 && fget("ERR_FIRST", "CODE", v) == code, $sformatf(
              "%s: die %0d ERR_FIRST 0x%08h, expected code %s", what, d, v, code.name()));
  endtask

  // Clears INT_STATUS and ERR_FIRST of die d.
  task clear_errors(int unsigned d);
    wr(d, "INT_STATUS", 32'hFFFF_FFFF);
    wr(d, "ERR_CLR", fval("ERR_CLR", "CLEAR", 1));
  endtask

  // Waits until both links are up and both LTSMs in ACTIVE.
  task wait_active(string what);
    int unsigned waited;
    wait_links_up(200000, what, waited);
    waited = 0;
    while (!(env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE &&
             env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE) && waited < 200000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(
        env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE &&
              env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE,
        $sformatf(
        "%s: LTSMs %s / %s, not ACTIVE",
        what,
        env.probe[0].ltsm_state.name(),
        env.probe[1].ltsm_state.name()
        ));
  endtask

  // A reset of both dies; the test then writes what training must read and releases it.
  task hold_reset();
    ctrl.rst_n <= 1'b0;
    wait_lclk(100);
    env.flush();
  endtask

  task crc_and_sideband();
    bit [31:0] v;
    bit err;
    wr(1, "INT_STATUS", 32'hFFFF_FFFF);
    wr(1, "ERR_CLR", fval("ERR_CLR", "CLEAR", 1));
    rd(1, "ERR_FIRST", v);
    rpt.check(fget("ERR_FIRST", "VALID", v) == 0, $sformatf("ERR_FIRST 0x%08h after ERR_CLR", v));
    // CRC errors on die B.
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, 0);
    wait_lclk(300);
    for (int m = 0; m < num_modules; m++) lane_cfg[0].set_errors(1.0e-3, m);
    wait_lclk(200);
    lane_cfg[0].clear_faults();
    irq_check(1, "CRC", "bit errors");
    // A corrupted sideband packet to die B: SB_PACKET on B; the remote read it carried times
    // out on A.
    wr(0, "SB_TMO", fval("SB_TMO", "SB_TIMEOUT", 2000));
    wr(0, "INT_STATUS", 32'hFFFF_FFFF);
    sb_cfg[0].corrupt_packets = 1;
    sb_cfg[0].corrupt_bit = 3;
    remote(0, 0, 16'(reg_offset("ID")), 32'h0, v, err, 2000);
    rpt.check(err, "the remote read in a corrupted packet did not fail");
    irq_check(1, "SB_PACKET", "corrupted sideband packet");
    irq_check(0, "SB_TIMEOUT", "remote access timeout");
    irq_check(0, "RR_DONE", "remote access done");
    rd(1, "ERR_FIRST", v);
    rpt.check(fget("ERR_FIRST", "VALID", v) == 1 && fget("ERR_FIRST", "CODE", v
              ) == dnb_pkg::ERR_CRC && fget("ERR_FIRST", "LTSM_STATE", v
              ) == dnb_pkg::LT_ACTIVE && fget("ERR_FIRST", "LSM_STATE", v) == dnb_pkg::LS_ACTIVE,
              $sformatf(
              "ERR_FIRST 0x%08h: expected the CRC error in ACTIVE, held over the later error", v));
    wr(1, "ERR_CLR", fval("ERR_CLR", "CLEAR", 1));
    rd(1, "ERR_FIRST", v);
    rpt.check(fget("ERR_FIRST", "VALID", v) == 0, $sformatf("ERR_FIRST 0x%08h after ERR_CLR", v));
    sb_cfg[0].corrupt_packets = 1;
    remote(0, 0, 16'(reg_offset("ID")), 32'h0, v, err, 2000);
    first_check(1, dnb_pkg::ERR_SB_PACKET, "after the clear");
    wait_quiet(400000, "traffic during the interrupt checks");
  endtask

  // Stream packets from die A's SoC with a TKEEP hole (on the TLAST beat or a middle beat):
  // carried as all ones (the model expects that), ERR_PROTO on die A's TX bridge.
  task proto();
    clear_errors(0);
    env.sseq[0].bad_keep_pct = 100;
    queue_random(0, 0, 0, 4);
    env.sseq[0].bad_keep_pct = 0;
    wait_quiet(100000, "stream packets with TKEEP holes");
    irq_check(0, "PROTO", "TKEEP hole on the stream input");
    first_check(0, dnb_pkg::ERR_PROTO, "TKEEP hole");
  endtask

  // The sideband packet that carries die A's LM_PM_REQ (the first A to B after CMD.PM_L1 on a
  // quiet link) is dropped: die A's LSM gives PM entry up after TRAIN_TIMEOUT cycles as if
  // refused (PM_NAK, adapter section, time-out) and stays ACTIVE; die B never saw it.
  task pm_nak();
    bit [31:0] st;
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wait_quiet(100000, "before the lost PM request");
    clear_errors(0);
    sb_cfg[0].drop_packets = 1;
    wr(0, "CMD", fval("CMD", "PM_L1", 1));
    wait_int(0, "PM_NAK", 60000);
    irq_check(0, "PM_NAK", "PM request lost");
    first_check(0, dnb_pkg::ERR_PM_NAK, "PM request lost");
    for (int d = 0; d < 2; d++) begin
      rd(d, "STATUS", st);
      rpt.check(fget("STATUS", "LSM_STATE", st) == dnb_pkg::LS_ACTIVE && fget(
                "STATUS", "LINK_UP", st) == 1, $sformatf(
                "PM request lost: die %0d STATUS 0x%08h, expected ACTIVE and link up", d, st));
    end
    sb_cfg[0].drop_packets = 0;
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 200000));
    traffic(n_bursts / 4, "after the lost PM request");
  endtask

  // An LM_PM_NAK to die A while it waits for the answer to its LM_PM_REQ (which the link
  // drops, so die B never answers): ERR_PM_NAK at once, not after TRAIN_TIMEOUT (its reset
  // value of 200,000 cycles), and die A back in plain ACTIVE (adapter section, link state
  // manager).
  task pm_nak_received();
    bit [31:0] st;
    int i;
    int unsigned waited = 0;
    longint unsigned t0;
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 200000));
    wait_quiet(100000, "before the refused PM request");
    clear_errors(0);
    sb_cfg[0].sent.delete();
    sb_cfg[0].record = 1;
    sb_cfg[0].drop_packets = 1;
    wr(0, "CMD", fval("CMD", "PM_L1", 1));
    while (sb_cfg[0].drop_packets != 0 && waited < 20000) begin
      wait_lclk(1);
      waited++;
    end
    wait_lclk(50);
    i = sb_find(0, dnb_spec_consts_pkg::SPEC_SBC_LINK, dnb_spec_consts_pkg::SPEC_LM_PM_REQ);
    rpt.check(i >= 0 && sb_cfg[0].sent[i].dropped, $sformatf(
              "refused PM request: die A's LM_PM_REQ not sent and dropped (%0d packets logged)",
              sb_cfg[0].sent.size()
              ));
    t0 = lcyc;
    sb_inject(1, sb_build(
              dnb_spec_consts_pkg::SPEC_LM_PM_NAK, dnb_spec_consts_pkg::SPEC_SBC_LINK, 32'h0),
              "LM_PM_NAK");
    wait_int(0, "PM_NAK", 20000);
    rpt.info($sformatf("LM_PM_NAK: PM_NAK on die A within %0d cycles of the injection", lcyc - t0));
    first_check(0, dnb_pkg::ERR_PM_NAK, "LM_PM_NAK received");
    irq_check(0, "PM_NAK", "LM_PM_NAK received");
    for (int d = 0; d < 2; d++) begin
      rd(d, "STATUS", st);
      rpt.check(fget("STATUS", "LSM_STATE", st) == dnb_pkg::LS_ACTIVE && fget(
                "STATUS", "LINK_UP", st) == 1, $sformatf(
                "LM_PM_NAK received: die %0d STATUS 0x%08h, expected ACTIVE and link up", d, st));
    end
    sb_log_check(0, "refused PM request");
    sb_cfg[0].record = 0;
    sb_cfg[0].drop_packets = 0;
    traffic(n_bursts / 4, "after the refused PM request");
  endtask

  // Module 0's forwarded clock A to B lost in ACTIVE: clock lock loss, PHY_LINK on die B, and
  // a retrain; nothing is lost.
  task phy_link();
    bit [31:0] v;
    clear_errors(1);
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts / 2, n_bursts / 2, 0);
    wait_lclk(500);
    lane_cfg[0].clk_fail[0] = 1'b1;
    wait_lclk(100);
    lane_cfg[0].clk_fail[0] = 1'b0;
    wait_int(1, "PHY_LINK", 20000);
    wait_active("after the forwarded-clock loss");
    irq_check(1, "PHY_LINK", "forwarded-clock loss");
    rd(1, "ERR_FIRST", v);
    rpt.info($sformatf("forwarded-clock loss: die B ERR_FIRST 0x%08h", v));
    wait_quiet(400000, "after the forwarded-clock loss");
  endtask

  // A data lane A to B dies under traffic: CRC errors, replays escalate (REPLAY_ESC on die
  // A), and the retrain repairs the lane with a spare; nothing is lost.
  task replay_esc();
    clear_errors(0);
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, 0);
    wait_lclk(500);
    lane_cfg[0].set_stuck(0, 3, 1'b0);
    wait_int(0, "REPLAY_ESC", 50000);
    wait_active("after the dead lane");
    irq_check(0, "REPLAY_ESC", "dead lane under traffic");
    wait_quiet(400000, "after the dead lane");
    lane_cfg[0].clear_faults();
  endtask

  // The sideband B to A stalls during a training for 3,000 cycles, about three of the
  // LTSM's 1,024-cycle request repeats: die A's repeated requests are each answered, and the
  // answers after the first reach die A in the next state, as late duplicates of the previous
  // state's response, which it drops without an error. Then die B's SBINIT response and
  // MT_DESKEW request of that training are replayed to die A in ACTIVE: messages of neither
  // its current state nor the previous one (LINKINIT), each dropped with ERR_SB_STALE.
  task sb_stale();
    bit [31:0] v;
    int unsigned dup;
    int i;
    bit [7:0] op;
    hold_reset();
    sb_cfg[1].sent.delete();
    sb_cfg[1].record = 1;
    ctrl.rst_n <= 1'b1;
    wait_lclk(300);
    sb_cfg[1].stall = 1;
    wait_lclk(3000);
    sb_cfg[1].stall = 0;
    wait_active("training with the sideband B to A stalled");
    wait_lclk(2000);
    sb_cfg[1].record = 0;
    sb_log_check(1, "training with a stalled sideband");
    // Training responses die B sent again (the repeats that reach die A late).
    dup = 0;
    for (int k = 0; k < sb_cfg[1].sent.size(); k++) begin
      bit [63:0] h = sb_header(sb_cfg[1].sent[k]);
      if (h[9:8] != dnb_spec_consts_pkg::SPEC_SBC_TRAIN || h[0] != 1'b1) continue;
      for (int j = 0; j < k; j++) begin
        if (sb_header(sb_cfg[1].sent[j]) == h) begin
          dup++;
          break;
        end
      end
    end
    rpt.info($sformatf(
             "stalled sideband: die B sent %0d packets, %0d repeated responses",
             sb_cfg[1].sent.size(),
             dup
             ));
    rpt.check(dup != 0, "stalled sideband: die B sent no repeated training response");
    rd(0, "INT_STATUS", v);
    rpt.check(fget("INT_STATUS", "SB_STALE", v) == 0, $sformatf(
              {
                "stalled sideband: late duplicates of the previous state's response raised ",
                "SB_STALE on die A (INT_STATUS 0x%08h)"
              },
              v
              ));
    // Stale messages of that training, replayed to die A in ACTIVE.
    for (int m = 0; m < 2; m++) begin
      op = (m == 0) ? dnb_spec_consts_pkg::spec_train_rsp(dnb_spec_consts_pkg::SPEC_LT_SBINIT) :
          dnb_spec_consts_pkg::spec_train_req(dnb_spec_consts_pkg::SPEC_LT_MT_DESKEW);
      i = sb_find(1, dnb_spec_consts_pkg::SPEC_SBC_TRAIN, op);
      rpt.check(i >= 0, $sformatf("die B sent no training message 0x%02h", op));
      if (i < 0) continue;
      clear_errors(0);
      rd(0, "INT_STATUS", v);
      rpt.check(fget("INT_STATUS", "SB_STALE", v) == 0, "INT_STATUS.SB_STALE set before replay");
      sb_inject(1, sb_cfg[1].sent[i], $sformatf("stale training message 0x%02h", op));
      wait_int(0, "SB_STALE", 20000);
      first_check(0, dnb_pkg::ERR_SB_STALE, $sformatf("stale training message 0x%02h", op));
      irq_check(0, "SB_STALE", $sformatf("stale training message 0x%02h", op));
      rpt.check(env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE && links_up(), $sformatf(
                "stale training message 0x%02h: die A left ACTIVE (%s)",
                op,
                env.probe[0].ltsm_state.name()
                ));
    end
    traffic(n_bursts / 4, "after the stale messages");
  endtask

  // Die B reset alone with die A's requests outstanding: LINK_DOWN_ERR, AXI_LINKLOSS and
  // LINK_DOWN on die A, every request answered once with SLVERR.
  task link_loss();
    bit all_taken;
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wr(1, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    clear_errors(0);
    fill_outstanding(outstanding, 3, all_taken);
    env.sb[0].model.link_lost = 1;
    ctrl.die_rst_n <= 2'b01;
    wait_lclk(4);
    env.flush_manager(1);
    fork
      check_all_slverr(outstanding, "partner reset");
      begin
        wait_lclk(1000);
        ctrl.die_rst_n <= 2'b11;
        env.sub_drv[1].accept = 1;
      end
    join
    wait_relinked("after the partner reset", 200000);
    env.sb[0].model.link_lost = 0;
    irq_check(0, "LINK_DOWN_ERR", "partner reset");
    irq_check(0, "AXI_LINKLOSS", "partner reset");
    irq_check(0, "LINK_DOWN", "partner reset");
    traffic(n_bursts / 4, "after the partner reset");
  endtask

  // CMD.RETRAIN on die A with the sideband stalled both ways: die A's RETRAIN exchange times
  // out (TRAIN_TIMEOUT), then training resumes once the sideband runs again.
  task train_timeout();
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wr(1, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wait_quiet(100000, "before the stalled retrain");
    clear_errors(0);
    sb_cfg[0].stall = 1;
    sb_cfg[1].stall = 1;
    wr(0, "CMD", fval("CMD", "RETRAIN", 1));
    wait_int(0, "TRAIN_TIMEOUT", 100000);
    sb_cfg[0].stall = 0;
    sb_cfg[1].stall = 0;
    wait_active("after the stalled retrain");
    irq_check(0, "TRAIN_TIMEOUT", "retrain with the sideband stalled");
    traffic(n_bursts / 4, "after the stalled retrain");
  endtask

  // No common flit format: Raw only on die A, 68-byte only on die B. Each training attempt
  // fails again, so once the event is seen both dies stop training (LINK_EN low) before the
  // interrupt is checked.
  task param_mismatch();
    bit [31:0] v;
    hold_reset();
    ctrl.rst_n <= 1'b1;
    wr(0, "CTRL", fval("CTRL", "LINK_EN", 1) | fval("CTRL", "RATE_CAP", 3) | fval(
       "CTRL", "FMT_MASK", 1));
    wr(1, "CTRL", fval("CTRL", "LINK_EN", 1) | fval("CTRL", "RATE_CAP", 3) | fval(
       "CTRL", "FMT_MASK", 2));
    wait_int(0, "PARAM_MISMATCH", 100000);
    stop_training();
    irq_check(0, "PARAM_MISMATCH", "no common format");
    // The failed trainings before it leave stale training messages (ERR_SB_STALE), which may
    // come first: ERR_FIRST is only reported here.
    rd(0, "ERR_FIRST", v);
    rpt.info($sformatf("no common format: die A ERR_FIRST 0x%08h", v));
  endtask

  virtual task body();
    set_backpressure(80, 20);
    reset_and_train();
    irq_check(0, "LINK_UP", "training");
    irq_check(1, "LINK_UP", "training");
    crc_and_sideband();
    proto();
    pm_nak();
    pm_nak_received();
    phy_link();
    replay_esc();
    sb_stale();
    link_loss();
    train_timeout();
    param_mismatch();
    reset_and_train();
    traffic(n_bursts / 2, "after the interrupt checks");
  endtask
endclass
