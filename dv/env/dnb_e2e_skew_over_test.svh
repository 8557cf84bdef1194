// dnb_e2e_skew_over_test: one lane skewed beyond the tolerated skew (part of dnb_env_pkg;
// logical PHY section, receive, alignment deadline). Before training, every data, spare and
// valid lane of both directions gets a random skew of 0 to the specification's tolerated skew
// at the top rate (DESKEW_DEPTH - 2 words: 14 at Baseband-DFE, 6 at RF-control), with one data
// lane per module at zero and one at the limit; then one data lane of the A-to-B direction
// (module and lane drawn from the seed) gets the limit plus +over=N words (default 1; N = 2
// reaches the deskew depth). The deskew maps that lane out at the deadline
// and reports it through the data pattern, and the LTSM repairs it with a spare. Checked:
// both links train to ACTIVE at the highest rate and full width; die B's LANE_FAIL shows that
// lane alone, die A's shows none; random traffic with backpressure is delivered as the
// reference model says.
class dnb_e2e_skew_over_test #(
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
    // The tolerated skew of the specification's table (logical PHY section) at the top rate,
    // at which the links train: DESKEW_DEPTH - 2.
    int unsigned limit = dnb_cfg_pkg::cfg_by_name(cfg_name).DESKEW_DEPTH - 2;
    int unsigned over = 1;
    int unsigned bad_m = $urandom_range(num_modules - 1, 0);
    int unsigned bad_l = $urandom_range(lanes - 1, 0);
    int unsigned max_rate = dnb_cfg_pkg::cfg_by_name(cfg_name).MAX_RATE;
    bit [127:0] mask;
    bit [127:0] want;
    bit [31:0] st;
    void'($value$plusargs("over=%d", over));
    for (int c = 0; c < 2; c++) begin
      lane_cfg[c].random_skew(num_modules, phy_lanes, limit);
      for (int m = 0; m < num_modules; m++) begin
        int unsigned z = $urandom_range(lanes / 2 - 1, 0);
        int unsigned h = $urandom_range(lanes - 1, lanes / 2);
        if (c == 0 && m == bad_m && z == bad_l) z = (z + 1) % (lanes / 2);
        if (c == 0 && m == bad_m && h == bad_l) h = lanes / 2 + (h + 1 - lanes / 2) % (lanes / 2);
        lane_cfg[c].set_skew(m, z, 0);
        lane_cfg[c].set_skew(m, h, limit);
      end
    end
    lane_cfg[0].set_skew(bad_m, bad_l, limit + over);
    rpt.check(lane_cfg[1].max_skew(num_modules, phy_lanes) == limit && lane_cfg[0].max_skew(
              num_modules, phy_lanes) == limit + over, $sformatf(
              "largest skews %0d (A to B) and %0d (B to A), expected %0d and %0d",
              lane_cfg[0].max_skew(
                  num_modules, phy_lanes
              ),
              lane_cfg[1].max_skew(
                  num_modules, phy_lanes
              ),
              limit + over,
              limit
              ));
    rpt.info($sformatf(
             "skew up to %0d words on every lane; A to B module %0d lane %0d at %0d words",
             limit,
             bad_m,
             bad_l,
             limit + over
             ));
    set_backpressure(70, 25);
    reset_and_train();
    for (int unsigned d = 0; d < 2; d++) begin
      rd(d, "STATUS", st);
      rpt.check(fget("STATUS", "RATE", st) == 32'(max_rate) && fget("STATUS", "HALF_WIDTH", st
                ) == 0, $sformatf(
                "die %0d STATUS 0x%08h: expected rate %0d at full width (lane repaired by a spare)",
                d,
                st,
                max_rate
                ));
      for (int unsigned m = 0; m < num_modules; m++) begin
        want = '0;
        if (d == 1 && m == bad_m) want[bad_l] = 1'b1;
        lane_fail_mask(d, m, mask);
        rpt.check(
            mask == want, $sformatf(
            "die %0d module %0d: LANE_FAIL 0x%0h after training, expected 0x%0h", d, m, mask, want
            ));
      end
    end
    traffic(n_bursts, "with a lane beyond the tolerated skew");
  endtask
endclass
