// dnb_e2e_cov: covergroups of the end-to-end environment (part of dnb_env_pkg), the test
// plan's cover points: LTSM states visited, adapter states, flit format in ACTIVE, replays in a
// row without ack progress (single, repeated, escalation at REPLAY_MAX, 4 at reset), CRC
// errors, transmit credit levels per class (empty, below a quarter, a quarter to three
// quarters, above three quarters, the whole pool), trained rate (each rate of the
// configuration's ladder), width, reversal, lanes repaired. sample() runs once per link clock on
// one die's probe. Every bin is reached by some test of the top-level folders (top_e2e_*,
// top_regs_rf, top_faults_rf); Verilator reports the bins in its coverage data file
// (--coverage-user), not through get_coverage(), and the suite does not collect them yet.
class dnb_e2e_cov;
  typedef virtual dnb_e2e_probe_if probe_t;

  probe_t            probe;
  int unsigned       replays_in_row;
  int unsigned       credit_level                                                       [3];
  bit                in_active;
  logic        [7:0] retry_used_q;  // retry buffer use one cycle earlier (ack progress)

  covergroup cg_ltsm;
    cp_state: coverpoint probe.ltsm_state;
  endgroup

  covergroup cg_lsm;
    cp_state: coverpoint probe.lsm_state;
  endgroup

  covergroup cg_link;
    cp_fmt: coverpoint probe.fmt {
      bins raw = {dnb_pkg::FMT_RAW}; bins f68 = {dnb_pkg::FMT_68}; bins f256 = {dnb_pkg::FMT_256};
    }
    cp_width: coverpoint probe.half_width;
    cp_reversed: coverpoint probe.reversed;
    cp_repaired: coverpoint probe.lanes_failed {
      bins none = {0}; bins one = {1}; bins more = {[2 : 255]};
    }
  endgroup

  // Trained rate: one covergroup per ladder length, only the configuration's is created.
  covergroup cg_rate_2;
    cp_rate: coverpoint probe.rate {bins r[] = {[0 : 1]};}
  endgroup

  covergroup cg_rate_3;
    cp_rate: coverpoint probe.rate {bins r[] = {[0 : 2]};}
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
    cg_ltsm = new();
    cg_lsm = new();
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

  function void sample ();
    cg_ltsm.sample();
    cg_lsm.sample();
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
