// dnb_ltsm_out: PHY setup and RDI status of the LTSM per state, link clock.
//
// Function: per state, the transmit mode and pattern and the receive compare pattern (a
//   pattern goes out only once the partner's request has arrived, so the partner's receiver
//   is set up; before that the lanes are idle: PAT_NONE, valid lane low), the compare start
//   (on the partner's request for the stateless compares of MB_REPAIRVAL, MB_REVERSAL and
//   MB_REPAIRMB, after the partner's transmitter has left the previous pattern; on entry for
//   the LFSR compare of MT_DATATRAIN), the deskew start (entry to MT_DESKEW), the scrambler
//   reset (entry to LINKINIT), the transmit reversal (off in MB_REVERSAL, which checks the
//   partner's lane order) and the RDI state. armed_o tells that the PHY's compare or deskew
//   results belong to the current state. pm_entry_o: an L1/L2 entry exchange past the
//   partner's request, not yet done (the partner may turn its mainband off at any time).
// Latency: every output is registered, one cycle after the state; armed_o rises ArmDelay
//   cycles after a compare or deskew start reached the PHY, so a count or done flag left
//   from the previous pattern is never taken.
// Handshakes: cmp_start_o, deskew_start_o and lfsr_reset_o are one-cycle pulses.
module dnb_ltsm_out #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           M   = CFG.NUM_MODULES
) (
    // Link clock and reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // LTSM state: current, first cycle, change
    input  dnb_pkg::ltsm_state_e          state_i,
    input  logic                          entry_i,
    input  logic                          state_chg_i,
    // Exchange: partner's request received (now or in this state), exchange done
    input  logic                          act_req_i,
    input  logic                          part_req_i,
    input  logic                          exit_ok_i,
    // The partner's response accepted the PM entry (info[0]; a refused L1 stays ACTIVE)
    input  logic                          part_accept_i,
    // The training path is a retrain (RDI_RETRAIN instead of RDI_TRAINING)
    input  logic                          retrain_flag_i,
    // Transmit reversal decided in MB_REVERSAL
    input  logic                  [M-1:0] reverse_i,
    // PHY setup
    output dnb_pkg::phy_tx_mode_e         tx_mode_o,
    output dnb_pkg::phy_pat_e             tx_pat_o,
    output dnb_pkg::phy_pat_e             rx_pat_o,
    output logic                          cmp_start_o,
    output logic                          deskew_start_o,
    output logic                          lfsr_reset_o,
    output logic                  [M-1:0] reverse_o,
    output logic                          armed_o,
    // L1/L2 entry exchange after the partner's request (link health monitor), with tx_mode_o
    output logic                          pm_entry_o,
    // RDI state
    output dnb_pkg::rdi_state_e           state_sts_o
);
  import dnb_pkg::*;

  localparam int unsigned ArmDelay = 3;  // cycles from cmp/deskew start to reading results

  phy_tx_mode_e                tx_mode_q;
  phy_tx_mode_e                tx_mode_d;
  phy_pat_e                    tx_pat_q;
  phy_pat_e                    tx_pat_d;
  phy_pat_e                    rx_pat_q;
  phy_pat_e                    rx_pat_d;
  logic                        cmp_start_q;
  logic                        cmp_start_d;
  logic                        deskew_start_q;
  logic                        lfsr_reset_q;
  logic         [       M-1:0] reverse_out_q;
  rdi_state_e                  state_sts_q;
  rdi_state_e                  state_sts_d;
  logic         [ArmDelay-1:0] arm_sr_q;
  logic                        armed_q;
  logic                        pm_entry_q;
  logic                        pm_entry_d;

  always_comb begin : p_out_phy
    tx_mode_d = TXM_OFF;
    tx_pat_d  = PAT_NONE;
    rx_pat_d  = PAT_NONE;
    unique case (state_i)
      LT_MB_CAL, LT_MB_REPAIRCLK, LT_MT_SPEEDIDLE, LT_MT_LINKSPEED, LT_MT_REPAIR, LT_RETRAIN: begin
        tx_mode_d = TXM_PATTERN;
      end
      LT_MB_REPAIRVAL: begin
        tx_mode_d = TXM_PATTERN;
        tx_pat_d  = part_req_i ? PAT_VALID : PAT_NONE;
        rx_pat_d  = PAT_VALID;
      end
      LT_MB_REVERSAL, LT_MB_REPAIRMB: begin
        tx_mode_d = TXM_PATTERN;
        tx_pat_d  = part_req_i ? PAT_LANE_ID : PAT_NONE;
        rx_pat_d  = PAT_LANE_ID;
      end
      LT_MT_DESKEW: begin
        tx_mode_d = TXM_PATTERN;
        tx_pat_d  = part_req_i ? PAT_DESKEW : PAT_NONE;
      end
      LT_MT_DATATRAIN: begin
        tx_mode_d = TXM_PATTERN;
        tx_pat_d  = part_req_i ? PAT_LFSR : PAT_NONE;
        rx_pat_d  = PAT_LFSR;
      end
      LT_LINKINIT, LT_ACTIVE: begin
        tx_mode_d = TXM_DATA;
      end
      // L1 after a refused exchange returns to ACTIVE with the mainband kept in data mode.
      LT_L1: begin
        tx_mode_d = (exit_ok_i && part_accept_i) ? TXM_OFF : TXM_DATA;
      end
      LT_L2: begin
        tx_mode_d = exit_ok_i ? TXM_OFF : TXM_DATA;
      end
      default: begin
        tx_mode_d = TXM_OFF;
      end
    endcase
  end

  // The partner can end its entry exchange only once it has this die's response, which goes
  // only after the partner's request; the window ends with this die's exchange, in the cycle
  // the mode leaves data mode (entry) or stays in it (refused).
  assign pm_entry_d = (state_i inside {LT_L1, LT_L2}) && part_req_i && !exit_ok_i;

  assign cmp_start_d = (entry_i && (state_i == LT_MT_DATATRAIN))
                       || (act_req_i
                           && (state_i inside {LT_MB_REPAIRVAL, LT_MB_REVERSAL, LT_MB_REPAIRMB}));

  always_comb begin : p_out_sts
    unique case (state_i)
      LT_RESET:      state_sts_d = RDI_RESET;
      LT_ACTIVE:     state_sts_d = RDI_ACTIVE;
      LT_RETRAIN:    state_sts_d = RDI_RETRAIN;
      LT_L1:         state_sts_d = (exit_ok_i && part_accept_i) ? RDI_L1 : RDI_ACTIVE;
      LT_L2:         state_sts_d = exit_ok_i ? RDI_L2 : RDI_ACTIVE;
      LT_TRAINERROR: state_sts_d = RDI_LINKERROR;
      default:       state_sts_d = retrain_flag_i ? RDI_RETRAIN : RDI_TRAINING;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_mode_q      <= TXM_OFF;
      pm_entry_q     <= 1'b0;
      tx_pat_q       <= PAT_NONE;
      rx_pat_q       <= PAT_NONE;
      cmp_start_q    <= 1'b0;
      deskew_start_q <= 1'b0;
      lfsr_reset_q   <= 1'b0;
      reverse_out_q  <= '0;
      state_sts_q    <= RDI_RESET;
    end else begin
      tx_mode_q      <= tx_mode_d;
      pm_entry_q     <= pm_entry_d;
      tx_pat_q       <= tx_pat_d;
      rx_pat_q       <= rx_pat_d;
      cmp_start_q    <= cmp_start_d;
      deskew_start_q <= entry_i && (state_i == LT_MT_DESKEW);
      lfsr_reset_q   <= entry_i && (state_i == LT_LINKINIT);
      // MB_REVERSAL checks the partner's lane order with reversal off.
      reverse_out_q  <= (state_i == LT_MB_REVERSAL) ? '0 : reverse_i;
      state_sts_q    <= state_sts_d;
    end
  end

  // Results are read ArmDelay cycles after a compare or deskew start reached the PHY, so a
  // count or done flag left from the previous pattern is never taken.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || state_chg_i) begin
      arm_sr_q <= '0;
      armed_q  <= 1'b0;
    end else begin
      arm_sr_q <= {arm_sr_q[ArmDelay-2:0], cmp_start_q || deskew_start_q};
      if (arm_sr_q[ArmDelay-1]) begin
        armed_q <= 1'b1;
      end
    end
  end

  assign tx_mode_o      = tx_mode_q;
  assign tx_pat_o       = tx_pat_q;
  assign rx_pat_o       = rx_pat_q;
  assign cmp_start_o    = cmp_start_q;
  assign deskew_start_o = deskew_start_q;
  assign lfsr_reset_o   = lfsr_reset_q;
  assign reverse_o      = reverse_out_q;
  assign armed_o        = armed_q;
  assign pm_entry_o     = pm_entry_q;
  assign state_sts_o    = state_sts_q;

endmodule
