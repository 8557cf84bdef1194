// RDI state model of both dies for the adapter hang tests (tb_lb_hang_test): the model of
// tb_lb_ltsm_model (training, retrain on RDI_REQ_RETRAIN or retrain()) with the power states of
// the RDI rules (interfaces section) added: RDI_REQ_L1 or RDI_REQ_L2 of a die in RDI_ACTIVE
// takes that die's RDI to RDI_L1 or RDI_L2 after pm_cycles (the channel takes no chunk
// meanwhile); RDI_REQ_ACTIVE of a die in RDI_L1 takes both dies through RDI_RETRAIN back to
// RDI_ACTIVE (the partner's PHY leaves RDI_L1 with it); RDI_REQ_RESET of a die in RDI_L2 (or,
// with reset_ok, in any state) takes that die to RDI_RESET and through training again. A power
// request while the die is not in RDI_ACTIVE (or RDI_L1 for the exit) is counted in n_bad_req
// and is an error; requests are counted per die (n_l1_req, n_l2_req, first_req). With
// pm_both set, the PHYs enter L1 or L2 only when both dies ask for it (the LTSM's entry
// exchange, link training section): a die's request completes pm_cycles after both dies hold
// a request for the same state, and a die that stops requesting (RDI_REQ_RETRAIN: both
// retrain) withdraws its request.
class tb_lb_pm_ltsm_model extends tb_lb_ltsm_model;
  int unsigned         pm_cycles;
  bit                  pm_both;
  int unsigned         both_timer;
  int unsigned         n_l1_req   [2];
  int unsigned         n_l2_req   [2];
  int unsigned         n_bad_req  [2];
  dnb_pkg::rdi_req_e   first_req  [2];  // first L1 or L2 request since clear_pm()
  int unsigned         pm_timer   [2];
  dnb_pkg::rdi_state_e pm_target  [2];
  bit                  pm_pending [2];
  dnb_pkg::rdi_req_e   prev_rq    [2];

  function new(string n, virtual tb_lb_side_if v0, virtual tb_lb_side_if v1, tb_lb_rdi_channel c0,
               tb_lb_rdi_channel c1, dnb_dv_pkg::dnb_dv_report r, int unsigned rt);
    super.new(n, v0, v1, c0, c1, r, rt);
    pm_cycles = 6;
    pm_both = 1'b0;
    both_timer = 0;
    for (int s = 0; s < 2; s++) begin
      n_bad_req[s] = 0;
      prev_rq[s]   = dnb_pkg::RDI_REQ_NOP;
    end
    clear_pm();
  endfunction

  function void clear_pm();
    for (int s = 0; s < 2; s++) begin
      n_l1_req[s]   = 0;
      n_l2_req[s]   = 0;
      first_req[s]  = dnb_pkg::RDI_REQ_NOP;
      pm_pending[s] = 1'b0;
    end
  endfunction

  // One die's request of this cycle; a request is a level, acted on once when it rises.
  function void pm_request(int s, dnb_pkg::rdi_req_e rq);
    bit rise;
    rise = (rq != prev_rq[s]);
    prev_rq[s] = rq;
    if (!rise) return;
    case (rq)
      dnb_pkg::RDI_REQ_L1, dnb_pkg::RDI_REQ_L2: begin
        if (rq == dnb_pkg::RDI_REQ_L1) n_l1_req[s]++;
        else n_l2_req[s]++;
        if (first_req[s] == dnb_pkg::RDI_REQ_NOP) first_req[s] = rq;
        if (st[s] == dnb_pkg::RDI_ACTIVE) begin
          pm_pending[s] = 1'b1;
          pm_timer[s]   = 0;
          pm_target[s]  = (rq == dnb_pkg::RDI_REQ_L1) ? dnb_pkg::RDI_L1 : dnb_pkg::RDI_L2;
        end else begin
          n_bad_req[s]++;
          rpt.error($sformatf("%s: die %0d requested %s in %s", name, s, rq.name(), st[s].name()));
        end
      end
      dnb_pkg::RDI_REQ_ACTIVE: begin
        if (st[s] == dnb_pkg::RDI_L1) begin
          rpt.info($sformatf("%s: die %0d leaves L1", name, s));
          for (int k = 0; k < 2; k++) begin
            st[k] = dnb_pkg::RDI_RETRAIN;
            timer[k] = 0;
            retrain_end[k] = retrain_cycles + 7 * k;
            ch[k].flush();
          end
        end
      end
      dnb_pkg::RDI_REQ_RESET: begin
        if (st[s] == dnb_pkg::RDI_L2 || reset_ok) begin
          n_reset_req[s]++;
          st[s] = dnb_pkg::RDI_RESET;
          timer[s] = 0;
          ch[s].flush();
        end
      end
      dnb_pkg::RDI_REQ_RETRAIN: begin
        if (st[s] == dnb_pkg::RDI_ACTIVE) begin
          n_retrain_req[s]++;
          retrain(s);
        end
      end
      dnb_pkg::RDI_REQ_NOP: ;
      default: begin
        rpt.error($sformatf("%s: die %0d requested %s, not expected", name, s, rq.name()));
      end
    endcase
  endfunction

  function void sample_pm();
    for (int s = 0; s < 2; s++) pm_request(s, vif[s].rdi_state_req);
    if (pm_both) begin
      for (int s = 0; s < 2; s++) begin
        if (pm_pending[s] && vif[s].rdi_state_req != ((pm_target[s] == dnb_pkg::RDI_L1) ?
            dnb_pkg::RDI_REQ_L1 : dnb_pkg::RDI_REQ_L2)) begin
          pm_pending[s] = 1'b0;
        end
      end
      // Neither die's entry runs on alone: both enter together, pm_cycles after both ask.
      if (pm_pending[0] && pm_pending[1] && pm_target[0] == pm_target[1]) begin
        both_timer++;
        if (both_timer >= pm_cycles) begin
          for (int s = 0; s < 2; s++) begin
            pm_pending[s] = 1'b0;
            if (st[s] == dnb_pkg::RDI_ACTIVE) st[s] = pm_target[s];
          end
        end
      end else begin
        both_timer = 0;
      end
    end
    for (int s = 0; s < 2; s++) begin
      timer[s]++;
      if (pm_pending[s] && !pm_both) begin
        pm_timer[s]++;
        if (pm_timer[s] >= pm_cycles) begin
          pm_pending[s] = 1'b0;
          if (st[s] == dnb_pkg::RDI_ACTIVE) st[s] = pm_target[s];
        end
      end
      case (st[s])
        dnb_pkg::RDI_RESET: if (timer[s] >= train_cycles[s] / 2) st[s] = dnb_pkg::RDI_TRAINING;
        dnb_pkg::RDI_TRAINING: if (timer[s] >= train_cycles[s]) st[s] = dnb_pkg::RDI_ACTIVE;
        dnb_pkg::RDI_RETRAIN: if (timer[s] >= retrain_end[s]) st[s] = dnb_pkg::RDI_ACTIVE;
        default: ;
      endcase
    end
  endfunction
endclass
