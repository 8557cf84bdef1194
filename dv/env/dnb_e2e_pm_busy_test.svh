// dnb_e2e_pm_busy_test: a PM request while flits are unacknowledged and traffic is in flight
// (part of dnb_env_pkg). Under random traffic both ways with backpressure, die A requests L1
// once it has unacknowledged flits; die B requests L1 too a few cycles later (both asked).
// Unacknowledged flits are counted by the retry monitor from the RDI flit logs alone
// (dnb_e2e_retry_mon: DATA flits a die sent beyond the last ack it received), not from the
// design's retry buffer. No die is in L1 while it has one; both dies show L1, die A exits, and
// all traffic queued before and after is delivered intact.
class dnb_e2e_pm_busy_test #(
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
  virtual task body();
    int unsigned waited;
    int unsigned used;
    bit [31:0] st;
    set_backpressure(80, 20);
    reset_and_train();
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    waited = 0;
    while (env.probe[0].mon_unacked == 0 && waited < 50000) begin
      wait_lclk(1);
      waited++;
    end
    used = env.probe[0].mon_unacked;
    wr(0, "CMD", fval("CMD", "PM_L1", 1));
    wr(1, "CMD", fval("CMD", "PM_L1", 1));
    waited = 0;
    while (!(env.probe[0].lsm_state == dnb_pkg::LS_L1 && env.probe[1].lsm_state == dnb_pkg::LS_L1)
           && waited < 200000) begin
      // No die is in L1 while its retry buffer holds a flit.
      for (int d = 0; d < 2; d++) begin
        if (env.probe[d].lsm_state == dnb_pkg::LS_L1) begin
          rpt.check(env.probe[d].mon_unacked == 0, $sformatf(
                    "die %0d in L1 with %0d flits unacknowledged", d, env.probe[d].mon_unacked));
        end
      end
      wait_lclk(1);
      waited++;
    end
    rpt.check(used > 0, "the PM request found every flit acknowledged");
    rpt.check(env.probe[0].lsm_state == dnb_pkg::LS_L1 && env.probe[1].lsm_state == dnb_pkg::LS_L1,
              $sformatf("not both in L1 %0d cycles after the requests", waited));
    for (int d = 0; d < 2; d++) begin
      rd(d, "STATUS", st);
      rpt.check(fget("STATUS", "LSM_STATE", st) == dnb_pkg::LS_L1, $sformatf(
                "die %0d STATUS.LSM_STATE %0d in L1", d, fget("STATUS", "LSM_STATE", st)));
    end
    wait_lclk(500);
    wr(0, "CMD", fval("CMD", "PM_EXIT", 1));
    wait_quiet(400000, "PM with traffic in flight");
    traffic(n_bursts / 2, "after L1");
  endtask
endclass
