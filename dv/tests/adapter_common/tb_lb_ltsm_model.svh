// Model of the RDI state side of both dies in the adapter loopback test (normally each die's
// link training state machine), from the link training section and the RDI rules of the
// interfaces section: after reset each die reports RDI_RESET, then RDI_TRAINING, then
// RDI_ACTIVE at its own time (train_cycles[s], so one die's link-management messages can
// arrive while the partner's adapter is still in reset), with the trained rate and full width.
// In ACTIVE, the adapter's RDI_REQ_RETRAIN (or retrain(), the PHY leaving ACTIVE by itself)
// takes both dies to RDI_RETRAIN for retrain_cycles (the partner follows through the sideband
// RETRAIN exchange), the channels lose the chunks in flight, then both return to RDI_ACTIVE.
// RDI_REQ_NOP and RDI_REQ_ACTIVE are the only other requests expected; L1, L2 and RESET
// requests are errors in this test (no power management is requested), except that with
// reset_ok a RESET request takes that die's RDI back to RDI_RESET and through training again
// (a link error), and rate1_off lowers the rate die 1 reports (a fault: both PHYs of a pair
// train to one rate).
class tb_lb_ltsm_model;
  virtual tb_lb_side_if     vif            [2];
  tb_lb_rdi_channel         ch             [2];
  dnb_dv_pkg::dnb_dv_report rpt;
  string                    name;
  int unsigned              rate;
  int unsigned              train_cycles   [2];
  int unsigned              retrain_cycles;
  dnb_pkg::rdi_state_e      st             [2];
  int unsigned              timer          [2];
  int unsigned              retrain_end    [2];
  int unsigned              n_retrain;
  int unsigned              n_retrain_req  [2];
  bit                       req_seen       [2];
  bit                       reset_ok;
  int unsigned              rate1_off;
  int unsigned              n_reset_req    [2];

  function new(string n, virtual tb_lb_side_if v0, virtual tb_lb_side_if v1, tb_lb_rdi_channel c0,
               tb_lb_rdi_channel c1, dnb_dv_pkg::dnb_dv_report r, int unsigned rt);
    name = n;
    vif[0] = v0;
    vif[1] = v1;
    ch[0] = c0;
    ch[1] = c1;
    rpt = r;
    rate = rt;
    train_cycles[0] = 40;
    train_cycles[1] = 300;
    retrain_cycles = 80;
    n_retrain = 0;
    reset_ok = 1'b0;
    rate1_off = 0;
    n_reset_req[0] = 0;
    n_reset_req[1] = 0;
    reset();
  endfunction

  function void reset();
    for (int s = 0; s < 2; s++) begin
      st[s] = dnb_pkg::RDI_RESET;
      timer[s] = 0;
      n_retrain_req[s] = 0;
      req_seen[s] = 1'b0;
    end
  endfunction

  // Both dies retrain (the PHY of die s left ACTIVE by itself, or its adapter asked).
  function void retrain(int s);
    n_retrain++;
    rpt.info($sformatf("%s: retrain %0d started by die %0d", name, n_retrain, s));
    for (int k = 0; k < 2; k++) begin
      st[k] = dnb_pkg::RDI_RETRAIN;
      timer[k] = 0;
      retrain_end[k] = retrain_cycles + 7 * k;
      ch[k].flush();
      // Status and ready change together from the next cycle on, also when a test calls this
      // after the environment drove the cycle: no chunk is taken after the flush.
      vif[k].rdi_state_sts <= dnb_pkg::RDI_RETRAIN;
      ch[k].tx_vif.rdi_tx_ready <= 1'b0;
    end
  endfunction

  function void sample ();
    dnb_pkg::rdi_req_e rq;
    for (int s = 0; s < 2; s++) begin
      rq = vif[s].rdi_state_req;
      if (reset_ok && rq == dnb_pkg::RDI_REQ_RESET) begin
        if (st[s] != dnb_pkg::RDI_RESET) begin
          n_reset_req[s]++;
          st[s] = dnb_pkg::RDI_RESET;
          timer[s] = 0;
          ch[s].flush();
        end
      end else if (!(rq inside {dnb_pkg::RDI_REQ_NOP, dnb_pkg::RDI_REQ_ACTIVE,
                                dnb_pkg::RDI_REQ_RETRAIN})) begin
        rpt.error($sformatf(
                  "%s: die %0d requested %s, not expected in this test", name, s, rq.name()));
      end
      // A request is a level held until the status answers; a new one starts after it fell.
      if (rq != dnb_pkg::RDI_REQ_RETRAIN) req_seen[s] = 1'b0;
      if (rq == dnb_pkg::RDI_REQ_RETRAIN && !req_seen[s] && st[s] == dnb_pkg::RDI_ACTIVE) begin
        req_seen[s] = 1'b1;
        n_retrain_req[s]++;
        retrain(s);
      end
    end
    for (int s = 0; s < 2; s++) begin
      timer[s]++;
      case (st[s])
        dnb_pkg::RDI_RESET: if (timer[s] >= train_cycles[s] / 2) st[s] = dnb_pkg::RDI_TRAINING;
        dnb_pkg::RDI_TRAINING: if (timer[s] >= train_cycles[s]) st[s] = dnb_pkg::RDI_ACTIVE;
        dnb_pkg::RDI_RETRAIN: if (timer[s] >= retrain_end[s]) st[s] = dnb_pkg::RDI_ACTIVE;
        default: ;
      endcase
    end
  endfunction

  function void drive(int unsigned cyc);
    for (int s = 0; s < 2; s++) begin
      vif[s].rdi_state_sts <= st[s];
      vif[s].rdi_rate <= 2'((s == 1) ? rate - rate1_off : rate);
      vif[s].rdi_half_width <= 1'b0;
      ch[s].drive_ready(cyc, st[s] == dnb_pkg::RDI_ACTIVE);
    end
  endfunction
endclass
