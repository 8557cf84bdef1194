// Parameter checks of 16 GT/s (architecture section, elaboration checks), evaluated through
// dnb_cfg_pkg::cfg_rule for configurations built here; the expected verdicts are the
// specification's rules, retyped: MAX_RATE 1, 2 or 3; LANE_WORD_BITS = 4 << MAX_RATE; RDI_BYTES
// (NUM_MODULES * LANES * LANE_WORD_BITS / 8) at most FDI_BYTES, with its own rule at MAX_RATE 3.
// Cases: both shipped configurations pass every rule; RF-control at MAX_RATE 3 with 32-bit
// words (64 RDI bytes on the 64-byte datapath) passes; four such modules on the 256-byte
// datapath with 1,024-bit AXI pass; two such modules on the 64-byte datapath (128 bytes) fail
// the RDI rule and the MAX_RATE 3 rule; Baseband-DFE at MAX_RATE 3 (two 64-lane modules at
// 32 bits, 512 bytes) fails both; MAX_RATE 3 with 16-bit words fails the word rule; MAX_RATE 0
// fails the rate rule, MAX_RATE 4 (64-bit words, 128 bytes) the rate and RDI rules. For each
// case the four rate rules (rate, word, RDI, MAX_RATE 3) are checked one by one, and a case
// expected to pass must pass every rule (cfg_errors zero), a failing one must not.
module tb_phy_cfg_rate;
  localparam int unsigned RuleRate = 4;
  localparam int unsigned RuleWord = 5;
  localparam int unsigned RuleRdi = 7;
  localparam int unsigned RuleRate16 = 17;

  dnb_dv_pkg::dnb_dv_report rpt;

  // The rate rules pass except those in `fails`, which fail; without fails every rule passes.
  function automatic void expect_rules(string what, dnb_cfg_pkg::dnb_cfg_t c,
                                       int unsigned fails[$]);
    int unsigned rate_rules[4] = '{RuleRate, RuleWord, RuleRdi, RuleRate16};
    foreach (rate_rules[k]) begin
      int unsigned r = rate_rules[k];
      bit exp_ok = 1'b1;
      foreach (fails[i]) if (fails[i] == r) exp_ok = 1'b0;
      rpt.check(dnb_cfg_pkg::cfg_rule(c, r) == exp_ok, $sformatf(
                "%s: rule %0d %s, expected %s",
                what,
                r,
                dnb_cfg_pkg::cfg_rule(
                    c, r
                ) ? "passes" : "fails",
                exp_ok ? "pass" : "fail"
                ));
    end
    rpt.check((dnb_cfg_pkg::cfg_errors(c) == 0) == (fails.size() == 0), $sformatf(
              "%s: cfg_errors %0d", what, dnb_cfg_pkg::cfg_errors(c)));
  endfunction

  initial begin
    dnb_cfg_pkg::dnb_cfg_t c;
    int unsigned           none[$];
    rpt = new("phy_cfg_rate");
    rpt.check(dnb_cfg_pkg::NUM_CFG_RULES == 18, $sformatf(
              "%0d rules, this test knows 18", dnb_cfg_pkg::NUM_CFG_RULES));
    expect_rules("Baseband-DFE", dnb_cfg_pkg::DNB_CFG_BBDFE, none);
    expect_rules("RF-control", dnb_cfg_pkg::DNB_CFG_RFCTL, none);
    c = dnb_cfg_pkg::DNB_CFG_RFCTL;
    c.MAX_RATE = 3;
    c.LANE_WORD_BITS = 32;
    expect_rules("RF-control at 16 GT/s", c, none);
    c.NUM_MODULES = 2;
    expect_rules("two 16-lane modules at 16 GT/s, 64-byte datapath", c, {RuleRdi, RuleRate16});
    c.NUM_MODULES = 4;
    c.FDI_BYTES = 256;
    c.AXI_DATA_BITS = 1024;
    c.STREAM_DATA_BITS = 1024;
    expect_rules("four 16-lane modules at 16 GT/s, 256-byte datapath", c, none);
    c = dnb_cfg_pkg::DNB_CFG_BBDFE;
    c.MAX_RATE = 3;
    c.LANE_WORD_BITS = 32;
    expect_rules("Baseband-DFE at 16 GT/s", c, {RuleRdi, RuleRate16});
    c = dnb_cfg_pkg::DNB_CFG_RFCTL;
    c.MAX_RATE = 3;
    c.LANE_WORD_BITS = 16;
    expect_rules("MAX_RATE 3 with 16-bit words", c, {RuleWord});
    c = dnb_cfg_pkg::DNB_CFG_RFCTL;
    c.MAX_RATE = 4;
    c.LANE_WORD_BITS = 64;
    expect_rules("MAX_RATE 4", c, {RuleRate, RuleRdi});
    c = dnb_cfg_pkg::DNB_CFG_RFCTL;
    c.MAX_RATE = 0;
    c.LANE_WORD_BITS = 4;
    expect_rules("MAX_RATE 0", c, {RuleRate});
    rpt.summary();
    dnb_dv_pkg::dnb_dv_report::final_report("phy_cfg_rate");
    $finish;
  end
endmodule
