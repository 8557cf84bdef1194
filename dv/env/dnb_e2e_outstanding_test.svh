// dnb_e2e_outstanding_test: OUTSTANDING writes and OUTSTANDING reads in flight at once, each
// with an AXI ID of its own (part of dnb_env_pkg). The requirements: "up to 64 outstanding each
// way" with IDs at Baseband-DFE, 8 at RF-control (the configuration's OUTSTANDING). Die A's SoC
// issues OUTSTANDING writes of 2 beats with IDs 0 .. OUTSTANDING-1 and OUTSTANDING reads of
// 2 beats with IDs OUTSTANDING .. 2 OUTSTANDING-1 (every request's ID differs from every
// other's); die B's SoC takes every request (AW, W and AR at its manager port) and holds every
// response. Checked:
//  - the AW and AR handshakes at die B's manager port, counted on the port's signals, reach
//    OUTSTANDING each within the bound (no more: die A has no more to send), and die A's
//    OUTSTANDING register then shows OUTSTANDING writes and OUTSTANDING reads;
//  - die B's SoC then answers: every request gets exactly one response with its data (the
//    scoreboard), OUTSTANDING B and OUTSTANDING last R beats reach die A's manager, and
//    OUTSTANDING reads zero on a quiet link.
class dnb_e2e_outstanding_test #(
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
  localparam int unsigned BURST_LEN = 1;  // LEN of every request: 2 beats
  localparam int unsigned FILL_MAX = 40000;  // link cycles for every request to reach die B

  int unsigned aw_seen;  // AW handshakes at die B's manager port
  int unsigned ar_seen;  // AR handshakes at die B's manager port

  // Counts the AW and AR handshakes of die B's manager port, edge by edge.
  task count_requests();
    forever begin
      @(posedge env.sub_drv[1].vif.clk_i);
      if (env.sub_drv[1].vif.rst_ni) begin
        if (env.sub_drv[1].vif.aw_valid && env.sub_drv[1].vif.aw_ready) aw_seen++;
        if (env.sub_drv[1].vif.ar_valid && env.sub_drv[1].vif.ar_ready) ar_seen++;
      end
    end
  endtask

  virtual task body();
    int unsigned n = outstanding;
    int unsigned waited;
    int unsigned b0;
    int unsigned r0;
    bit [31:0] v;
    rpt.check(2 * n <= (1 << IDW), $sformatf(
              "%0d distinct IDs need more than %0d ID bits", 2 * n, IDW));
    set_backpressure(100, 0);
    reset_and_train();
    traffic(8, "before the fill");
    aw_seen = 0;
    ar_seen = 0;
    fork
      count_requests();
    join_none
    // Die B's SoC takes every request and answers none until released.
    env.sub_drv[1].accept = 1;
    env.sub_drv[1].hold_until = '1;
    b0 = env.mgr_drv[0].n_b;
    r0 = env.mgr_drv[0].n_rlast;
    for (int unsigned i = 0; i < n; i++) begin
      env.mgr_drv[0].send(env.seq[0].make(
                          1,
                          MAX_ID_BITS'(i),
                          MAX_ADDR_BITS'(i * 4096),
                          8'(BURST_LEN),
                          3'($clog2(
                              DW / 8
                          )),
                          BURST_INCR
                          ));
      env.mgr_drv[0].send(env.seq[0].make(
                          0,
                          MAX_ID_BITS'(n + i),
                          MAX_ADDR_BITS'(i * 4096 + 2048),
                          8'(BURST_LEN),
                          3'($clog2(
                              DW / 8
                          )),
                          BURST_INCR
                          ));
    end
    waited = 0;
    while ((aw_seen < n || ar_seen < n) && waited < FILL_MAX) begin
      wait_lclk(1);
      waited++;
    end
    // A little longer: nothing more may arrive (die A sent no more).
    wait_lclk(500);
    rpt.check(aw_seen == n && ar_seen == n, $sformatf(
              {
                "%0d AW and %0d AR handshakes at die B's manager port with every response held, ",
                "expected %0d each (requests of distinct IDs)"
              },
              aw_seen,
              ar_seen,
              n
              ));
    rpt.info($sformatf(
             "%0d writes and %0d reads of distinct IDs at die B's manager port (%0d cycles)",
             aw_seen,
             ar_seen,
             waited
             ));
    rpt.check(env.mgr_drv[0].n_b == b0 && env.mgr_drv[0].n_rlast == r0, $sformatf(
              "%0d B and %0d R bursts reached die A while die B's SoC held every response",
              env.mgr_drv[0].n_b - b0,
              env.mgr_drv[0].n_rlast - r0
              ));
    rd(0, "OUTSTANDING", v);
    rpt.check(fget("OUTSTANDING", "WRITES", v) == n && fget("OUTSTANDING", "READS", v) == n,
              $sformatf(
              "die A's OUTSTANDING shows %0d writes and %0d reads, expected %0d each",
              fget(
                  "OUTSTANDING", "WRITES", v
              ),
              fget(
                  "OUTSTANDING", "READS", v
              ),
              n
              ));
    // Die B's SoC answers: every request once (the scoreboard checks each response).
    release_stalls();
    wait_quiet(200000, "after the responses were released");
    rpt.check(env.mgr_drv[0].n_b - b0 == n && env.mgr_drv[0].n_rlast - r0 == n, $sformatf(
              "die A's manager took %0d B and %0d last R beats, expected %0d each",
              env.mgr_drv[0].n_b - b0,
              env.mgr_drv[0].n_rlast - r0,
              n
              ));
    wait_lclk(100);
    rd(0, "OUTSTANDING", v);
    rpt.check(v == 0, $sformatf("die A's OUTSTANDING 0x%08h on a quiet link", v));
  endtask
endclass
