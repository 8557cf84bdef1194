// dnb_e2e_skew_test: lane skew up to the deskew limit (part of dnb_env_pkg). Before training,
// every data, spare and valid lane of both directions gets a random skew of 0 to the
// limit of DESKEW_DEPTH - 3 words (one below the specification's tolerated skew at the top rate,
// DESKEW_DEPTH - 2, which dnb_e2e_skew_over_test reaches), one data lane per module exactly at
// the limit and another zero; the links must train with no lane mapped out (LANE_FAIL zero
// for every module of both dies: the skew is absorbed by the deskew, not repaired by a spare)
// and random traffic with backpressure must be delivered intact. Reached: the largest skew in
// use equals the limit.
class dnb_e2e_skew_test #(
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
    int unsigned limit = 0;
    bit [127:0] mask;
    // DESKEW_DEPTH - 3: the tolerated skew below the top rate (logical PHY section).
    limit = (cfg_name == "BBDFE") ? 13 : 5;
    for (int c = 0; c < 2; c++) begin
      lane_cfg[c].random_skew(num_modules, phy_lanes, limit);
      for (int m = 0; m < num_modules; m++) begin
        lane_cfg[c].set_skew(m, $urandom_range(lanes / 2 - 1, 0), limit);
        lane_cfg[c].set_skew(m, $urandom_range(lanes - 1, lanes / 2), 0);
      end
      rpt.check(lane_cfg[c].max_skew(num_modules, phy_lanes) == limit, $sformatf(
                "direction %0d: largest skew %0d, not the limit %0d",
                c,
                lane_cfg[c].max_skew(
                    num_modules, phy_lanes
                ),
                limit
                ));
    end
    rpt.info($sformatf("skew up to %0d words on every lane, both directions", limit));
    set_backpressure(70, 25);
    reset_and_train();
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned m = 0; m < num_modules; m++) begin
        lane_fail_mask(d, m, mask);
        rpt.check(mask == '0, $sformatf(
                  "die %0d module %0d: LANE_FAIL 0x%0h after training with skew (expected none)",
                  d,
                  m,
                  mask
                  ));
      end
    end
    traffic(n_bursts, "with lane skew");
  endtask
endclass
