// dnb_e2e_pm_phy_link_test: no link health error on an orderly PM entry (part of
// dnb_env_pkg). The channel models forward a module's clock only while the transmitting die
// has that module on (dnb_fe_lane_cfg::clk_needs_tx_en, set on both directions once the link
// is trained): a die that turns its mainband off after its L1 or L2 exchange (link training
// section, L1: TXM_OFF) takes the partner's forwarded clock with it, as a real front end does.
//  - On an idle trained link INT_STATUS and ERR_FIRST of both dies are cleared (ERR_FIRST
//    reads not valid), then die A writes CMD.PM_L1 (+pm=l2: CMD.PM_L2).
//  - L1: both dies reach L1 (STATUS: LTSM L1, LSM L1, link up); neither sets INT_STATUS.
//    PHY_LINK nor any other error bit, and ERR_FIRST stays not valid on both (errors section:
//    the link health monitor reports a receiver that can no longer deliver correct data; an
//    orderly entry is not one). With both cleared again, CMD.PM_EXIT on die B brings both
//    back to ACTIVE without PHY_LINK or ERR_PHY_LINK on either die (the exit may log a CRC
//    error, adapter section, asymmetric exit from a retrain), and random traffic both ways
//    passes the scoreboard.
//  - L2: both dies reach L2 (STATUS: LTSM L2, LSM L2, link down); neither sets
//    INT_STATUS.PHY_LINK nor captures ERR_PHY_LINK in ERR_FIRST (the link going down may log
//    its own code). CMD.PM_EXIT on both dies trains the link again and traffic passes.
class dnb_e2e_pm_phy_link_test #(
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
  bit l2;

  function new();
    string s;
    super.new();
    if (!$value$plusargs("pm=%s", s)) s = "l1";
    l2 = (s == "l2");
  endfunction

  // INT_STATUS bits of the error codes (registers section: [14:1], one per err_code_e).
  function bit [31:0] err_bits();
    string names[] = '{
        "CRC",
        "SEQ",
        "REPLAY_ESC",
        "LINK_DOWN_ERR",
        "TRAIN_TIMEOUT",
        "TRAIN_FAIL",
        "SB_PACKET",
        "SB_STALE",
        "SB_TIMEOUT",
        "PARAM_MISMATCH",
        "PROTO",
        "PM_NAK",
        "AXI_LINKLOSS",
        "PHY_LINK"
    };
    bit [31:0] m = '0;
    foreach (names[i]) m |= fval("INT_STATUS", names[i], 1);
    return m;
  endfunction

  // No link health event on either die; with all_errors no error event at all (INT_STATUS
  // error bits clear, ERR_FIRST not valid), else none of ERR_PHY_LINK only.
  task check_no_error(bit all_errors, string what);
    bit [31:0] st;
    bit [31:0] first;
    for (int unsigned d = 0; d < 2; d++) begin
      string die = (d == 0) ? "A" : "B";
      rd(d, "INT_STATUS", st);
      rd(d, "ERR_FIRST", first);
      rpt.check(
          fget("INT_STATUS", "PHY_LINK", st) == 0, $sformatf(
          "%s: die %s INT_STATUS 0x%08h with PHY_LINK set (ERR_FIRST 0x%08h)", what, die, st, first
          ));
      if (all_errors) begin
        rpt.check((st & err_bits()) == 0, $sformatf(
                  "%s: die %s INT_STATUS 0x%08h has error bits 0x%08h, expected none",
                  what,
                  die,
                  st,
                  st & err_bits()
                  ));
        rpt.check(fget("ERR_FIRST", "VALID", first) == 0, $sformatf(
                  "%s: die %s ERR_FIRST 0x%08h (code %0d), expected not valid as after the clear",
                  what,
                  die,
                  first,
                  fget(
                      "ERR_FIRST", "CODE", first
                  )
                  ));
      end else begin
        rpt.check(fget("ERR_FIRST", "VALID", first) == 0 || fget("ERR_FIRST", "CODE", first
                  ) != dnb_pkg::ERR_PHY_LINK, $sformatf(
                  "%s: die %s ERR_FIRST 0x%08h holds ERR_PHY_LINK", what, die, first));
        rpt.info($sformatf("%s: die %s INT_STATUS 0x%08h ERR_FIRST 0x%08h", what, die, st, first));
      end
    end
  endtask

  // STATUS of both dies shows the LTSM and LSM states and the link-up bit.
  task status_check(dnb_pkg::ltsm_state_e lt, dnb_pkg::lsm_state_e ls, bit up, string what);
    bit [31:0] st;
    for (int unsigned d = 0; d < 2; d++) begin
      int unsigned reads = 0;
      // The LSM follows the LTSM within a few cycles: poll (at most 200 reads).
      do begin
        rd(d, "STATUS", st);
        reads++;
      end while ((fget(
          "STATUS", "LTSM_STATE", st
      ) != lt || fget(
          "STATUS", "LSM_STATE", st
      ) != ls || fget(
          "STATUS", "LINK_UP", st
      ) != up) && reads < 200);
      rpt.check(fget("STATUS", "LTSM_STATE", st) == lt && fget("STATUS", "LSM_STATE", st
                ) == ls && fget("STATUS", "LINK_UP", st) == up, $sformatf(
                "%s: die %0d STATUS 0x%08h: LTSM %0d LSM %0d link up %0d, expected %s %s %0b",
                what,
                d,
                st,
                fget(
                    "STATUS", "LTSM_STATE", st
                ),
                fget(
                    "STATUS", "LSM_STATE", st
                ),
                fget(
                    "STATUS", "LINK_UP", st
                ),
                lt.name(),
                ls.name(),
                up
                ));
    end
  endtask

  // Waits until both LTSMs show state lt (at most max_cycles).
  task wait_both(dnb_pkg::ltsm_state_e lt, int unsigned max_cycles, string what);
    int unsigned waited = 0;
    while (!(env.probe[0].ltsm_state == lt && env.probe[1].ltsm_state == lt) &&
           waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.probe[0].ltsm_state == lt && env.probe[1].ltsm_state == lt, $sformatf(
              "%s: LTSMs %s / %s after %0d cycles, expected %s",
              what,
              env.probe[0].ltsm_state.name(),
              env.probe[1].ltsm_state.name(),
              waited,
              lt.name()
              ));
  endtask

  virtual task body();
    bit [31:0] v;
    int unsigned waited;
    string pm = l2 ? "L2" : "L1";
    set_backpressure(100, 0);
    reset_and_train();
    traffic(n_bursts / 4, {"before ", pm});
    // Idle link: every flit acknowledged, credits returned.
    wait_lclk(3000);
    for (int c = 0; c < 2; c++) lane_cfg[c].clk_needs_tx_en = 1'b1;
    for (int unsigned d = 0; d < 2; d++) begin
      wr(d, "INT_STATUS", 32'hFFFF_FFFF);
      wr(d, "ERR_CLR", fval("ERR_CLR", "CLEAR", 1));
      rd(d, "ERR_FIRST", v);
      rpt.check(fget("ERR_FIRST", "VALID", v) == 0, $sformatf(
                "die %0d ERR_FIRST 0x%08h valid after ERR_CLR on an idle link", d, v));
    end
    check_no_error(1, {"idle link before ", pm});
    wr(0, "CMD", l2 ? fval("CMD", "PM_L2", 1) : fval("CMD", "PM_L1", 1));
    rpt.info($sformatf("die A: CMD.PM_%s on the idle link", pm));
    wait_both(l2 ? dnb_pkg::LT_L2 : dnb_pkg::LT_L1, 100000, {pm, " entry"});
    // Both mainbands off; events of the entry have reached the registers.
    wait_lclk(2000);
    if (l2) begin
      status_check(dnb_pkg::LT_L2, dnb_pkg::LS_L2, 0, "in L2");
      check_no_error(0, "L2 entry");
      for (int d = 0; d < 2; d++) wr(d, "CMD", fval("CMD", "PM_EXIT", 1));
      wait_links_up(400000, "L2 exit", waited);
      rpt.info($sformatf("L2 exit: links up %0d cycles after PM_EXIT", waited));
    end else begin
      status_check(dnb_pkg::LT_L1, dnb_pkg::LS_L1, 1, "in L1");
      check_no_error(1, "L1 entry");
      // The exit is checked for link health events on its own.
      for (int unsigned d = 0; d < 2; d++) begin
        wr(d, "INT_STATUS", 32'hFFFF_FFFF);
        wr(d, "ERR_CLR", fval("ERR_CLR", "CLEAR", 1));
      end
      wr(1, "CMD", fval("CMD", "PM_EXIT", 1));
      rpt.info("die B: CMD.PM_EXIT");
    end
    wait_both(dnb_pkg::LT_ACTIVE, 200000, {pm, " exit"});
    wait_links_up(200000, {pm, " exit"}, waited);
    status_check(dnb_pkg::LT_ACTIVE, dnb_pkg::LS_ACTIVE, 1, {"after the ", pm, " exit"});
    // The exit retrains (MT_SPEEDIDLE .. LINKINIT): the first flits after it may meet a
    // partner not yet in ACTIVE (adapter section, retry engine: asymmetric exit from a
    // retrain) and give a CRC error, but no link health event.
    if (!l2) check_no_error(0, "after the L1 exit");
    traffic(n_bursts / 2, {"after ", pm});
  endtask
endclass
