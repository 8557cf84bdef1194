// dnb_e2e_relock_test: rate changes that must wait for each die's own PLL relock, a rate
// step-down at the top, and a sideband message ahead of the partner's state (part of
// dnb_env_pkg). Every relock is observed on the die's front-end interface: its rate request
// and its PLL model's lock (probes fe_rate, pll_lock); a wait state (MB_CAL after reset,
// MT_SPEEDIDLE) that the die leaves after a rate change counts as waited only when the die's
// own lock fell after the change, stayed low at least the PLL's relock time, and rose before
// the exit. Leaving before the lock has fallen and risen again after the change fails.
//  - Training after reset: PLL relock 6,000 cycles at die A, 2,000 at die B (both above
//    RELOCK_TIME, 1,000 at reset). Die B's responses come first, so die A's exit from MB_CAL
//    is held by its own lock alone.
//  - Step-down: relock 2,000 at die A, 6,000 at die B; die A requests a retrain under
//    traffic, and while either die is in MT_DATATRAIN at the trained rate every lane of both
//    directions has bit errors (about 1 in 100 bits), so MT_LINKSPEED fails at that rate with
//    more failed lanes than spares or half width can replace: the link trains one rate lower.
//    Die A's responses come first, so die B's exit from MT_SPEEDIDLE is held by its own lock.
//    Checked: STATUS.RATE one lower on both dies, both waits, all traffic delivered.
//  - Message ahead (sideband B to A delayed 60 sideband cycles, A to B 4), from the sideband
//    link model's packet records alone: die A's RETRAIN request arrives at die B before die B
//    sends its own RETRAIN request (die B was still in ACTIVE), and die B's RETRAIN response
//    goes only after its own request (it was not acted on before die B reached RETRAIN).
class dnb_e2e_relock_test #(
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
  localparam logic [4:0] LT_MB_CAL = dnb_spec_consts_pkg::SPEC_LT_MB_CAL;
  localparam logic [4:0] LT_MT_SPEEDIDLE = dnb_spec_consts_pkg::SPEC_LT_MT_SPEEDIDLE;
  localparam logic [4:0] LT_MT_DATATRAIN = dnb_spec_consts_pkg::SPEC_LT_MT_DATATRAIN;
  localparam logic [4:0] LT_ACTIVE = dnb_spec_consts_pkg::SPEC_LT_ACTIVE;
  localparam real STEP_DOWN_BER = 0.01;

  // Relock observation per die (link clock cycles of lcyc).
  bit relocking[2];  // the rate changed and the lock has not risen again since
  longint unsigned t_change[2];  // cycle of the last rate change
  longint unsigned t_lock[2];  // cycle of the lock's rise after it
  longint unsigned low_cycles[2];  // lock low cycles since the change
  bit change_unused[2];  // a relock completed that no wait-state exit has counted yet
  // Results per die and wait state ([0] MB_CAL, [1] MT_SPEEDIDLE).
  int unsigned waited[2][2];  // exits after a relock of at least relock_cycles
  int unsigned early[2][2];  // exits with the lock low, or no relock after a rate change
  longint unsigned wait_len[2][2];  // cycles from the rate change to the last exit
  bit armed;  // step-down fault armed
  logic [1:0] fault_rate;  // the rate at which the fault applies

  task watch_pll();
    logic [1:0] last_rate[2];
    bit last_lock[2];
    logic [4:0] last_state[2];
    for (int d = 0; d < 2; d++) begin
      last_rate[d]  = env.probe[d].fe_rate;
      last_lock[d]  = env.probe[d].pll_lock;
      last_state[d] = env.probe[d].ltsm_state;
    end
    forever begin
      @(posedge ctrl.clk_i);
      for (int d = 0; d < 2; d++) begin
        automatic logic [4:0] st = env.probe[d].ltsm_state;
        if (!ctrl.rst_n) begin
          relocking[d] = 1'b0;
          change_unused[d] = 1'b0;
        end else if (env.probe[d].fe_rate !== last_rate[d]) begin
          relocking[d] = 1'b1;
          change_unused[d] = 1'b0;
          t_change[d] = lcyc;
          low_cycles[d] = 0;
        end else if (relocking[d]) begin
          if (!env.probe[d].pll_lock) low_cycles[d]++;
          if (env.probe[d].pll_lock && !last_lock[d]) begin
            relocking[d] = 1'b0;
            t_lock[d] = lcyc;
            change_unused[d] = (low_cycles[d] >= 64'(pll_cfg[d].relock_cycles));
          end
        end
        // A wait state left (after reset only: before it the state is random).
        if (ctrl.rst_n && (last_state[d] == LT_MB_CAL || last_state[d] == LT_MT_SPEEDIDLE) &&
            st != last_state[d]) begin
          automatic int w = (last_state[d] == LT_MB_CAL) ? 0 : 1;
          if (relocking[d]) begin
            early[d][w]++;
            rpt.error($sformatf(
                      "die %0d left %s before its PLL relocked (rate change at cycle %0d)",
                      d,
                      w == 0 ? "MB_CAL" : "MT_SPEEDIDLE",
                      t_change[d]
                      ));
          end else if (change_unused[d]) begin
            waited[d][w]++;
            wait_len[d][w]   = lcyc - t_change[d];
            change_unused[d] = 1'b0;
          end
        end
        last_rate[d]  = env.probe[d].fe_rate;
        last_lock[d]  = env.probe[d].pll_lock;
        last_state[d] = st;
      end
    end
  endtask

  // The step-down fault: bit errors on every lane both ways while a die trains data at the
  // fault rate.
  task step_down_fault();
    bit on = 1'b0;
    forever begin
      automatic bit want;
      @(posedge ctrl.clk_i);
      want = armed && ((env.probe[0].ltsm_state == LT_MT_DATATRAIN &&
          env.probe[0].fe_rate == fault_rate) || (env.probe[1].ltsm_state == LT_MT_DATATRAIN &&
          env.probe[1].fe_rate == fault_rate));
      if (want != on) begin
        on = want;
        for (int c = 0; c < 2; c++)
        for (int m = 0; m < num_modules; m++) lane_cfg[c].set_errors(on ? STEP_DOWN_BER : 0.0, m);
      end
    end
  endtask

  function void clear_counts();
    waited = '{'{0, 0}, '{0, 0}};
    early = '{'{0, 0}, '{0, 0}};
    wait_len = '{'{0, 0}, '{0, 0}};
  endfunction

  // First recorded training packet of the given opcode at or after cycle t0; -1 if none.
  function longint find_sb(int unsigned c, logic [7:0] opcode, longint t0);
    foreach (sb_cfg[c].sent[i]) begin
      automatic logic [31:0] w0 = sb_cfg[c].sent[i].words[0];
      if (w0[7:0] == opcode && w0[9:8] == dnb_spec_consts_pkg::SPEC_SBC_TRAIN &&
          longint'(sb_cfg[c].sent[i].t) >= t0)
        return longint'(sb_cfg[c].sent[i].t);
    end
    return -1;
  endfunction

  virtual task body();
    bit [31:0] st;
    int unsigned rate1;
    int unsigned wt;
    longint ta_req;
    longint tb_req;
    longint tb_rsp;
    logic [7:0] op_req = dnb_spec_consts_pkg::spec_train_req(dnb_spec_consts_pkg::SPEC_LT_RETRAIN);
    logic [7:0] op_rsp = dnb_spec_consts_pkg::spec_train_rsp(dnb_spec_consts_pkg::SPEC_LT_RETRAIN);
    armed = 1'b0;
    relocking = '{0, 0};
    change_unused = '{0, 0};
    clear_counts();
    pll_cfg[0].relock_cycles = 6000;
    pll_cfg[1].relock_cycles = 2000;
    sb_cfg[1].delay = 60;
    fork
      watch_pll();
      step_down_fault();
    join_none
    set_backpressure(70, 25);

    // Training after reset.
    reset_and_train();
    rd(0, "STATUS", st);
    rate1 = fget("STATUS", "RATE", st);
    rpt.info($sformatf(
             {
               "after reset: rate %0d; MB_CAL waits A %0d (%0d cycles from the rate change), ",
               "B %0d (%0d)"
             },
             rate1,
             waited[0][0],
             wait_len[0][0],
             waited[1][0],
             wait_len[1][0]
             ));
    rpt.check(rate1 != 0, "the rate never changed from the reset rate");
    for (int d = 0; d < 2; d++)
      rpt.check(
          waited[d][0] == 1, $sformatf(
          "die %0d: %0d exits from MB_CAL after its own PLL relock, expected 1", d, waited[d][0]));
    if (rate1 == 0) return;

    // Step-down in a retrain under traffic, with the message ahead recorded.
    pll_cfg[0].relock_cycles = 2000;
    pll_cfg[1].relock_cycles = 6000;
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_lclk(1000);
    clear_counts();
    fault_rate = 2'(rate1);
    armed = 1'b1;
    for (int c = 0; c < 2; c++) begin
      sb_cfg[c].sent.delete();
      sb_cfg[c].record = 1'b1;
    end
    wr(0, "CMD", fval("CMD", "RETRAIN", 1));
    wt = 0;
    while (env.probe[1].ltsm_state == LT_ACTIVE && wt < 100000) begin
      wait_lclk(1);
      wt++;
    end
    // The link stays up through a retrain in a CRC format: wait for both LTSMs in ACTIVE.
    wt = 0;
    while (!(env.probe[0].ltsm_state == LT_ACTIVE && env.probe[1].ltsm_state == LT_ACTIVE) &&
           wt < 400000) begin
      wait_lclk(1);
      wt++;
    end
    rpt.check(env.probe[0].ltsm_state == LT_ACTIVE && env.probe[1].ltsm_state == LT_ACTIVE,
              $sformatf("the step-down retrain did not end in ACTIVE within %0d cycles", wt));
    wait_links_up(400000, "after the step-down retrain", wt);
    armed = 1'b0;
    for (int c = 0; c < 2; c++) sb_cfg[c].record = 1'b0;
    for (int d = 0; d < 2; d++) begin
      rd(d, "STATUS", st);
      rpt.check(fget("STATUS", "RATE", st) == rate1 - 1, $sformatf(
                "die %0d STATUS.RATE %0d after the step-down, expected %0d",
                d,
                fget(
                    "STATUS", "RATE", st
                ),
                rate1 - 1
                ));
    end
    rpt.info($sformatf(
             "step-down: MT_SPEEDIDLE waits A %0d (%0d cycles from the rate change), B %0d (%0d)",
             waited[0][1],
             wait_len[0][1],
             waited[1][1],
             wait_len[1][1]
             ));
    for (int d = 0; d < 2; d++)
      rpt.check(waited[d][1] == 1, $sformatf(
                "die %0d: %0d exits from MT_SPEEDIDLE after its own PLL relock, expected 1",
                d,
                waited[d][1]
                ));

    // The RETRAIN request ahead of die B's state, from the sideband records.
    ta_req = find_sb(0, op_req, 0);
    tb_req = find_sb(1, op_req, 0);
    tb_rsp = find_sb(1, op_rsp, 0);
    rpt.info($sformatf(
             {
               "RETRAIN messages (sideband cycles): A's request sent %0d, B's request %0d, ",
               "B's response %0d"
             },
             ta_req,
             tb_req,
             tb_rsp
             ));
    rpt.check(ta_req >= 0 && tb_req >= 0 && tb_rsp >= 0, "a RETRAIN message was not recorded");
    rpt.check(ta_req + longint'(sb_cfg[0].delay) < tb_req,
              "die A's RETRAIN request did not arrive ahead of die B's RETRAIN state");
    rpt.check(tb_rsp > tb_req, "die B answered the RETRAIN request before its own RETRAIN request");
    wait_quiet(400000, "the step-down retrain");
    traffic(n_bursts / 2, "after the step-down");
  endtask
endclass
