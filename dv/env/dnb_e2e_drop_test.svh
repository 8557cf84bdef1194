// dnb_e2e_drop_test: base of the tests that drop the link with every request of die A
// outstanding (part of dnb_env_pkg; dnb_e2e_cut_test and dnb_e2e_partner_reset_test). fill()
// has die A's SoC issue OUTSTANDING writes and OUTSTANDING reads of 4 beats each, and checks
// that all of them are outstanding at die A before the drop:
//  - with +soc_hold die B's SoC takes every request (AW, W and AR at its manager port) and
//    holds every response: each request is then tracked at die A and unanswered, as the
//    reference model, die B's SoC model and die A's OUTSTANDING register must all show;
//  - otherwise die B's SoC takes no request: the requests stay in the bridges, the receive
//    pools and the link. A write is taken from die A's SoC only once the path has room for
//    its W beats, so this variant reaches OUTSTANDING writes of 4 beats only where the path
//    holds 4 x OUTSTANDING beats (RF-control), not at Baseband-DFE.
// release_held() lets die B's SoC answer what it holds after the link is back: those answers
// belong to requests from before the drop and must not reach die A (the reference model
// rejects a response with no request outstanding; the count of responses on die A's port is
// checked too).
class dnb_e2e_drop_test #(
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
  localparam int unsigned BURST_LEN = 3;  // LEN of every request: 4 beats

  bit soc_stall;  // die B's SoC takes no request (without +soc_hold)

  function new();
    super.new();
    soc_stall = !$test$plusargs("soc_hold");
  endfunction

  // Requests of die B's SoC model that wait for their response: writes and reads.
  function void held_at_b(output int unsigned writes, output int unsigned reads);
    writes = 0;
    reads  = 0;
    foreach (env.sub_drv[1].b_q[i]) writes += env.sub_drv[1].b_q[i].size();
    foreach (env.sub_drv[1].r_q[i]) reads += env.sub_drv[1].r_q[i].size();
  endfunction

  // Die A's SoC issues n writes and n reads of 4 beats each, and the test checks that all of
  // them are outstanding at die A, unanswered. IDs 0 .. ids-1 in turn, with ids at most
  // OUTSTANDING (the tags that serve ordinary IDs, protocol section, ID remap), so that every
  // request is allocated.
  task fill(int unsigned n, input int unsigned max_cycles = 50000);
    int unsigned waited = 0;
    int unsigned wr0 = env.sb[0].model.n_wr;
    int unsigned rd0 = env.sb[0].model.n_rd;
    int unsigned b0 = env.sb[0].model.n_b;
    int unsigned r0 = env.sb[0].model.n_r;
    int unsigned ids = outstanding;
    int unsigned held_wr;
    int unsigned held_rd;
    string how;
    bit [31:0] v;
    if (ids > 8) ids = 8;
    env.sub_drv[1].accept = !soc_stall;
    env.sub_drv[1].hold_until = '1;
    for (int unsigned i = 0; i < n; i++) begin
      env.mgr_drv[0].send(env.seq[0].make(
                          1,
                          MAX_ID_BITS'(i % ids),
                          MAX_ADDR_BITS'(i * 4096),
                          8'(BURST_LEN),
                          3'($clog2(
                              DW / 8
                          )),
                          BURST_INCR
                          ));
      env.mgr_drv[0].send(env.seq[0].make(
                          0,
                          MAX_ID_BITS'(i % ids),
                          MAX_ADDR_BITS'(i * 4096 + 2048),
                          8'(BURST_LEN),
                          3'($clog2(
                              DW / 8
                          )),
                          BURST_INCR
                          ));
    end
    // Taken at die A's port, and (unless stalled) held at die B's SoC.
    held_at_b(held_wr, held_rd);
    while ((env.sb[0].model.n_wr - wr0 < n || env.sb[0].model.n_rd - rd0 < n ||
            (!soc_stall && (held_wr < n || held_rd < n))) && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
      held_at_b(held_wr, held_rd);
    end
    rpt.check(env.sb[0].model.n_wr - wr0 == n && env.sb[0].model.n_rd - rd0 == n, $sformatf(
              "die A took %0d writes and %0d reads of %0d each",
              env.sb[0].model.n_wr - wr0,
              env.sb[0].model.n_rd - rd0,
              n
              ));
    if (!soc_stall) begin
      rpt.check(held_wr == n && held_rd == n, $sformatf(
                "die B's SoC holds %0d writes and %0d reads of %0d each (%0d cycles)",
                held_wr,
                held_rd,
                n,
                waited
                ));
    end
    rpt.check(env.sb[0].model.n_b == b0 && env.sb[0].model.n_r == r0, $sformatf(
              "before the drop: %0d B and %0d R beats on die A's port",
              env.sb[0].model.n_b - b0,
              env.sb[0].model.n_r - r0
              ));
    rpt.check(env.sb[0].model.outstanding() == 2 * n, $sformatf(
              "before the drop: %0d requests outstanding at die A, expected %0d",
              env.sb[0].model.outstanding(),
              2 * n
              ));
    // The design's own count (the tracker's, a few cycles old) agrees.
    wait_lclk(50);
    rd(0, "OUTSTANDING", v);
    rpt.check(fget("OUTSTANDING", "WRITES", v) == n && fget("OUTSTANDING", "READS", v) == n,
              $sformatf(
              "before the drop: die A's OUTSTANDING shows %0d writes and %0d reads, expected %0d",
              fget(
                  "OUTSTANDING", "WRITES", v
              ),
              fget(
                  "OUTSTANDING", "READS", v
              ),
              n
              ));
    how = soc_stall ? "die B's SoC takes no request" : "held at die B's SoC";
    rpt.info($sformatf(
             "%0d writes and %0d reads of %0d beats, IDs 0 to %0d, outstanding at die A (%s)",
             n,
             n,
             BURST_LEN + 1,
             ids - 1,
             how
             ));
  endtask

  // Right before the drop: every one of die A's 2 n requests is still outstanding and
  // unanswered (reference model), and with +soc_hold still held by die B's SoC, so that the
  // drop meets the scenario that fill() reached.
  function void check_at_drop(int unsigned n, string what);
    int unsigned held_wr;
    int unsigned held_rd;
    rpt.check(env.sb[0].model.outstanding() == 2 * n, $sformatf(
              "%s: %0d requests outstanding at die A at the drop, expected %0d",
              what,
              env.sb[0].model.outstanding(),
              2 * n
              ));
    if (!soc_stall) begin
      held_at_b(held_wr, held_rd);
      rpt.check(held_wr == n && held_rd == n, $sformatf(
                "%s: die B's SoC holds %0d writes and %0d reads at the drop, expected %0d each",
                what,
                held_wr,
                held_rd,
                n
                ));
    end
  endfunction

  // After the links are back: die B's SoC answers the requests it held from before the drop
  // (and takes and answers any it had stalled). None of those answers may reach die A's port.
  task release_held();
    int unsigned b0 = env.sb[0].model.n_b;
    int unsigned r0 = env.sb[0].model.n_r;
    int unsigned w0 = env.sub_drv[1].n_wr;
    int unsigned a0 = env.sub_drv[1].n_rd;
    int unsigned held_wr;
    int unsigned held_rd;
    held_at_b(held_wr, held_rd);
    release_stalls();
    wait_lclk(2000);
    held_wr += env.sub_drv[1].n_wr - w0;
    held_rd += env.sub_drv[1].n_rd - a0;
    rpt.check(env.sb[0].model.n_b == b0 && env.sb[0].model.n_r == r0, $sformatf(
              {
                "%0d B and %0d R beats reached die A after die B's SoC answered %0d stale ",
                "writes and %0d stale reads"
              },
              env.sb[0].model.n_b - b0,
              env.sb[0].model.n_r - r0,
              held_wr,
              held_rd
              ));
    rpt.info($sformatf(
             "die B's SoC answered %0d writes and %0d reads from before the drop; none reached A",
             held_wr,
             held_rd
             ));
  endtask
endclass
