// Scenario "resend": the training request repeat (link training section, lost and corrupted
// messages; registers section, TRAIN_RESEND). The DUT's TRAIN_RESEND.RESEND_PERIOD is set to
// +resend=N (default: the register's reset value, 1,024) and the partner never answers in
// MB_PARAM. While the partner's response is missing the DUT must send its MB_PARAM request
// again N + 2 link cycles after the last one: every interval between two MB_PARAM requests
// taken from its training transmit queue is exactly N + 2 cycles (the queue is always ready
// here), and the repeats fill the substate timeout (train_timeout / (N + 2) of them, within
// one). With N = 0 the DUT sends no repeat: one MB_PARAM request only. In all cases it leaves
// MB_PARAM for TRAINERROR by the substate timeout (ERR_TRAIN_TIMEOUT). Prints 'MEASURED ltsm
// resend_period <N> requests <n> interval_min <a> interval_max <b>'.
class tb_ltsm_test_resend #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  // Cycles of registered decision between the period's end and the repeat's load (link
  // training section).
  localparam int unsigned RESEND_EXTRA = 2;

  longint unsigned req_cyc[$];  // cycles of the DUT's MB_PARAM requests

  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  // Logs the cycle of every MB_PARAM request the DUT's transmit queue hands over.
  task watch();
    virtual dnb_sb_msg_if tx = env.partner.dut_tx;
    longint unsigned cyc = 0;
    fork
      forever begin
        @(posedge env.pif.lclk);
        cyc++;
        if (env.pif.lrst_n && tx.valid && tx.ready && tx.msg.mclass == dnb_pkg::SBC_TRAIN
            && tx.msg.opcode == dnb_spec_consts_pkg::spec_train_req(
                5'(dnb_pkg::LT_MB_PARAM)
            ))
          req_cyc.push_back(cyc);
      end
    join_none
  endtask

  task run();
    int unsigned c;
    int unsigned period = env.pif.ctrl[0].resend_period;
    int unsigned tmo = env.pif.ctrl[0].train_timeout;
    int unsigned step_cyc;
    int unsigned lo = '1;
    int unsigned hi = 0;
    int unsigned exp_n;
    void'($value$plusargs("resend=%d", period));
    env.pif.ctrl[0].resend_period = 16'(period);
    env.partner.silent_state = dnb_pkg::LT_MB_PARAM;
    env.err_allowed[dnb_pkg::ERR_TRAIN_TIMEOUT] = 1'b1;
    step_cyc = period + RESEND_EXTRA;
    watch();
    env.start();
    env.wait_state(dnb_pkg::LT_MB_PARAM, TRAIN_MAX, c);
    env.wait_state(dnb_pkg::LT_TRAINERROR, 2 * tmo, c);
    env.rpt.check(env.mon.err_count[dnb_pkg::ERR_TRAIN_TIMEOUT] == 1, $sformatf(
                  "%0d ERR_TRAIN_TIMEOUT events", env.mon.err_count[dnb_pkg::ERR_TRAIN_TIMEOUT]));
    for (int i = 1; i < req_cyc.size(); i++) begin
      int unsigned d = int'(req_cyc[i] - req_cyc[i-1]);
      if (d < lo) lo = d;
      if (d > hi) hi = d;
      env.rpt.check(d == step_cyc, $sformatf(
                    "MB_PARAM request %0d came %0d cycles after the previous one, expected %0d",
                    i,
                    d,
                    step_cyc
                    ));
    end
    $display("MEASURED ltsm resend_period %0d requests %0d interval_min %0d interval_max %0d",
             period, req_cyc.size(), (req_cyc.size() > 1) ? lo : 0, hi);
    if (period == 0) begin
      env.rpt.check(req_cyc.size() == 1, $sformatf(
                    "%0d MB_PARAM requests with a zero period, expected 1", req_cyc.size()));
    end else begin
      exp_n = tmo / step_cyc;
      env.rpt.check(req_cyc.size() >= exp_n && req_cyc.size() <= exp_n + 2, $sformatf(
                    "%0d MB_PARAM requests in a %0d-cycle timeout at period %0d, expected %0d to %0d",
                    req_cyc.size(),
                    tmo,
                    period,
                    exp_n,
                    exp_n + 2
                    ));
    end
  endtask
endclass
