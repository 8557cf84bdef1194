// Scenario "sbfault": a training message corrupted (+sb_fault=corrupt: one bit of the packet's
// first word flipped, a check error at the receiver) or lost (+sb_fault=drop) on the sideband.
// The direction and the substate whose first packet is hit are drawn from the seed.
// +sb_phase=retrain (default): after training and 500 chunks each way, die A requests a
// retrain and the packet sent when the sending die enters the drawn substate of the retrain
// (RETRAIN, MT_SPEEDIDLE, MT_DESKEW, MT_DATATRAIN, MT_LINKSPEED) is hit. The sideband
// controller recovers a corrupted or lost training message in a bounded time far below the
// training timeout (sideband section), so both dies must be back in ACTIVE within the
// specification's 4,000 cycles of the request with no TRAINERROR.
// +sb_phase=train: the packet is hit during the first training (MB_PARAM .. MT_LINKSPEED);
// training must reach ACTIVE with no TRAINERROR and no substate timeout.
// Both: highest rate, full width, then 2,000 random chunks each way checked lane-accurately.
// Packet errors and stale repeats are allowed. Prints 'MEASURED phy_pair sb<fault>_cycles <n>'.
class tb_pair_test_sbfault #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  typedef dnb_pkg::ltsm_state_e state_e;

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  // Hit the next packet of die s's direction once die s is in state st.
  task hit(int unsigned s, state_e st, bit drop);
    fork
      begin
        wait (env.csr[s].ltsm_state == st);
        if (drop) env.sbl[s].drop_packets = 1;
        else begin
          env.sbl[s].corrupt_bit = pick_range(31, 0);
          env.sbl[s].corrupt_packets = 1;
        end
        env.rpt.info($sformatf(
                     "die %0d in %s: its next sideband packet is %s",
                     s,
                     st.name(),
                     drop ? "dropped" : "corrupted"
                     ));
      end
    join_none
  endtask

  task run();
    int unsigned cycles;
    string fault = "corrupt";
    string phase = "retrain";
    int unsigned s = pick_range(1, 0);
    state_e retrain_states[5] = '{
        dnb_pkg::LT_RETRAIN,
        dnb_pkg::LT_MT_SPEEDIDLE,
        dnb_pkg::LT_MT_DESKEW,
        dnb_pkg::LT_MT_DATATRAIN,
        dnb_pkg::LT_MT_LINKSPEED
    };
    state_e st;
    bit drop;
    void'($value$plusargs("sb_fault=%s", fault));
    void'($value$plusargs("sb_phase=%s", phase));
    drop = (fault == "drop");
    env.err_allowed[dnb_pkg::ERR_SB_PACKET] = 1'b1;
    env.err_allowed[dnb_pkg::ERR_SB_STALE] = 1'b1;
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    if (phase == "train") begin
      st = state_e'(pick_range(dnb_pkg::LT_MT_LINKSPEED, dnb_pkg::LT_MB_PARAM));
      hit(s, st, drop);
      train(cycles);
      $display("MEASURED phy_pair sb%s_train_cycles %0d", fault, cycles);
    end else begin
      train(cycles);
      env.check_trained(CFG.MAX_RATE, 1'b0);
      env.traffic(500);
      st = retrain_states[pick_range(4, 0)];
      hit(s, st, drop);
      env.retrain(0, TRAIN_MAX, cycles);
      $display("MEASURED phy_pair sb%s_cycles %0d", fault, cycles);
      env.rpt.check(
          cycles <= RETRAIN_TARGET, $sformatf(
          "back in ACTIVE %0d cycles after the retrain request, target %0d", cycles, RETRAIN_TARGET
          ));
    end
    env.rpt.check(env.sbl[s].drop_packets == 0 && env.sbl[s].corrupt_packets == 0,
                  "no sideband packet was hit (scenario not reached)");
    env.check_no_trainerror();
    for (int d = 0; d < 2; d++) begin
      env.rpt.check(env.errors(d, dnb_pkg::ERR_TRAIN_TIMEOUT) == 0, $sformatf(
                    "die %0d: substate timeout", d));
    end
    env.check_trained(CFG.MAX_RATE, 1'b0);
    env.traffic(2000);
  endtask
endclass
