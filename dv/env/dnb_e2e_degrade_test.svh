// dnb_e2e_degrade_test: width and rate degrade at the top (part of dnb_env_pkg). Channel A
// to B has SPARES + 2 data lanes of module 0 stuck at zeros (more than the spares can replace,
// fewer than half the lanes), and die A's CTRL offers rate 0 (RATE_CAP 0) and the Raw format
// only (FMT_MASK with only the Raw bit, registers section), written right after reset. The
// links must train at half width, rate 0, Raw format: both dies' STATUS show it (format code
// and mask bit from the formats section's tables, dnb_spec_consts_pkg), and random traffic
// with backpressure is delivered intact (Raw has no CRC or retry; the channel has no bit
// errors here).
class dnb_e2e_degrade_test #(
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
    bit [31:0] st;
    int unsigned waited;
    int unsigned n_stuck = (cfg_name == "BBDFE") ? 6 : 4;
    for (int unsigned k = 0; k < n_stuck; k++) lane_cfg[0].set_stuck(0, 2 * k + 1, 1'b0);
    set_backpressure(70, 25);
    ctrl.rst_n <= 1'b0;
    wait_lclk(100);
    env.flush();
    ctrl.rst_n <= 1'b1;
    wr(0, "CTRL", fval("CTRL", "LINK_EN", 1) | fval("CTRL", "RATE_CAP", 0) | fval(
       "CTRL", "FMT_MASK", 32'(dnb_spec_consts_pkg::SPEC_FMT_MASK_RAW)));
    wait_links_up(400000, "degraded training", waited);
    for (int d = 0; d < 2; d++) begin
      rd(d, "STATUS", st);
      rpt.check(fget("STATUS", "HALF_WIDTH", st) == 1 && fget("STATUS", "RATE", st) == 0, $sformatf(
                "die %0d STATUS.HALF_WIDTH %0d RATE %0d, expected half width at rate 0",
                d,
                fget(
                    "STATUS", "HALF_WIDTH", st
                ),
                fget(
                    "STATUS", "RATE", st
                )
                ));
      rpt.check(fget("STATUS", "FORMAT", st) == 32'(dnb_spec_consts_pkg::SPEC_FMT_RAW), $sformatf(
                "die %0d STATUS.FORMAT %0d, expected Raw (%0d)",
                d,
                fget(
                    "STATUS", "FORMAT", st
                ),
                dnb_spec_consts_pkg::SPEC_FMT_RAW
                ));
    end
    traffic(n_bursts, "half width, rate 0, Raw");
  endtask
endclass
