// dnb_e2e_retrain_count_test: CNT_RETRAIN at the top against the retrains injected (part of
// dnb_env_pkg): after CNT_CLR on both dies, K CMD.RETRAIN on die A under light traffic, each
// waited out until both LTSMs are back in ACTIVE (the retrain was reached: the LTSM left
// ACTIVE, checked); CNT_RETRAIN is K on both dies, one per retrain (registers section), and
// nothing sent was lost.
class dnb_e2e_retrain_count_test #(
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
    bit [31:0] v;
    int unsigned k_retrain = 3;
    int unsigned waited;
    bit left;
    set_backpressure(90, 10);
    reset_and_train();
    traffic(n_bursts / 4, "before the retrains");
    wr(0, "CNT_CLR", fval("CNT_CLR", "CLEAR", 1));
    wr(1, "CNT_CLR", fval("CNT_CLR", "CLEAR", 1));
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts / 4, n_bursts / 4, 0);
    for (int k = 0; k < k_retrain; k++) begin
      wr(0, "CMD", fval("CMD", "RETRAIN", 1));
      left   = 0;
      waited = 0;
      while (!left && waited < 2000) begin
        if (env.probe[0].ltsm_state != dnb_pkg::LT_ACTIVE) left = 1;
        wait_lclk(1);
        waited++;
      end
      rpt.check(left, $sformatf("CMD.RETRAIN %0d: die A's LTSM never left ACTIVE", k));
      wait_links_up(100000, "retrain", waited);
      waited = 0;
      while (!(env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE &&
               env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE) && waited < 100000) begin
        wait_lclk(1);
        waited++;
      end
      wait_lclk(200);
    end
    wait_quiet(400000, "traffic across the retrains");
    for (int d = 0; d < 2; d++) begin
      rd(d, "CNT_RETRAIN", v);
      rpt.check(v == k_retrain, $sformatf(
                "CMD.RETRAIN: die %0d CNT_RETRAIN = %0d, injected %0d", d, v, k_retrain));
    end
    traffic(n_bursts / 4, "after the retrains");
  endtask
endclass
