// Per-cycle checks of both dies for the link state manager scenarios of the adapter hang
// tests (tb_lb_lsm_rules_test), from the adapter section (link state manager) and the
// registers section (CNT_FLIT_TX), sampled at every link clock edge with both resets released:
//  - the transmit path stays in reset until the partner's LM_ACTIVE_RSP of this bring-up has
//    arrived: until the die takes it from its sideband queue (since reset, or since the die
//    was last in LS_RESET, LS_L2 or LS_LINKERROR), it accepts no FDI item, sends no RDI chunk
//    and counts no flit sent (no CNT_FLIT_TX event);
//  - a die sends LM_PM_ACK or LM_PM_NAK only as the answer to an LM_PM_REQ it took from the
//    partner in LS_ACTIVE and has not answered yet (one answer per request); an unanswered
//    request is forgotten in LS_RETRAIN, LS_RESET and LS_LINKERROR (the entry is aborted).
// It also counts, per die, the cycles with link_up high before the partner's LM_ACTIVE_RSP
// (wait_up) and the cycles with an FDI item offered meanwhile (wait_offer), the CNT_FLIT_TX and
// CNT_REPLAY events from reset, and the cycles since the die last sent an RDI chunk or counted
// a flit (quiet).
class tb_lb_lsm_monitor;
  virtual tb_lb_side_if     vif        [2];
  dnb_dv_pkg::dnb_dv_report rpt;
  string                    name;
  bit                       rsp_in     [2];  // the partner's LM_ACTIVE_RSP taken, this bring-up
  int unsigned              owed       [2];  // LM_PM_REQ taken and not yet answered
  int unsigned              n_flit_tx  [2];  // CNT_FLIT_TX events since reset
  int unsigned              n_replay   [2];  // CNT_REPLAY events since reset
  int unsigned              n_pm_req_in[2];  // LM_PM_REQ taken in LS_ACTIVE
  int unsigned              n_answers  [2];  // LM_PM_ACK and LM_PM_NAK sent
  int unsigned              wait_up    [2];
  int unsigned              wait_offer [2];
  int unsigned              quiet      [2];  // cycles since the last RDI chunk or CNT_FLIT_TX
  int unsigned              n_bad      [2];  // violations found (reported once each kind)
  dnb_pkg::lsm_state_e      prev_st    [2];  // for the trace of state and RDI request changes
  dnb_pkg::rdi_req_e        prev_req   [2];

  function new(string n, virtual tb_lb_side_if v0, virtual tb_lb_side_if v1,
               dnb_dv_pkg::dnb_dv_report r);
    name = n;
    vif[0] = v0;
    vif[1] = v1;
    rpt = r;
    for (int d = 0; d < 2; d++) begin
      rsp_in[d] = 1'b0;
      owed[d] = 0;
      n_flit_tx[d] = 0;
      n_replay[d] = 0;
      n_pm_req_in[d] = 0;
      n_answers[d] = 0;
      wait_up[d] = 0;
      wait_offer[d] = 0;
      quiet[d] = 0;
      n_bad[d] = 0;
      prev_st[d] = dnb_pkg::LS_RESET;
      prev_req[d] = dnb_pkg::RDI_REQ_NOP;
    end
  endfunction

  function void fail(int d, string what);
    n_bad[d]++;
    if (n_bad[d] <= 4) rpt.error($sformatf("%s: die %0d: %s", name, d, what));
  endfunction

  // Trace lines (INFO) of each die's link state and RDI request changes.
  function void trace(int d, int unsigned cyc);
    if (vif[d].lsm_state != prev_st[d] || vif[d].rdi_state_req != prev_req[d]) begin
      rpt.info($sformatf(
               "%s: cycle %0d: die %0d in %s, RDI request %s, RDI %s",
               name,
               cyc,
               d,
               vif[d].lsm_state.name(),
               vif[d].rdi_state_req.name(),
               vif[d].rdi_state_sts.name()
               ));
    end
    prev_st[d]  = vif[d].lsm_state;
    prev_req[d] = vif[d].rdi_state_req;
  endfunction

  function void sample_die(int d, int unsigned cyc);
    bit took_rsp;
    bit flit_tx;
    took_rsp = vif[d].sb_rx_valid && vif[d].sb_rx_ready &&
        vif[d].sb_rx_msg.opcode == dnb_pkg::LM_ACTIVE_RSP;
    flit_tx = vif[d].adp_cnt[dnb_pkg::CNT_FLIT_TX];
    if (vif[d].lsm_state inside {dnb_pkg::LS_RESET, dnb_pkg::LS_L2, dnb_pkg::LS_LINKERROR}) begin
      rsp_in[d] = 1'b0;
    end
    if (!rsp_in[d]) begin
      if ((vif[d].tx_valid & vif[d].tx_ready) != '0) begin
        fail(d, $sformatf("FDI item accepted at cycle %0d before the partner's LM_ACTIVE_RSP", cyc
             ));
      end
      if (vif[d].rdi_tx_valid) begin
        fail(d, $sformatf("RDI chunk sent at cycle %0d before the partner's LM_ACTIVE_RSP", cyc));
      end
      if (flit_tx) begin
        fail(d, $sformatf(
             "flit counted sent (CNT_FLIT_TX) at cycle %0d %s",
             cyc,
             "before the partner's LM_ACTIVE_RSP"
             ));
      end
      if (vif[d].link_up === 1'b1) begin
        wait_up[d]++;
        if (vif[d].tx_valid != '0) wait_offer[d]++;
      end
    end
    if (took_rsp && vif[d].lsm_state inside {dnb_pkg::LS_PARAM, dnb_pkg::LS_ACTIVE,
                                             dnb_pkg::LS_RETRAIN, dnb_pkg::LS_L1}) begin
      rsp_in[d] = 1'b1;
    end
    if ((vif[d].rdi_tx_valid && vif[d].rdi_tx_ready) || flit_tx) quiet[d] = 0;
    else quiet[d]++;
    if (vif[d].adp_cnt[dnb_pkg::CNT_REPLAY]) n_replay[d]++;
    if (flit_tx) n_flit_tx[d]++;
    // PM answers.
    if (vif[d].lsm_state inside {dnb_pkg::LS_RETRAIN, dnb_pkg::LS_RESET, dnb_pkg::LS_LINKERROR})
    begin
      owed[d] = 0;
    end
    if (vif[d].sb_rx_valid && vif[d].sb_rx_ready && vif[d].lsm_state == dnb_pkg::LS_ACTIVE &&
        vif[d].sb_rx_msg.opcode == dnb_pkg::LM_PM_REQ) begin
      owed[d]++;
      n_pm_req_in[d]++;
    end
    if (vif[d].sb_tx_valid && vif[d].sb_tx_ready &&
        vif[d].sb_tx_msg.opcode inside {dnb_pkg::LM_PM_ACK, dnb_pkg::LM_PM_NAK}) begin
      n_answers[d]++;
      if (owed[d] == 0) begin
        fail(d, $sformatf(
             "%s sent at cycle %0d with no LM_PM_REQ of the partner to answer",
             vif[d].sb_tx_msg.opcode == dnb_pkg::LM_PM_ACK ? "LM_PM_ACK" : "LM_PM_NAK",
             cyc
             ));
      end else begin
        owed[d]--;
      end
    end
  endfunction

  function void sample (int unsigned cyc);
    if (!vif[0].rst_n || !vif[1].rst_n) return;
    for (int d = 0; d < 2; d++) begin
      trace(d, cyc);
      sample_die(d, cyc);
    end
  endfunction

  // Samples every link clock cycle, for ever.
  task run();
    int unsigned cyc;
    cyc = 0;
    forever begin
      @(posedge vif[0].clk);
      sample (cyc);
      cyc++;
    end
  endtask
endclass
