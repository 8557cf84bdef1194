// dnb_e2e_test_factory: creates the end-to-end test named by +test=<name> (part of
// dnb_env_pkg); null for an unknown name. Each test is a class of its own file.
class dnb_e2e_test_factory #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
);
  typedef dnb_e2e_test#(
      .IDW(IDW),
      .AW(AW),
      .DW(DW),
      .MIDW(MIDW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) test_t;

  static function test_t create(string name);
    case (name)
      "writes": begin
        dnb_e2e_writes_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "mixed": begin
        dnb_e2e_mixed_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "reset": begin
        dnb_e2e_reset_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "linkloss": begin
        dnb_e2e_linkloss_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "perf": begin
        dnb_e2e_perf_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "perf_rf": begin
        dnb_e2e_perf_rf_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "regs": begin
        dnb_e2e_regs_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "remote": begin
        dnb_e2e_remote_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "pm": begin
        dnb_e2e_pm_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "cut": begin
        dnb_e2e_cut_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "partner_reset": begin
        dnb_e2e_partner_reset_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "retrain_reset": begin
        dnb_e2e_retrain_reset_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "skew": begin
        dnb_e2e_skew_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "biterr": begin
        dnb_e2e_biterr_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "lanes": begin
        dnb_e2e_lanes_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "dead_lane": begin
        dnb_e2e_dead_lane_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "reversal": begin
        dnb_e2e_reversal_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "relock": begin
        dnb_e2e_relock_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "pm_busy": begin
        dnb_e2e_pm_busy_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "irq": begin
        dnb_e2e_irq_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "counters": begin
        dnb_e2e_counters_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "degrade": begin
        dnb_e2e_degrade_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "raw_retrain": begin
        dnb_e2e_raw_retrain_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "repair_latency": begin
        dnb_e2e_repair_latency_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "domain_reset": begin
        dnb_e2e_domain_reset_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "irq_train_fail": begin
        dnb_e2e_irq_train_fail_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "lane_counters": begin
        dnb_e2e_lane_counters_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "retrain_count": begin
        dnb_e2e_retrain_count_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "r_after_b", "b_after_r", "ar_after_w": begin
        dnb_e2e_ready_dep_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new(name);
        return t;
      end
      "excl": begin
        dnb_e2e_excl_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "starve": begin
        dnb_e2e_starve_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "soc": begin
        dnb_e2e_soc_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "campaign": begin
        dnb_e2e_campaign_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "clk_repair": begin
        dnb_e2e_clk_repair_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "skew_over": begin
        dnb_e2e_skew_over_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "seq": begin
        dnb_e2e_seq_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "knobs": begin
        dnb_e2e_knobs_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "raw_retrain_str": begin
        dnb_e2e_raw_retrain_str_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "retrain_replay": begin
        dnb_e2e_retrain_replay_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "replay_timer": begin
        dnb_e2e_replay_timer_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "raw_l1": begin
        dnb_e2e_raw_l1_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "flit_rx_good": begin
        dnb_e2e_flit_rx_good_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "axi_reset_aw", "axi_reset_stream", "axi_reset_r": begin
        string mode = name.substr(10, name.len() - 1);  // after "axi_reset_"
        dnb_e2e_axi_reset_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new(mode);
        return t;
      end
      "axi_reset_early": begin
        dnb_e2e_axi_reset_early_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "outstanding": begin
        dnb_e2e_outstanding_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "spares_reset": begin
        dnb_e2e_spares_reset_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "half_retrain": begin
        dnb_e2e_half_retrain_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "idle_exit": begin
        dnb_e2e_idle_exit_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "word_gap": begin
        dnb_e2e_word_gap_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      "pm_phy_link": begin
        dnb_e2e_pm_phy_link_test #(IDW, AW, DW, MIDW, DESTW, USERW) t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
