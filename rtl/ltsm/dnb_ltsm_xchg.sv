// dnb_ltsm_xchg: request/response exchange of the LTSM's exchange substates and the training
// transmit message register, link clock.
//
// Function: per exchange substate (SBINIT..LINKINIT, RETRAIN, L1, L2) it keeps the exchange
//   flags, cleared on every state change, and the local work condition of the substate
//   (local_ok_o for one cycle, with the result the response reports). The request {state, 0}
//   is loaded one cycle after entry; the response {state, 1} once the request has gone, the
//   partner's request has arrived and the local work is done (one response per module, with
//   that module's failed-lane mask, in MB_REPAIRMB and MT_DATATRAIN); in TRAINERROR the
//   TRAINERROR message once. exit_ok_o rises ExitDelay cycles after both sides' responses
//   (the lane decision pipeline of dnb_ltsm_lanes needs them). An early request (early_req_i)
//   is remembered and taken as the partner's request at the next entry to a state other than
//   RESET if that is its state; a repeated SBINIT request in SBINIT sends the response again.
// Latency: messages leave through a one-entry register one or more cycles after the
//   condition that sends them; exit_ok_o ExitDelay cycles after the exchange completes.
// Handshakes: sb_tx is valid/ready; a loaded message stays until taken, across state changes.
module dnb_ltsm_xchg #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           M   = CFG.NUM_MODULES,
    localparam int unsigned           PL  = dnb_cfg_pkg::phy_lanes(CFG)
) (
    // Link clock and reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // LTSM state: current, first cycle, change; state that failed (TRAINERROR message)
    input  dnb_pkg::ltsm_state_e          state_i,
    input  logic                          entry_i,
    input  logic                          state_chg_i,
    input  dnb_pkg::ltsm_state_e          fail_state_i,
    // Receive queue head acted on: request or response, fields
    input  logic                          act_req_i,
    input  logic                          act_rsp_i,
    input  logic                 [  31:0] act_info_i,
    // Early request to remember and its substate; TRAINERROR message that cancels it
    input  logic                          early_req_i,
    input  dnb_pkg::ltsm_state_e          early_state_i,
    input  logic                          te_idle_i,
    // Local results: pattern compare and deskew (armed: results belong to this substate)
    input  logic                          armed_i,
    input  logic                 [  15:0] cmp_words_i,
    input  logic                 [  15:0] pattern_words_i,
    input  logic                 [ M-1:0] vld_ok_i,
    input  logic                 [ M-1:0] rev_detect_i,
    input  logic                 [ M-1:0] rev_fail_i,
    input  logic                          deskew_done_i,
    input  logic                          deskew_fail_i,
    // Forwarded clock lock, relock wait
    input  logic                 [ M-1:0] rx_clk_lock_i,
    input  logic                          relock_done_i,
    input  logic                          relock_expired_i,
    // Rate, width and lane results for the messages
    input  logic                 [   1:0] local_max_rate_i,
    input  logic                          half_width_cap_i,
    input  logic                 [   1:0] agreed_rate_i,
    input  logic                          agreed_half_i,
    input  logic                 [   1:0] cur_rate_i,
    input  logic                          local_good_i,
    input  logic                          local_half_i,
    input  logic                          retrain_by_adapter_i,
    input  logic                 [PL-1:0] rsp_mask_i,
    // Exchange state
    output logic                          local_ok_o,
    output logic                          exit_ok_o,
    output logic                          part_req_o,
    output logic                 [  31:0] part_req_info_o,
    output logic                 [  31:0] part_rsp_info_o,
    output logic                 [  31:0] result_info_o,
    output logic                 [   1:0] rsp_mod_o,
    // Training transmit queue
           dnb_sb_msg_if.src              sb_tx
);
  import dnb_pkg::*;

  // A lane mask travels in data[63:0] and info[31:16] of a response: at most 80 lanes.
  localparam int unsigned MaskMsgBits = 80;
  localparam int unsigned ExitDelay = 3;  // cycles from exchange done to the branch
  localparam logic [3:0] SbVersion = 4'd1;
  localparam logic [1:0] ModulesM1 = 2'(M - 1);
  localparam logic Lanes64 = (CFG.LANES == 64);
  localparam logic [7:0] Spares = 8'(CFG.SPARES);

  if (PL > MaskMsgBits) begin : g_chk_mask_bits
    $error("dnb_ltsm_xchg: PHY_LANES above 80 does not fit a lane mask response");
  end

  logic                          in_xchg;
  logic                          multi_rsp;
  logic                          req_sent_q;
  logic        [            2:0] rsp_cnt_q;
  logic                          rsp_done;
  logic                          part_req_q;
  logic        [          M-1:0] part_rsp_q;
  logic                          part_rsp_done;
  logic                          local_done_q;
  logic                          local_ok;
  logic                          xchg_done;
  logic                          resend;
  logic                          pend_q;  // a remembered early request
  ltsm_state_e                   pend_state_q;  // its substate
  logic                          pend_end;
  logic                          pend_take;
  logic        [  ExitDelay-1:0] exit_sr_q;
  logic                          cmp_done;
  logic        [           31:0] part_req_info_q;
  logic        [           31:0] part_rsp_info_q;
  logic        [           31:0] result_info_q;
  logic        [           31:0] result_info_d;
  logic        [           31:0] req_info;
  logic        [MaskMsgBits-1:0] rsp_mask_ext;
  logic                          tx_valid_q;
  sb_msg_t                       tx_msg_q;
  sb_msg_t                       tx_msg_d;
  logic                          load_req;
  logic                          load_rsp;
  logic                          load_te;
  logic                          te_sent_q;

  assign in_xchg   = (state_i inside {[LT_SBINIT : LT_LINKINIT]})
                     || (state_i inside {LT_RETRAIN, LT_L1, LT_L2});
  assign multi_rsp = (state_i inside {LT_MB_REPAIRMB, LT_MT_DATATRAIN});

  // ---------------------------------------------------------------------------------------
  // Exchange flags
  // ---------------------------------------------------------------------------------------
  assign rsp_done = multi_rsp ? (rsp_cnt_q == 3'(M)) : (rsp_cnt_q != 3'd0);
  assign part_rsp_done = multi_rsp ? (&part_rsp_q) : part_rsp_q[0];
  assign xchg_done = in_xchg && rsp_done && part_rsp_done;
  assign exit_ok_o = exit_sr_q[ExitDelay-1];
  // A repeated SBINIT request after the response went: send the response again.
  assign resend = act_req_i && (state_i == LT_SBINIT) && (rsp_cnt_q != 3'd0);
  assign pend_end = entry_i && (state_i != LT_RESET);
  assign pend_take = pend_end && pend_q && (pend_state_q == state_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || state_chg_i) begin
      req_sent_q   <= 1'b0;
      rsp_cnt_q    <= '0;
      part_req_q   <= 1'b0;
      part_rsp_q   <= '0;
      local_done_q <= 1'b0;
      exit_sr_q    <= '0;
      te_sent_q    <= 1'b0;
    end else begin
      if (load_req) begin
        req_sent_q <= 1'b1;
      end
      if (resend && !load_rsp) begin
        rsp_cnt_q <= '0;
      end else if (load_rsp) begin
        rsp_cnt_q <= rsp_cnt_q + 3'd1;
      end
      if (load_te) begin
        te_sent_q <= 1'b1;
      end
      if (act_req_i || pend_take) begin
        part_req_q <= 1'b1;
      end
      if (act_rsp_i) begin
        for (int m = 0; m < int'(M); m++) begin
          if (!multi_rsp || (int'(act_info_i[1:0]) == m)) begin
            part_rsp_q[m] <= 1'b1;
          end
        end
      end
      if (local_ok) begin
        local_done_q <= 1'b1;
      end
      exit_sr_q <= {exit_sr_q[ExitDelay-2:0], xchg_done};
    end
  end

  // Remembered early request (SBINIT request in RESET or TRAINERROR, L1 or L2 request in
  // ACTIVE): taken or dropped at the next entry to a state other than RESET, so TRAINERROR
  // keeps it through RESET to SBINIT; a TRAINERROR message in RESET or TRAINERROR
  // (te_idle_i) cancels it. A repeated SBINIT request in SBINIT (resend) means the partner
  // restarted and may have missed the response: it goes again rather than leaving the
  // partner to its timeout.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
    end else if (early_req_i) begin
      pend_q <= 1'b1;
    end else if (te_idle_i || pend_end) begin
      pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (early_req_i) begin
      pend_state_q <= early_state_i;
    end
  end

  // Exchanged values: datapath, loaded with their events.
  always_ff @(posedge clk_i) begin
    if (act_req_i) begin
      part_req_info_q <= act_info_i;
    end
    if (act_rsp_i) begin
      part_rsp_info_q <= act_info_i;
    end
    if (local_ok) begin
      result_info_q <= result_info_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Local work per substate: when the response may be sent, and what it reports.
  // ---------------------------------------------------------------------------------------
  assign cmp_done = armed_i && (cmp_words_i >= pattern_words_i);

  always_comb begin : p_local_work
    local_ok      = 1'b0;
    result_info_d = '0;
    unique case (state_i)
      LT_SBINIT: begin
        local_ok           = 1'b1;
        result_info_d[3:0] = SbVersion;
      end
      LT_MB_PARAM: begin
        local_ok           = part_req_q;
        result_info_d[1:0] = agreed_rate_i;
        result_info_d[2]   = agreed_half_i;
      end
      LT_MB_CAL: begin
        local_ok = !entry_i && relock_done_i;
      end
      LT_MB_REPAIRCLK: begin
        // The relock timer bounds the wait for the forwarded clocks to lock.
        local_ok             = !entry_i && ((&rx_clk_lock_i) || relock_expired_i);
        result_info_d[M-1:0] = rx_clk_lock_i;
      end
      LT_MB_REPAIRVAL: begin
        local_ok             = cmp_done;
        result_info_d[M-1:0] = vld_ok_i;
      end
      LT_MB_REVERSAL: begin
        local_ok             = cmp_done;
        result_info_d[M-1:0] = rev_detect_i;
        result_info_d[4+:M]  = rev_fail_i;
      end
      LT_MB_REPAIRMB, LT_MT_DATATRAIN: begin
        local_ok = cmp_done;
      end
      LT_MT_SPEEDIDLE: begin
        local_ok           = !entry_i && relock_done_i;
        result_info_d[1:0] = cur_rate_i;
      end
      LT_MT_DESKEW: begin
        local_ok         = armed_i && (deskew_done_i || deskew_fail_i);
        result_info_d[0] = deskew_done_i && !deskew_fail_i;
      end
      LT_MT_LINKSPEED: begin
        local_ok         = 1'b1;
        result_info_d[0] = local_good_i;
      end
      LT_MT_REPAIR: begin
        local_ok         = 1'b1;
        result_info_d[0] = local_half_i;
      end
      LT_LINKINIT, LT_RETRAIN: begin
        local_ok = 1'b1;
      end
      LT_L1, LT_L2: begin
        local_ok         = 1'b1;
        result_info_d[0] = 1'b1;  // accepted
      end
      default: begin
        local_ok = 1'b0;
      end
    endcase
    local_ok = local_ok && !local_done_q;
  end

  // ---------------------------------------------------------------------------------------
  // Transmit messages: one register; request first, then the response(s); TRAINERROR once.
  // ---------------------------------------------------------------------------------------
  assign load_req = in_xchg && !req_sent_q && !entry_i && !tx_valid_q;
  assign load_rsp = in_xchg && req_sent_q && part_req_q && local_done_q && !rsp_done && !tx_valid_q;
  assign load_te = (state_i == LT_TRAINERROR) && !te_sent_q && !tx_valid_q;

  assign rsp_mask_ext = MaskMsgBits'(rsp_mask_i);

  always_comb begin : p_req_info
    req_info = '0;
    unique case (state_i)
      LT_SBINIT:       req_info[3:0] = SbVersion;
      LT_MB_PARAM: begin
        req_info[1:0]  = local_max_rate_i;
        req_info[3:2]  = ModulesM1;
        req_info[4]    = Lanes64;
        req_info[5]    = half_width_cap_i;
        req_info[13:6] = Spares;
      end
      LT_MT_SPEEDIDLE: req_info[1:0] = cur_rate_i;
      LT_MT_LINKSPEED: req_info[0] = local_good_i;
      LT_MT_REPAIR:    req_info[0] = local_half_i;
      LT_RETRAIN:      req_info[0] = retrain_by_adapter_i;
      default:         req_info = '0;
    endcase
  end

  always_comb begin : p_tx_msg
    tx_msg_d          = '0;
    tx_msg_d.mclass   = SBC_TRAIN;
    tx_msg_d.opcode   = sb_train_opcode(state_i, load_rsp);
    tx_msg_d.tag      = '0;
    tx_msg_d.info     = req_info;
    tx_msg_d.has_data = 1'b0;
    tx_msg_d.data     = '0;
    if (load_te) begin
      tx_msg_d.opcode    = sb_train_opcode(LT_TRAINERROR, 1'b0);
      tx_msg_d.info      = '0;
      tx_msg_d.info[7:0] = 8'(fail_state_i);
    end else if (load_rsp && multi_rsp) begin
      tx_msg_d.has_data    = 1'b1;
      tx_msg_d.data        = rsp_mask_ext[63:0];
      tx_msg_d.info        = '0;
      tx_msg_d.info[1:0]   = rsp_cnt_q[1:0];
      tx_msg_d.info[31:16] = rsp_mask_ext[MaskMsgBits-1:64];
    end else if (load_rsp) begin
      tx_msg_d.info = result_info_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
    end else if (load_req || load_rsp || load_te) begin
      tx_valid_q <= 1'b1;
    end else if (sb_tx.ready) begin
      tx_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_req || load_rsp || load_te) begin
      tx_msg_q <= tx_msg_d;
    end
  end

  assign sb_tx.valid     = tx_valid_q;
  assign sb_tx.msg       = tx_msg_q;

  assign local_ok_o      = local_ok;
  assign part_req_o      = part_req_q;
  assign part_req_info_o = part_req_info_q;
  assign part_rsp_info_o = part_rsp_info_q;
  assign result_info_o   = result_info_q;
  assign rsp_mod_o       = rsp_cnt_q[1:0];

endmodule
