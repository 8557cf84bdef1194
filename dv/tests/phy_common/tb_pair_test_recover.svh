// Scenario "recover": a training that fails on one die first, then must recover. From the
// moment die B enters MB_CAL, every sideband packet from B to A is dropped until die A has
// entered TRAINERROR (a sideband direction dead for longer than the substate timeout: the
// LTSM's request repeats cannot get through), so both dies wait; die A has a shorter substate
// timeout (12,000 cycles) than B (20,000), so A times out first, sends TRAINERROR (B follows
// it on receipt), and leaves TRAINERROR after its train_timeout while B is still in
// TRAINERROR. A's SBINIT request then reaches B before B's own RESET and SBINIT: it must not
// be lost, or the dies never meet in SBINIT and time out again (the loss of sync the
// requirements name). Checked: both reach ACTIVE within 50,000 cycles of reset (a second failed
// round would take longer), and the data path works. Reports whether A's SBINIT request was
// seen by B in TRAINERROR (the case aimed at). Error events of the failed round are allowed.
class tb_pair_test_recover #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  localparam int unsigned BOUND = 50000;

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned cycles;
    bit crux = 1'b0;
    env.pif.ctrl[0].train_timeout = 24'd12000;
    env.err_allowed[dnb_pkg::ERR_TRAIN_TIMEOUT] = 1'b1;
    env.err_allowed[dnb_pkg::ERR_SB_STALE] = 1'b1;
    env.err_allowed[dnb_pkg::ERR_TRAIN_FAIL] = 1'b1;
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    fork
      begin
        wait (env.csr[1].ltsm_state == dnb_pkg::LT_MB_CAL);
        env.sbl[1].drop_packets = 1000000;
        env.rpt.info("die B in MB_CAL: B-to-A sideband packets dropped until A is in TRAINERROR");
        wait (env.csr[0].ltsm_state == dnb_pkg::LT_TRAINERROR);
        env.sbl[1].drop_packets = 0;
        env.rpt.info("die A in TRAINERROR: B-to-A sideband packets delivered again");
      end
      forever begin
        @(posedge env.pif.lclk);
        if (env.csr[1].ltsm_state == dnb_pkg::LT_TRAINERROR && env.mon[1].rx.valid
            && env.mon[1].rx.msg.opcode == dnb_pkg::sb_train_opcode(
                dnb_pkg::LT_SBINIT, 1'b0
            ) && !crux) begin
          crux = 1'b1;
          env.rpt.info("A's SBINIT request reached B while B is in TRAINERROR");
        end
      end
    join_none
    env.start();
    env.wait_active(BOUND, cycles);
    $display("MEASURED phy_pair recover_cycles %0d", cycles);
    env.rpt.check(env.both_active(), $sformatf("not ACTIVE %0d cycles after reset", BOUND));
    env.check_trained(CFG.MAX_RATE, 1'b0);
    env.rpt.check(env.mon[0].visits(dnb_pkg::LT_TRAINERROR) >= 1,
                  "die A never entered TRAINERROR (scenario not reached)");
    env.rpt.info($sformatf(
                 "TRAINERROR entries: A %0d, B %0d; SBINIT request seen in TRAINERROR: %0b",
                 env.mon[0].visits(
                     dnb_pkg::LT_TRAINERROR
                 ),
                 env.mon[1].visits(
                     dnb_pkg::LT_TRAINERROR
                 ),
                 crux
                 ));
    env.traffic(1000);
  endtask
endclass
