// dnb_e2e_cov: covergroups of the end-to-end environment (part of dnb_env_pkg), the test
// plan's cover points, each bin named and each a value the design can take: LTSM and LSM
// states visited, the state changes of the LTSM's and LSM's resting states (entries and exits
// of L1, L2, RETRAIN and TRAINERROR), flit format in ACTIVE, replays in a row without ack
// progress (single, repeated, escalation at REPLAY_MAX), CRC errors, transmit credit levels
// per class (empty, below a quarter, below three quarters, below the pool, the whole pool),
// trained rate (each rate of the configuration's ladder), width, reversal, lanes repaired.
// sample() runs once per link clock on one die's probe. Verilator reports the bins in its
// coverage data file (--coverage-user), not through get_coverage(); make coverage reads them
// there and checks the list of points the test plan names (dv/coverage/cover_points.txt).
class dnb_e2e_cov;
  typedef virtual dnb_e2e_probe_if probe_t;
  typedef dnb_pkg::ltsm_state_e ltsm_state_e;
  typedef dnb_pkg::lsm_state_e lsm_state_e;

  probe_t            probe;
  int unsigned       replays_in_row;
  int unsigned       credit_level                                                       [3];
  bit                in_active;
  logic        [7:0] retry_used_q;  // retry buffer use one cycle earlier (ack progress)
  ltsm_state_e       ltsm_q;  // LTSM state one link cycle earlier
  lsm_state_e        lsm_q;  // LSM state one link cycle earlier
  logic        [9:0] ltsm_arc;  // {state before, state after} of an LTSM change
  logic        [5:0] lsm_arc;  // {state before, state after} of an LSM change

  covergroup cg_ltsm;
    cp_state: coverpoint probe.ltsm_state {
      bins reset = {dnb_pkg::LT_RESET};
      bins sbinit = {dnb_pkg::LT_SBINIT};
      bins mb_param = {dnb_pkg::LT_MB_PARAM};
      bins mb_cal = {dnb_pkg::LT_MB_CAL};
      bins mb_repairclk = {dnb_pkg::LT_MB_REPAIRCLK};
      bins mb_repairval = {dnb_pkg::LT_MB_REPAIRVAL};
      bins mb_reversal = {dnb_pkg::LT_MB_REVERSAL};
      bins mb_repairmb = {dnb_pkg::LT_MB_REPAIRMB};
      bins mt_speedidle = {dnb_pkg::LT_MT_SPEEDIDLE};
      bins mt_deskew = {dnb_pkg::LT_MT_DESKEW};
      bins mt_datatrain = {dnb_pkg::LT_MT_DATATRAIN};
      bins mt_linkspeed = {dnb_pkg::LT_MT_LINKSPEED};
      bins mt_repair = {dnb_pkg::LT_MT_REPAIR};
      bins linkinit = {dnb_pkg::LT_LINKINIT};
      bins active = {dnb_pkg::LT_ACTIVE};
      bins retrain = {dnb_pkg::LT_RETRAIN};
      bins l1 = {dnb_pkg::LT_L1};
      bins l2 = {dnb_pkg::LT_L2};
      bins trainerror = {dnb_pkg::LT_TRAINERROR};
    }
  endgroup

  // LTSM state changes out of and into the resting states (the next-state table of the link
  // training section): sampled on a change only.
  covergroup cg_ltsm_arc;
    cp_arc: coverpoint ltsm_arc {
      bins active_retrain = {{5'(dnb_pkg::LT_ACTIVE), 5'(dnb_pkg::LT_RETRAIN)}};
      bins active_l1 = {{5'(dnb_pkg::LT_ACTIVE), 5'(dnb_pkg::LT_L1)}};
      bins active_l2 = {{5'(dnb_pkg::LT_ACTIVE), 5'(dnb_pkg::LT_L2)}};
      bins active_reset = {{5'(dnb_pkg::LT_ACTIVE), 5'(dnb_pkg::LT_RESET)}};
      bins retrain_speedidle = {{5'(dnb_pkg::LT_RETRAIN), 5'(dnb_pkg::LT_MT_SPEEDIDLE)}};
      bins l1_retrain = {{5'(dnb_pkg::LT_L1), 5'(dnb_pkg::LT_RETRAIN)}};
      bins l1_speedidle = {{5'(dnb_pkg::LT_L1), 5'(dnb_pkg::LT_MT_SPEEDIDLE)}};
      bins l1_reset = {{5'(dnb_pkg::LT_L1), 5'(dnb_pkg::LT_RESET)}};
      bins l2_reset = {{5'(dnb_pkg::LT_L2), 5'(dnb_pkg::LT_RESET)}};
      bins linkspeed_repair = {{5'(dnb_pkg::LT_MT_LINKSPEED), 5'(dnb_pkg::LT_MT_REPAIR)}};
      bins linkspeed_down = {{5'(dnb_pkg::LT_MT_LINKSPEED), 5'(dnb_pkg::LT_MT_SPEEDIDLE)}};
      bins linkspeed_fail = {{5'(dnb_pkg::LT_MT_LINKSPEED), 5'(dnb_pkg::LT_TRAINERROR)}};
      bins trainerror_reset = {{5'(dnb_pkg::LT_TRAINERROR), 5'(dnb_pkg::LT_RESET)}};
    }
  endgroup

  covergroup cg_lsm;
    cp_state: coverpoint probe.lsm_state {
      bins reset = {dnb_pkg::LS_RESET};
      bins param = {dnb_pkg::LS_PARAM};
      bins active = {dnb_pkg::LS_ACTIVE};
      bins l1 = {dnb_pkg::LS_L1};
      bins l2 = {dnb_pkg::LS_L2};
      bins retrain = {dnb_pkg::LS_RETRAIN};
      bins linkerror = {dnb_pkg::LS_LINKERROR};
    }
  endgroup

  // LSM state changes of the link states section: PM entries and exits, retrain, link error.
  covergroup cg_lsm_arc;
    cp_arc: coverpoint lsm_arc {
      bins active_l1 = {{3'(dnb_pkg::LS_ACTIVE), 3'(dnb_pkg::LS_L1)}};
      bins active_l2 = {{3'(dnb_pkg::LS_ACTIVE), 3'(dnb_pkg::LS_L2)}};
      bins active_retrain = {{3'(dnb_pkg::LS_ACTIVE), 3'(dnb_pkg::LS_RETRAIN)}};
      bins active_linkerror = {{3'(dnb_pkg::LS_ACTIVE), 3'(dnb_pkg::LS_LINKERROR)}};
      bins l1_retrain = {{3'(dnb_pkg::LS_L1), 3'(dnb_pkg::LS_RETRAIN)}};
      bins l2_reset = {{3'(dnb_pkg::LS_L2), 3'(dnb_pkg::LS_RESET)}};
      bins retrain_active = {{3'(dnb_pkg::LS_RETRAIN), 3'(dnb_pkg::LS_ACTIVE)}};
      bins retrain_param = {{3'(dnb_pkg::LS_RETRAIN), 3'(dnb_pkg::LS_PARAM)}};
      bins linkerror_reset = {{3'(dnb_pkg::LS_LINKERROR), 3'(dnb_pkg::LS_RESET)}};
    }
  endgroup

  covergroup cg_link;
    cp_fmt: coverpoint probe.fmt {
      bins raw = {dnb_pkg::FMT_RAW}; bins f68 = {dnb_pkg::FMT_68}; bins f256 = {dnb_pkg::FMT_256};
    }
    cp_width: coverpoint probe.half_width {bins full = {1'b0}; bins half = {1'b1};}
    cp_reversed: coverpoint probe.reversed {bins straight = {1'b0}; bins reversed = {1'b1};}
    cp_repaired: coverpoint probe.lanes_failed {
      bins none = {0}; bins one = {1}; bins more = {[2 : 255]};
    }
  endgroup

  // Trained rate: one covergroup per ladder length, only the configuration's is created
  // (index 0 is 2 GT/s, 1 is 4 GT/s, 2 is 8 GT/s).
  covergroup cg_rate_2;
    cp_rate: coverpoint probe.rate {bins gt2 = {2'd0}; bins gt4 = {2'd1};}
  endgroup

  covergroup cg_rate_3;
    cp_rate: coverpoint probe.rate {bins gt2 = {2'd0}; bins gt4 = {2'd1}; bins gt8 = {2'd2};}
  endgroup

  covergroup cg_replay;
    cp_replays: coverpoint replays_in_row {
      bins single = {1}; bins repeated = {[2 : 3]}; bins escalation = {[4 : 15]};
    }
  endgroup

  covergroup cg_crc;
    cp_crc_err: coverpoint probe.crc_err {bins seen = {1};}
  endgroup

  covergroup cg_credit;
    cp_req: coverpoint credit_level[0] {
      bins empty = {0}; bins low = {1}; bins mid = {2}; bins high = {3}; bins full = {4};
    }
    cp_rsp: coverpoint credit_level[1] {
      bins empty = {0}; bins low = {1}; bins mid = {2}; bins high = {3}; bins full = {4};
    }
    cp_str: coverpoint credit_level[2] {
      bins empty = {0}; bins low = {1}; bins mid = {2}; bins high = {3}; bins full = {4};
    }
  endgroup

  function new(probe_t p, int unsigned max_rate);
    probe = p;
    replays_in_row = 0;
    in_active = 0;
    retry_used_q = '0;
    ltsm_q = dnb_pkg::LT_RESET;
    lsm_q = dnb_pkg::LS_RESET;
    ltsm_arc = '0;
    lsm_arc = '0;
    cg_ltsm = new();
    cg_ltsm_arc = new();
    cg_lsm = new();
    cg_lsm_arc = new();
    cg_link = new();
    if (max_rate >= 2) cg_rate_3 = new();
    else cg_rate_2 = new();
    cg_replay = new();
    cg_crc = new();
    cg_credit = new();
  endfunction

  // 0 empty, 1 below a quarter of the pool, 2 below three quarters, 3 below the pool, 4 full.
  function int unsigned level(logic [11:0] held);
    if (held == 0) return 0;
    if (held < probe.credit_pool / 4) return 1;
    if (held < (probe.credit_pool / 4) * 3) return 2;
    if (held < probe.credit_pool) return 3;
    return 4;
  endfunction

  // State changes: the arc covergroups see only the cycles where the state moved.
  function void sample_arcs();
    if (probe.ltsm_state != ltsm_q) begin
      ltsm_arc = {5'(ltsm_q), 5'(probe.ltsm_state)};
      cg_ltsm_arc.sample();
    end
    if (probe.lsm_state != lsm_q) begin
      lsm_arc = {3'(lsm_q), 3'(probe.lsm_state)};
      cg_lsm_arc.sample();
    end
    ltsm_q = probe.ltsm_state;
    lsm_q  = probe.lsm_state;
  endfunction

  function void sample ();
    cg_ltsm.sample();
    cg_lsm.sample();
    sample_arcs();
    if (probe.lsm_state == dnb_pkg::LS_ACTIVE && !in_active) begin
      cg_link.sample();
      if (cg_rate_3 != null) cg_rate_3.sample();
      if (cg_rate_2 != null) cg_rate_2.sample();
    end
    in_active = (probe.lsm_state == dnb_pkg::LS_ACTIVE);
    // Ack progress (the retry buffer shrank) or a new link ends a row of replays.
    if (probe.retry_used < retry_used_q || probe.lsm_state == dnb_pkg::LS_RESET) begin
      replays_in_row = 0;
    end
    retry_used_q = probe.retry_used;
    if (probe.replay) begin
      replays_in_row++;
      cg_replay.sample();
    end
    if (probe.crc_err) cg_crc.sample();
    if (probe.link_up) begin
      for (int c = 0; c < 3; c++) credit_level[c] = level(probe.credits[c]);
      cg_credit.sample();
    end
  endfunction
endclass
