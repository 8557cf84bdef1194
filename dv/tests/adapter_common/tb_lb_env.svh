// Environment of the adapter loopback test: two dies (0 and 1), each with an FDI transmit model
// (tb_lb_fdi_driver) and receive model (tb_lb_fdi_receiver), one scoreboard per direction, an
// RDI channel per direction (tb_lb_rdi_channel), a sideband loopback per direction
// (tb_lb_sb_link) and the RDI state model of both dies (tb_lb_ltsm_model). step() runs one
// clock cycle: every component samples the cycle that just ended, then drives the next one
// (nonblocking). It also counts the adapters' event pulses (and the replays counted while the
// link state is LS_RETRAIN) and checks that link_up, once up, never falls (a retrain in a CRC
// format keeps link_up high), unless allow_drop is set (a retrain in Raw format): then a fall
// of die d's link_up ends, in the scoreboard of the direction towards d, every slot still
// outstanding (none of them may arrive later), lets those outstanding from d go missing, and
// empties die d's receive model. Each die's
// pool (CREDIT_SLOTS) may differ: a die's transmit model counts from its partner's pool.
class tb_lb_env;
  virtual tb_lb_side_if vif[2];
  dnb_dv_pkg::dnb_dv_report rpt;
  tb_lb_scoreboard sb[2];  // sb[d]: die d to die 1-d
  tb_lb_fdi_driver drv[2];
  tb_lb_fdi_receiver rcv[2];
  tb_lb_rdi_channel ch[2];  // ch[d]: die d to die 1-d
  tb_lb_sb_link sbl[2];  // sbl[d]: die d to die 1-d
  tb_lb_ltsm_model ltsm;
  tb_lb_cred_latency clat[2];  // clat[d]: die d's released counts to die 1-d
  int unsigned cyc;
  int unsigned pool[2];
  bit allow_drop;
  bit was_up[2];
  int unsigned n_link_up[2];
  int unsigned n_link_down[2];
  int unsigned n_replay_in_retrain[2];
  int unsigned n_cnt[2][dnb_pkg::NUM_CNT];
  int unsigned n_err[2][dnb_pkg::NUM_ERR];

  function new(string name, virtual tb_lb_side_if v0, virtual tb_lb_side_if v1,
               int unsigned beat_slots, int unsigned pool0, int unsigned pool1, int unsigned fslots,
               int unsigned chunk_bits, int unsigned rate, int unsigned chan_delay,
               int unsigned sb_delay);
    vif[0] = v0;
    vif[1] = v1;
    rpt = new(name);
    cyc = 0;
    pool[0] = pool0;
    pool[1] = pool1;
    allow_drop = 1'b0;
    for (int d = 0; d < 2; d++) begin
      sb[d] = new($sformatf("%s %0d->%0d", name, d, 1 - d), rpt);
      ch[d] = new(
          $sformatf(
              "%s rdi %0d->%0d", name, d, 1 - d
          ),
          vif[d],
          vif[1-d],
          rpt,
          chunk_bits,
          chan_delay
      );
      sbl[d] =
          new($sformatf("%s sideband %0d->%0d", name, d, 1 - d), vif[d], vif[1-d], rpt, sb_delay);
      was_up[d] = 1'b0;
      n_link_up[d] = 0;
      n_link_down[d] = 0;
      n_replay_in_retrain[d] = 0;
      for (int i = 0; i < int'(dnb_pkg::NUM_CNT); i++) n_cnt[d][i] = 0;
      for (int i = 0; i < int'(dnb_pkg::NUM_ERR); i++) n_err[d][i] = 0;
    end
    for (int d = 0; d < 2; d++) begin
      drv[d] =
          new($sformatf("%s fdi tx%0d", name, d), vif[d], sb[d], rpt, d, beat_slots, pool[1-d]);
      rcv[d] = new($sformatf("%s fdi rx%0d", name, d), vif[d], sb[1-d], rpt, pool[d], fslots);
      clat[d] = new(vif[d], vif[1-d]);
    end
    ltsm = new($sformatf("%s ltsm", name), vif[0], vif[1], ch[0], ch[1], rpt, rate);
  endfunction

  function void step_reset();
    for (int d = 0; d < 2; d++) begin
      vif[d].tx_valid <= '0;
      vif[d].cred_released <= '0;
      vif[d].rdi_rx_valid <= 1'b0;
      vif[d].rdi_tx_ready <= 1'b0;
      vif[d].rdi_state_sts <= dnb_pkg::RDI_RESET;
      vif[d].rdi_rate <= '0;
      vif[d].rdi_half_width <= 1'b0;
      vif[d].sb_tx_ready <= 1'b0;
      vif[d].sb_rx_valid <= 1'b0;
      drv[d].link_reset();
      rcv[d].link_reset();
    end
    ltsm.reset();
    cyc++;
  endfunction

  function void step();
    if (!vif[0].rst_n || !vif[1].rst_n) begin
      step_reset();
      return;
    end
    for (int d = 0; d < 2; d++) begin
      if (was_up[d] && !allow_drop) begin
        rpt.check(vif[d].link_up === 1'b1, $sformatf("die %0d: link_up fell at cycle %0d", d, cyc));
      end
      if (was_up[d] && vif[d].link_up !== 1'b1) begin
        n_link_down[d]++;
        rpt.info($sformatf("die %0d: link_up fell at cycle %0d", d, cyc));
        sb[1-d].link_drop();
        sb[d].sender_drop();
        rcv[d].link_reset();
      end
      if (vif[d].link_up === 1'b1 && !was_up[d]) n_link_up[d]++;
      was_up[d] = (vif[d].link_up === 1'b1);
      if (vif[d].adp_cnt[dnb_pkg::CNT_REPLAY] && vif[d].lsm_state == dnb_pkg::LS_RETRAIN) begin
        n_replay_in_retrain[d]++;
      end
      clat[d].sample(cyc);
      for (int i = 0; i < int'(dnb_pkg::NUM_CNT); i++) if (vif[d].adp_cnt[i]) n_cnt[d][i]++;
      for (int i = 0; i < int'(dnb_pkg::NUM_ERR); i++) if (vif[d].adp_err[i]) n_err[d][i]++;
      rcv[d].sample(cyc);
      drv[d].sample(cyc);
      ch[d].sample(cyc);
      sbl[d].sample(cyc);
    end
    ltsm.sample();
    for (int d = 0; d < 2; d++) begin
      drv[d].drive();
      rcv[d].drive();
      ch[d].drive(cyc);
      sbl[d].drive(cyc);
    end
    ltsm.drive(cyc);
    cyc++;
  endfunction

  // Nothing outstanding anywhere: no offer, no slot or chunk in flight, every receive buffer
  // freed and every credit returned.
  function bit drained();
    for (int d = 0; d < 2; d++) begin
      if (drv[d].busy() || sb[d].outstanding() != 0 || !ch[d].empty()) return 1'b0;
      if (!rcv[d].empty() || !drv[d].credits_full()) return 1'b0;
      if (vif[d].adp_retry_used != 0) return 1'b0;
    end
    return 1'b1;
  endfunction
endclass
