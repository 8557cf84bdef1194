// Partner die model for the LTSM test bench, written from the link training section: it runs
// the partner's side of every exchange substate over the training sideband queues (it is the
// receiver of the DUT's sb_tx and the source of the DUT's sb_rx) and checks the DUT's messages.
// Per substate: on entry send the request (with the info the message table gives); when the
// DUT's request for this substate has arrived and rsp_delay cycles have passed, send the
// response; leave when the response is sent and the DUT's response(s) arrived, to the state
// that both sides' results select (the same rule the DUT must follow). A DUT message for a later
// state is held until the partner gets there; one for an earlier state is an error.
// The response waits rsp_delay plus a random 0..rsp_jitter cycles (40 by default, drawn per
// substate with $urandom, so the seed varies the exchange timing).
// Results of the partner's side are set by the test: clk_lock, vld_good, rev_found (the
// partner's receiver found the DUT's transmitter reversed), repairmb_mask and
// datatrain_mask[rate] (lanes the partner's receiver found failed). Faults: silent_state (no
// response is sent in that substate, so the DUT times out), te_state (on entering it the
// partner sends TRAINERROR instead of its request and stops), stale_state (on entering it, the
// partner sends again the SBINIT response, a stale message), and offers max_rate/half_cap.
// Resting-state exchanges: a DUT L1 or L2 request taken in ACTIVE starts the partner's L1 or
// L2 exchange (request and response, info[0] = pm_accept: 0 refuses, and both return to
// ACTIVE); after an accepted exchange the partner rests there (pm_done) until the test calls
// retrain(), which starts the RETRAIN exchange (on to MT_SPEEDIDLE .. ACTIVE), or, in L2, the
// DUT's SBINIT request starts a new bring-up.
// Lane masks of MB_REPAIRMB and MT_DATATRAIN responses: the formats section gives 64 data bits
// for one module's mask, too few for the 68 lanes of Baseband-DFE; this model puts lanes 0..63
// in data[63:0] and lanes 64.. in info[31:16] (the specification is silent on the extra lanes).
// Expected DUT offers (exp_rate_cap, exp_half_cap) are checked in its MB_PARAM request; the
// DUT's DATATRAIN and REPAIRMB responses are checked against dut_rx_* (what the PHY model made
// the DUT's receiver find).
class tb_ltsm_partner #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
);
  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  localparam int unsigned L = CFG.LANES;
  typedef dnb_pkg::ltsm_state_e state_e;
  typedef logic [M-1:0][PL-1:0] mask_t;

  virtual dnb_sb_msg_if dut_tx;  // DUT's transmit queue: the partner receives
  virtual dnb_sb_msg_if dut_rx;  // DUT's receive queue: the partner sends
  virtual tb_pair_if pif;
  dnb_dv_pkg::dnb_dv_report rpt;

  // Configuration.
  int unsigned max_rate;
  bit half_cap;
  int unsigned exp_rate_cap;
  bit exp_half_cap;
  logic [M-1:0] clk_lock;
  logic [M-1:0] vld_good;
  logic [M-1:0] rev_found;
  mask_t repairmb_mask;
  mask_t datatrain_mask[4];
  mask_t dut_rx_repairmb;
  mask_t dut_rx_datatrain[4];
  int unsigned rsp_delay;
  int unsigned rsp_jitter;
  int unsigned delay_target;
  state_e silent_state;
  state_e stale_state;
  state_e te_state;
  bit pm_accept;  // the partner's L1/L2 response: 1 accepts, 0 refuses
  // State.
  state_e st;
  state_e trace[$];
  dnb_pkg::sb_msg_t sendq[$];
  dnb_pkg::sb_msg_t rxq[$];
  bit sent_req;
  bit pm_done;  // an L1 or L2 exchange accepted: resting there
  bit rsp_queued;
  bit got_req;
  int unsigned got_rsp;
  int unsigned delay_cnt;
  logic [31:0] dut_req_info;
  logic [31:0] dut_rsp_info;
  mask_t dut_rsp_mask;  // failed lanes the DUT reported (this substate)
  mask_t dut_dt_mask;  // failed lanes of the DUT's last DATATRAIN
  int unsigned rate;  // agreed, then current rate
  bit half;
  bit dut_rev_rsp_seen;
  logic [M-1:0] dut_rev_found;  // DUT reported: the partner's TX is reversed
  mask_t fail_tx;  // mask the partner's TX applies (DUT found)
  mask_t fail_rx;  // mask the partner's RX applies (partner found)
  bit my_good;
  bit dut_good;
  bit dut_half;
  int unsigned trainerrors_rx;
  logic [31:0] trainerror_info;
  int unsigned stale_sent;
  longint unsigned cyc;

  function new(string name, virtual dnb_sb_msg_if t, virtual dnb_sb_msg_if r, virtual tb_pair_if p);
    rpt = new(name);
    dut_tx = t;
    dut_rx = r;
    pif = p;
    max_rate = CFG.MAX_RATE;
    half_cap = 1'b0;
    exp_rate_cap = CFG.MAX_RATE;
    exp_half_cap = 1'b0;
    clk_lock = '1;
    vld_good = '1;
    rev_found = '0;
    repairmb_mask = '0;
    dut_rx_repairmb = '0;
    foreach (datatrain_mask[r]) begin
      datatrain_mask[r]   = '0;
      dut_rx_datatrain[r] = '0;
    end
    rsp_delay = 0;
    rsp_jitter = 40;
    delay_target = 0;
    fail_tx = '0;
    fail_rx = '0;
    dut_dt_mask = '0;
    half = 1'b0;
    rate = 0;
    my_good = 1'b0;
    dut_good = 1'b0;
    dut_half = 1'b0;
    dut_rev_found = '0;
    silent_state = dnb_pkg::LT_RESET;
    stale_state = dnb_pkg::LT_RESET;
    te_state = dnb_pkg::LT_RESET;
    pm_accept = 1'b1;
    pm_done = 1'b0;
    st = dnb_pkg::LT_RESET;
    trainerrors_rx = 0;
    stale_sent = 0;
    cyc = 0;
  endfunction

  static function dnb_pkg::sb_msg_t train_msg(state_e s, bit rsp, logic [31:0] info,
                                              logic [63:0] data = '0, bit has_data = 0);
    dnb_pkg::sb_msg_t m = '0;
    m.mclass = dnb_pkg::sb_class_e'(dnb_spec_consts_pkg::SPEC_SBC_TRAIN);
    m.opcode = rsp ? dnb_spec_consts_pkg::spec_train_rsp(5'(s)) :
        dnb_spec_consts_pkg::spec_train_req(5'(s));
    m.info = info;
    m.data = data;
    m.has_data = has_data;
    return m;
  endfunction

  static function int unsigned popcount(logic [PL-1:0] v);
    int unsigned n = 0;
    for (int unsigned i = 0; i < PL; i++) n += v[i];
    return n;
  endfunction

  // Lanes in use: the first L (or L/2 at half width) lanes not in the mask.
  static function logic [PL-1:0] in_use(logic [PL-1:0] fail, bit h);
    logic [PL-1:0] u = '0;
    int unsigned n = 0;
    int unsigned want = h ? L / 2 : L;
    for (int unsigned i = 0; i < PL; i++) begin
      if (!fail[i] && n < want) begin
        u[i] = 1'b1;
        n++;
      end
    end
    return u;
  endfunction

  function logic [31:0] req_info(state_e s);
    logic [31:0] i = '0;
    case (s)
      dnb_pkg::LT_SBINIT: i[3:0] = 4'd1;
      dnb_pkg::LT_MB_PARAM: begin
        i[1:0] = 2'(max_rate);
        i[3:2] = 2'(M - 1);
        i[4] = (L == 64);
        i[5] = half_cap;
        i[13:6] = 8'(CFG.SPARES);
        i[15:14] = 2'($clog2(CFG.LANE_WORD_BITS / 8));
      end
      dnb_pkg::LT_MT_SPEEDIDLE: i[1:0] = 2'(rate);
      dnb_pkg::LT_MT_LINKSPEED: i[0] = my_good;
      dnb_pkg::LT_MT_REPAIR: i[0] = my_half();
      default: i = '0;
    endcase
    return i;
  endfunction

  // Half width needed in the partner's receive direction after the repair.
  function bit my_half();
    for (int m = 0; m < M; m++) begin
      if (PL - popcount(fail_rx[m] | datatrain_mask[rate][m]) < L) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Exchange substates: SBINIT .. LINKINIT, and RETRAIN, L1 and L2.
  static function bit is_xchg(state_e s);
    return (s >= dnb_pkg::LT_SBINIT && s <= dnb_pkg::LT_LINKINIT)
        || (s inside {dnb_pkg::LT_RETRAIN, dnb_pkg::LT_L1, dnb_pkg::LT_L2});
  endfunction

  // The partner leaves L1 (after its accepted exchange) with a RETRAIN request.
  function void retrain();
    enter(dnb_pkg::LT_RETRAIN);
  endfunction

  function void enter(state_e s);
    trace.push_back(s);
    pm_done = 1'b0;
    rpt.info($sformatf("partner %s -> %s", st.name(), s.name()));
    st = s;
    sent_req = 1'b0;
    rsp_queued = 1'b0;
    got_req = 1'b0;
    got_rsp = 0;
    delay_cnt = 0;
    delay_target = rsp_delay + ((rsp_jitter > 0) ? $urandom_range(rsp_jitter, 0) : 0);
    dut_rsp_mask = '0;
    if (s == te_state) begin
      // The partner fails this substate: TRAINERROR with the state, and no request.
      sendq.push_back(train_msg(dnb_pkg::LT_TRAINERROR, 1'b0, 32'(s)));
      st = dnb_pkg::LT_TRAINERROR;
      trace.push_back(st);
      return;
    end
    if (s == stale_state) begin
      sendq.push_back(train_msg(dnb_pkg::LT_SBINIT, 1'b1, 32'd1));
      stale_sent++;
    end
    if (s == dnb_pkg::LT_MT_LINKSPEED) begin
      my_good = 1'b1;
      for (int m = 0; m < M; m++) begin
        if ((datatrain_mask[rate][m] & in_use(fail_rx[m], half)) != '0) my_good = 1'b0;
      end
    end
    if (is_xchg(s)) begin
      sendq.push_back(train_msg(s, 1'b0, req_info(s)));
      sent_req = 1'b1;
    end
  endfunction

  // Queue the response(s) of the current substate.
  function void respond();
    logic [31:0] i = '0;
    case (st)
      dnb_pkg::LT_SBINIT: i[3:0] = 4'd1;
      dnb_pkg::LT_MB_PARAM: begin
        i[1:0] = 2'(rate);
        i[2]   = half;
      end
      dnb_pkg::LT_MB_REPAIRCLK: i[M-1:0] = clk_lock;
      dnb_pkg::LT_MB_REPAIRVAL: i[M-1:0] = vld_good;
      dnb_pkg::LT_MB_REVERSAL: i[M-1:0] = rev_found;
      dnb_pkg::LT_MT_SPEEDIDLE: i[1:0] = 2'(rate);
      dnb_pkg::LT_MT_DESKEW: i[0] = 1'b1;
      dnb_pkg::LT_MT_LINKSPEED: i[0] = my_good;
      dnb_pkg::LT_MT_REPAIR: i[0] = my_half();
      dnb_pkg::LT_L1, dnb_pkg::LT_L2: i[0] = pm_accept;
      default: i = '0;
    endcase
    if (st == dnb_pkg::LT_MB_REPAIRMB || st == dnb_pkg::LT_MT_DATATRAIN) begin
      for (int m = 0; m < M; m++) begin
        logic [79:0] ext = '0;
        logic [31:0] mi = '0;
        ext[PL-1:0] = (st == dnb_pkg::LT_MB_REPAIRMB) ? repairmb_mask[m] : datatrain_mask[rate][m];
        mi[1:0] = 2'(m);
        mi[31:16] = ext[79:64];
        sendq.push_back(train_msg(st, 1'b1, mi, ext[63:0], 1'b1));
      end
    end else begin
      sendq.push_back(train_msg(st, 1'b1, i));
    end
    rsp_queued = 1'b1;
  endfunction

  // Next state once both responses are in (link training section, exit column).
  function state_e next_state();
    case (st)
      dnb_pkg::LT_SBINIT: return dnb_pkg::LT_MB_PARAM;
      dnb_pkg::LT_MB_PARAM: return dnb_pkg::LT_MB_CAL;
      dnb_pkg::LT_MB_CAL: return dnb_pkg::LT_MB_REPAIRCLK;
      dnb_pkg::LT_MB_REPAIRCLK:
      return ((&clk_lock) && (&dut_rsp_info[M-1:0])) ? dnb_pkg::LT_MB_REPAIRVAL
            : dnb_pkg::LT_TRAINERROR;
      dnb_pkg::LT_MB_REPAIRVAL:
      return ((&vld_good) && (&dut_rsp_info[M-1:0])) ? dnb_pkg::LT_MB_REVERSAL
            : dnb_pkg::LT_TRAINERROR;
      dnb_pkg::LT_MB_REVERSAL: return dnb_pkg::LT_MB_REPAIRMB;
      dnb_pkg::LT_MB_REPAIRMB: begin
        fail_tx = dut_rsp_mask;
        fail_rx = repairmb_mask;
        for (int m = 0; m < M; m++) begin
          if (PL - popcount(fail_tx[m]) < L / 2 || PL - popcount(fail_rx[m]) < L / 2)
            return dnb_pkg::LT_TRAINERROR;
        end
        return dnb_pkg::LT_MT_SPEEDIDLE;
      end
      dnb_pkg::LT_MT_SPEEDIDLE: return dnb_pkg::LT_MT_DESKEW;
      dnb_pkg::LT_MT_DESKEW:
      return dut_rsp_info[0] ? dnb_pkg::LT_MT_DATATRAIN : dnb_pkg::LT_TRAINERROR;
      dnb_pkg::LT_MT_DATATRAIN: return dnb_pkg::LT_MT_LINKSPEED;
      dnb_pkg::LT_MT_LINKSPEED: begin
        bit repairable = 1'b1;
        if (my_good && dut_good) return dnb_pkg::LT_LINKINIT;
        for (int m = 0; m < M; m++) begin
          if (PL - popcount(fail_rx[m] | datatrain_mask[rate][m]) < L / 2) repairable = 1'b0;
          if (PL - popcount(fail_tx[m] | dut_dt_mask[m]) < L / 2) repairable = 1'b0;
        end
        if (repairable) return dnb_pkg::LT_MT_REPAIR;
        if (rate > 0) begin
          rate--;
          return dnb_pkg::LT_MT_SPEEDIDLE;
        end
        return dnb_pkg::LT_TRAINERROR;
      end
      dnb_pkg::LT_MT_REPAIR: begin
        fail_rx |= datatrain_mask[rate];
        fail_tx |= dut_dt_mask;
        half = half | my_half() | dut_half;
        return dnb_pkg::LT_MT_SPEEDIDLE;
      end
      dnb_pkg::LT_LINKINIT: return dnb_pkg::LT_ACTIVE;
      dnb_pkg::LT_RETRAIN: return dnb_pkg::LT_MT_SPEEDIDLE;
      // L1, L2: refused by either side back to ACTIVE, else resting there.
      dnb_pkg::LT_L1, dnb_pkg::LT_L2:
      return (pm_accept && dut_rsp_info[0]) ? st : dnb_pkg::LT_ACTIVE;
      default: return st;
    endcase
  endfunction

  // Take one DUT message of the current substate.
  function void take(dnb_pkg::sb_msg_t m);
    state_e s = state_e'(m.opcode[5:1]);
    bit rsp = m.opcode[0];
    if (!rsp) begin
      got_req = 1'b1;
      dut_req_info = m.info;
      case (s)
        dnb_pkg::LT_MB_PARAM: begin
          rpt.check(m.info[1:0] == 2'(exp_rate_cap), $sformatf(
                    "DUT MB_PARAM request rate %0d, expected %0d", m.info[1:0], exp_rate_cap));
          rpt.check(
              m.info[3:2] == 2'(M - 1) && m.info[4] == (L == 64) && m.info[13:6] == 8'(CFG.SPARES),
              $sformatf("DUT MB_PARAM request modules/lanes/spares info %h", m.info));
          rpt.check(m.info[5] == exp_half_cap, $sformatf(
                    "DUT MB_PARAM request half width %0b, expected %0b", m.info[5], exp_half_cap));
          rate = (m.info[1:0] < max_rate) ? m.info[1:0] : max_rate;
          half = m.info[5] | half_cap;
        end
        dnb_pkg::LT_MT_SPEEDIDLE: begin
          rpt.check(m.info[1:0] == 2'(rate), $sformatf(
                    "DUT MT_SPEEDIDLE request rate %0d, expected %0d", m.info[1:0], rate));
        end
        dnb_pkg::LT_MT_LINKSPEED: dut_good = m.info[0];
        dnb_pkg::LT_MT_REPAIR: begin
          bit exp_half = 1'b0;
          dut_half = m.info[0];
          for (int mm = 0; mm < M; mm++) begin
            if (PL - popcount(fail_tx[mm] | dut_dt_mask[mm]) < L) exp_half = 1'b1;
          end
          rpt.check(m.info[0] == exp_half, $sformatf(
                    "DUT MT_REPAIR request half width %0b, expected %0b", m.info[0], exp_half));
        end
        default: ;
      endcase
    end else begin
      got_rsp++;
      dut_rsp_info = m.info;
      case (s)
        dnb_pkg::LT_MB_PARAM: begin
          rpt.check(m.info[1:0] == 2'(rate) && m.info[2] == half, $sformatf(
                    "DUT MB_PARAM response rate %0d half %0b, expected %0d %0b",
                    m.info[1:0],
                    m.info[2],
                    rate,
                    half
                    ));
        end
        dnb_pkg::LT_MB_REVERSAL: dut_rev_found = m.info[M-1:0];
        dnb_pkg::LT_MB_REPAIRMB, dnb_pkg::LT_MT_DATATRAIN: begin
          logic [PL-1:0] exp;
          logic [79:0] got;
          int unsigned mm = m.info[1:0];
          got = {m.info[31:16], m.data};
          exp = (s == dnb_pkg::LT_MB_REPAIRMB) ? dut_rx_repairmb[mm] : dut_rx_datatrain[rate][mm];
          rpt.check(
              m.has_data && got[PL-1:0] == exp, $sformatf(
              "DUT %s response module %0d mask %h, expected %h", s.name(), mm, got[PL-1:0], exp));
          if (mm < M) dut_rsp_mask[mm] = got[PL-1:0];
          if (mm < M && s == dnb_pkg::LT_MT_DATATRAIN) dut_dt_mask[mm] = got[PL-1:0];
        end
        dnb_pkg::LT_MT_LINKSPEED: begin
          rpt.check(m.info[0] == dut_good, "DUT MT_LINKSPEED response differs from its request");
        end
        default: ;
      endcase
    end
  endfunction

  function int unsigned rsp_needed();
    return (st == dnb_pkg::LT_MB_REPAIRMB || st == dnb_pkg::LT_MT_DATATRAIN) ? M : 1;
  endfunction

  task run();
    dut_rx.valid = 1'b0;
    dut_rx.msg   = '0;
    dut_tx.ready = 1'b1;
    forever begin
      bit sent_now;
      @(posedge pif.lclk);
      if (!pif.lrst_n) continue;
      cyc++;
      sent_now = dut_rx.valid && dut_rx.ready;
      if (dut_tx.valid && dut_tx.ready) rxq.push_back(dut_tx.msg);
      @(negedge pif.lclk);
      if (sent_now) void'(sendq.pop_front());
      step();
      dut_rx.valid = sendq.size() > 0;
      if (sendq.size() > 0) dut_rx.msg = sendq[0];
    end
  endtask

  function void step();
    if (st == dnb_pkg::LT_RESET && pif.ctrl[0].link_en) enter(dnb_pkg::LT_SBINIT);
    // DUT messages, in order; a later state's message waits at the head.
    while (rxq.size() > 0) begin
      dnb_pkg::sb_msg_t m = rxq[0];
      state_e s = state_e'(m.opcode[5:1]);
      if (m.mclass != dnb_pkg::SBC_TRAIN) begin
        rpt.error($sformatf("DUT sent class %0d on the training queue", m.mclass));
        void'(rxq.pop_front());
      end else if (s == dnb_pkg::LT_TRAINERROR) begin
        trainerrors_rx++;
        trainerror_info = m.info;
        void'(rxq.pop_front());
        enter(dnb_pkg::LT_TRAINERROR);
      end else if (s == st) begin
        take(m);
        void'(rxq.pop_front());
      end else if (st == dnb_pkg::LT_ACTIVE && !m.opcode[0]
                   && (s inside {dnb_pkg::LT_L1, dnb_pkg::LT_L2})) begin
        enter(s);  // the DUT's PM request: the partner's exchange of that state
      end else if (st == dnb_pkg::LT_L2 && pm_done && s == dnb_pkg::LT_SBINIT && !m.opcode[0]) begin
        enter(dnb_pkg::LT_SBINIT);  // the DUT left L2 through RESET: a new bring-up
      end else if (tb_phy_pair_pkg::tb_phy_die_monitor#(CFG)::order(st, s) > 0) begin
        break;
      end else begin
        rpt.error($sformatf("DUT sent %s for an earlier state (partner in %s)", s.name(), st.name()
                  ));
        void'(rxq.pop_front());
      end
    end
    if (!is_xchg(st) || pm_done) return;
    if (got_req && !rsp_queued && st != silent_state) begin
      if (delay_cnt >= delay_target) respond();
      else delay_cnt++;
    end
    if (rsp_queued && got_rsp >= rsp_needed()) begin
      // next_state() updates the rate and masks: called once.
      state_e n = next_state();
      if (n == st) pm_done = 1'b1;  // L1 or L2 accepted: resting
      else enter(n);
    end
  endfunction
endclass
