// dnb_ltsm_xchg: request/response exchange of the LTSM's exchange substates and the training
// transmit message register, link clock.
//
// Function: per exchange substate (SBINIT..LINKINIT, RETRAIN, L1, L2) it keeps the exchange
//   flags, cleared on every state change, and the local work condition (local_ok_o for one
//   cycle, with the result the response reports). The request {state, 0} is loaded one cycle
//   after entry and again resend_period_i + 2 cycles after each load while the partner's
//   response is missing (no repeat with a zero period);
//   the response {state, 1} once the request has gone, the partner's request has arrived and
//   the local work is done (one per module, with that module's lane mask, in MB_REPAIRMB and
//   MT_DATATRAIN), and again for every repeated request; the responses of the previous state
//   again on repeat_i (the partner missed them); in TRAINERROR the TRAINERROR message once.
//   exit_ok_o rises ExitDelay cycles after both sides' responses. An early request (one entry,
//   with its info field) is remembered and taken as the partner's request at the next entry
//   to a state other than RESET if that is its state (pend_take_o); ACTIVE keeps a remembered
//   RETRAIN, L1 or L2 request (pend_valid_o, pend_state_o: they end ACTIVE or L1). In
//   MT_SPEEDIDLE the request waits for the PLL relock at the new rate, so its arrival tells
//   the partner that the forwarded clock runs at that rate.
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
    // Partner's repeated request of the previous state
    input  logic                          repeat_i,
    // Early request to remember and its substate; TRAINERROR message that cancels it
    input  logic                          early_req_i,
    input  dnb_pkg::ltsm_state_e          early_state_i,
    input  logic                          te_idle_i,
    // Request repeat period (CTRL-type register field; 0: no repeat)
    input  logic                 [  15:0] resend_period_i,
    // Local results: pattern compare and deskew (armed: results belong to this substate)
    input  logic                          armed_i,
    // Modules the link uses, minus one: one lane mask response per link module
    input  logic                 [   1:0] link_modules_i,
    input  logic                 [  15:0] cmp_words_i,
    input  logic                 [  15:0] pattern_words_i,
    input  logic                 [ M-1:0] vld_ok_i,
    input  logic                 [ M-1:0] vld_spare_ok_i,
    input  logic                 [ M-1:0] rev_detect_i,
    input  logic                 [ M-1:0] rev_fail_i,
    input  logic                          deskew_done_i,
    input  logic                          deskew_fail_i,
    // Forwarded clock lock, relock wait
    input  logic                 [ M-1:0] rx_clk_lock_i,
    input  logic                          clk_done_i,
    input  logic                          relock_done_i,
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
    // Previous exchange state (for a repeat of its responses)
    output dnb_pkg::ltsm_state_e          prev_state_o,
    output logic                          prev_valid_o,
    output logic                          rep_active_o,
    // Remembered early request: taken now (with its info), held and its substate
    output logic                          pend_take_o,
    output logic                 [  31:0] pend_info_o,
    output logic                          pend_valid_o,
    output dnb_pkg::ltsm_state_e          pend_state_o,
    // The partner's request or response of the current exchange state is still missing
    output logic                          msg_wait_o,
    // MB_PARAM with neither the partner's request nor a repeat yet: an SBINIT request is a
    // repeat, not a restart
    output logic                          sbinit_rep_ok_o,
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
  localparam int unsigned ResendBits = 16;  // width of the repeat period field
  localparam logic [1:0] ModulesM1 = 2'(M - 1);
  localparam logic Lanes64 = (CFG.LANES == 64);
  localparam logic [7:0] Spares = 8'(CFG.SPARES);
  localparam logic [1:0] WordCode = 2'($clog2(CFG.LANE_WORD_BITS / 8));

  if (PL > MaskMsgBits) begin : g_chk_mask_bits
    $error("dnb_ltsm_xchg: PHY_LANES above 80 does not fit a lane mask response");
  end

  logic                            in_xchg;
  logic                            multi_rsp;
  logic                            req_sent_q;
  logic          [            2:0] rsp_cnt_q;
  logic                            rsp_done;
  logic                            part_req_q;
  logic          [          M-1:0] part_rsp_q;
  logic                            part_rsp_done;
  logic                            local_done_q;
  logic                            local_ok;
  logic                            xchg_done;
  logic                            resend;
  logic                            pend_q;  // a remembered early request
  ltsm_state_e                     pend_state_q;  // its substate
  logic          [           31:0] pend_info_q;  // its info field
  logic                            pend_keep;
  logic                            pend_end;
  logic                            pend_take;
  logic          [  ExitDelay-1:0] exit_sr_q;
  logic                            cmp_done;
  logic          [           31:0] part_req_info_q;
  logic          [           31:0] part_rsp_info_q;
  logic          [           31:0] result_info_q;
  logic          [           31:0] result_info_d;
  logic          [           31:0] req_info;
  logic          [MaskMsgBits-1:0] rsp_mask_ext;
  logic                            tx_valid_q;
  sb_msg_t                         tx_msg_q;
  sb_msg_t                         tx_msg_d;
  logic                            load_req;
  logic                            req_ready;
  logic                            load_rsp;
  logic                            load_te;
  logic                            load_rep;
  logic                            te_sent_q;
  logic                            resend_clear;
  logic                            resend_expired;
  logic                            resend_on_q;
  logic          [ ResendBits-1:0] resend_count;
  logic                            resend_wait;
  logic                            resend_due;
  logic                            req_again_q;
  ltsm_state_e                     prev_state_q;
  logic                            prev_valid_q;
  logic                            prev_multi;
  logic          [           31:0] prev_info_q;
  logic                            rep_pend_q;
  logic                            rep_seen_q;  // a repeated request popped in this state
  logic          [            2:0] rep_cnt_q;

  lt_info_mask_t                   act_mask_info;

  assign act_mask_info = act_info_i;

  // Only the module index of a lane mask response is read here (the mask goes to the lanes).
  logic unused_mask_info;
  assign unused_mask_info = ^{act_mask_info.mask_hi, act_mask_info.rsvd};
  assign in_xchg   = (state_i inside {[LT_SBINIT : LT_LINKINIT]})
                     || (state_i inside {LT_RETRAIN, LT_L1, LT_L2});
  assign multi_rsp = (state_i inside {LT_MB_REPAIRMB, LT_MT_DATATRAIN});

  // ---------------------------------------------------------------------------------------
  // Exchange flags
  // ---------------------------------------------------------------------------------------
  // Lane mask responses go one per module the link uses (the partner sends as many).
  logic [M-1:0] mod_act;
  for (genvar m = 0; m < M; m++) begin : g_act
    assign mod_act[m] = (m <= int'(link_modules_i));
  end
  assign rsp_done = multi_rsp ? (rsp_cnt_q == 3'(link_modules_i) + 3'd1) : (rsp_cnt_q != 3'd0);
  assign part_rsp_done = multi_rsp ? (&(part_rsp_q | ~mod_act)) : part_rsp_q[0];
  assign xchg_done = in_xchg && rsp_done && part_rsp_done;
  assign exit_ok_o = exit_sr_q[ExitDelay-1];
  // A repeated request after the response went (the partner restarted in SBINIT, or missed
  // the response): send the response again.
  assign resend = act_req_i && (rsp_cnt_q != 3'd0);
  // ACTIVE keeps a RETRAIN, L1 or L2 request remembered in LINKINIT: the partner reached
  // ACTIVE first and asked for the next state.
  assign pend_keep = (state_i == LT_ACTIVE) && (pend_state_q inside {LT_RETRAIN, LT_L1, LT_L2});
  assign pend_end = entry_i && (state_i != LT_RESET) && !pend_keep;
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
          if (!multi_rsp || (int'(act_mask_info.module_idx) == m)) begin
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

  // Remembered early request (a request of a state the partner is in ahead of this die,
  // SBINIT request in RESET or TRAINERROR, L1 or L2 request in ACTIVE): taken or dropped at
  // the next entry to a state other than RESET, so TRAINERROR keeps it through RESET to
  // SBINIT; a TRAINERROR message in RESET or TRAINERROR (te_idle_i) cancels it. One entry is
  // enough: the partner is at most one state ahead, and a repeat of its request overwrites
  // the entry with the same request. A repeated SBINIT request in SBINIT (resend) means the partner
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
      pend_info_q  <= act_info_i;
    end
  end

  // Request repeat: while the request has gone and the partner's response is missing, the
  // request goes again resend_period_i + 2 cycles after its last load (a lost or corrupted
  // request or response is recovered; the partner answers a repeated request with its
  // response again). In SBINIT also while the partner's request is missing: a partner in
  // MB_PARAM that took this die's SBINIT request for a repeat (this die restarted) answers it
  // with its response only, and the next request is a restart there. The timer restarts on
  // every load and whenever no repeat is waited for, so a changed period takes effect at the
  // next load; a zero period (resend_on_q low, registered) sends no repeat, and a lost
  // message then ends in the substate timeout.
  assign resend_wait  = !part_rsp_done || ((state_i == LT_SBINIT) && !part_req_q);
  assign resend_clear = state_chg_i || !in_xchg || !req_sent_q || !resend_wait || load_req;
  assign resend_due   = resend_expired && resend_on_q && !resend_clear;

  dnb_ltsm_timer #(
      .WIDTH(ResendBits)
  ) u_resend_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (resend_clear),
      .limit_i  (resend_period_i),
      .expired_o(resend_expired),
      .count_o  (resend_count)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resend_on_q <= 1'b0;
    end else begin
      resend_on_q <= (resend_period_i != '0);
    end
  end

  // Read by the bound checker only.
  logic unused_resend_count;
  assign unused_resend_count = ^resend_count;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || state_chg_i || load_req) begin
      req_again_q <= 1'b0;
    end else if (resend_due) begin
      req_again_q <= 1'b1;
    end
  end

  // Previous exchange state and its single-response result, kept for a repeat; a move to
  // RESET or TRAINERROR or out of a resting state forgets it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_state_q <= LT_RESET;
    end else if (state_chg_i) begin
      prev_valid_q <= in_xchg && exit_ok_o;
      prev_state_q <= state_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_chg_i) begin
      prev_info_q <= result_info_q;
    end
  end

  assign prev_multi = (prev_state_q inside {LT_MB_REPAIRMB, LT_MT_DATATRAIN});

  always_ff @(posedge clk_i) begin
    if (!rst_ni || state_chg_i) begin
      rep_seen_q <= 1'b0;
    end else if (repeat_i) begin
      rep_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || state_chg_i) begin
      rep_pend_q <= 1'b0;
      rep_cnt_q  <= '0;
    end else if (repeat_i) begin
      rep_pend_q <= 1'b1;
      rep_cnt_q  <= '0;
    end else if (load_rep) begin
      rep_cnt_q <= rep_cnt_q + 3'd1;
      if (!prev_multi || (rep_cnt_q == 3'(link_modules_i))) begin
        rep_pend_q <= 1'b0;
      end
    end
  end

  // Exchanged values: datapath, loaded with their events.
  always_ff @(posedge clk_i) begin
    if (pend_take) begin
      part_req_info_q <= pend_info_q;
    end else if (act_req_i) begin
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
    lt_info_version_t   ver;
    lt_info_param_rsp_t par;
    lt_info_modules_t   mods;
    lt_info_rate_t      rate;
    lt_info_flag_t      flag;
    ver           = '0;
    par           = '0;
    mods          = '0;
    rate          = '0;
    flag          = '0;
    local_ok      = 1'b0;
    result_info_d = '0;
    unique case (state_i)
      LT_SBINIT: begin
        local_ok      = 1'b1;
        ver.version   = LT_SB_VERSION;
        result_info_d = ver;
      end
      LT_MB_PARAM: begin
        local_ok      = part_req_q;
        par.rate      = agreed_rate_i;
        par.half      = agreed_half_i;
        result_info_d = par;
      end
      LT_MB_CAL: begin
        local_ok = !entry_i && relock_done_i;
      end
      LT_MB_REPAIRCLK: begin
        // Every forwarded clock locked, or the wait with the clock repair is over.
        local_ok               = !entry_i && clk_done_i;
        mods.per_module[M-1:0] = rx_clk_lock_i;
        result_info_d          = mods;
      end
      LT_MB_REPAIRVAL: begin
        // Valid repair: a module whose valid lane failed uses its spare copy if that passed.
        local_ok               = cmp_done;
        mods.per_module[M-1:0] = vld_ok_i | vld_spare_ok_i;
        mods.failed[M-1:0]     = ~vld_ok_i & vld_spare_ok_i;
        result_info_d          = mods;
      end
      LT_MB_REVERSAL: begin
        local_ok               = cmp_done;
        mods.per_module[M-1:0] = rev_detect_i;
        mods.failed[M-1:0]     = rev_fail_i;
        result_info_d          = mods;
      end
      LT_MB_REPAIRMB, LT_MT_DATATRAIN: begin
        local_ok = cmp_done;
      end
      LT_MT_SPEEDIDLE: begin
        local_ok      = !entry_i && relock_done_i && clk_done_i;
        rate.rate     = cur_rate_i;
        result_info_d = rate;
      end
      LT_MT_DESKEW: begin
        local_ok      = armed_i && (deskew_done_i || deskew_fail_i);
        flag.flag     = deskew_done_i && !deskew_fail_i;
        result_info_d = flag;
      end
      LT_MT_LINKSPEED: begin
        local_ok      = 1'b1;
        flag.flag     = local_good_i;
        result_info_d = flag;
      end
      LT_MT_REPAIR: begin
        local_ok      = 1'b1;
        flag.flag     = local_half_i;
        result_info_d = flag;
      end
      LT_LINKINIT, LT_RETRAIN: begin
        local_ok = 1'b1;
      end
      LT_L1, LT_L2: begin
        local_ok      = 1'b1;
        flag.flag     = 1'b1;  // accepted
        result_info_d = flag;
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
  // Order: TRAINERROR, a repeat of the previous state's responses (the partner cannot answer
  // anything before it has them), the request, the response.
  assign load_te = (state_i == LT_TRAINERROR) && !te_sent_q && !tx_valid_q;
  assign load_rep = rep_pend_q && !load_te && !tx_valid_q;
  // MT_SPEEDIDLE: the request goes once this die's PLL has relocked at the new rate; the
  // partner starts its forwarded-clock wait from its arrival.
  assign req_ready = !((state_i == LT_MT_SPEEDIDLE) && !relock_done_i);
  assign load_req = in_xchg && (!req_sent_q || req_again_q) && req_ready && !entry_i && !tx_valid_q
                    && !load_rep;
  assign load_rsp = in_xchg && req_sent_q && !req_again_q && part_req_q && local_done_q
                    && !rsp_done && !tx_valid_q && !load_rep;

  assign rsp_mask_ext = MaskMsgBits'(rsp_mask_i);

  always_comb begin : p_req_info
    lt_info_version_t   ver;
    lt_info_param_req_t par;
    lt_info_rate_t      rate;
    lt_info_flag_t      flag;
    ver            = '0;
    ver.version    = LT_SB_VERSION;
    par            = '0;
    par.max_rate   = local_max_rate_i;
    par.modules_m1 = ModulesM1;
    par.lanes64    = Lanes64;
    par.half_only  = half_width_cap_i;
    par.spares     = Spares;
    par.word_code  = WordCode;
    rate           = '0;
    rate.rate      = cur_rate_i;
    flag           = '0;
    req_info       = '0;
    unique case (state_i)
      LT_SBINIT:       req_info = ver;
      LT_MB_PARAM:     req_info = par;
      LT_MT_SPEEDIDLE: req_info = rate;
      LT_MT_LINKSPEED: begin
        flag.flag = local_good_i;
        req_info  = flag;
      end
      LT_MT_REPAIR: begin
        flag.flag = local_half_i;
        req_info  = flag;
      end
      LT_RETRAIN: begin
        flag.flag = retrain_by_adapter_i;
        req_info  = flag;
      end
      default:         req_info = '0;
    endcase
  end

  always_comb begin : p_tx_msg
    lt_info_te_t   te_info;
    lt_info_mask_t mask_info;
    tx_msg_d             = '0;
    tx_msg_d.mclass      = SBC_TRAIN;
    tx_msg_d.opcode      = sb_train_opcode(load_rep ? prev_state_q : state_i, load_rsp || load_rep);
    tx_msg_d.tag         = '0;
    tx_msg_d.info        = req_info;
    tx_msg_d.has_data    = 1'b0;
    tx_msg_d.data        = '0;
    te_info              = '0;
    te_info.state        = 8'(fail_state_i);
    mask_info            = '0;
    mask_info.module_idx = load_rep ? rep_cnt_q[1:0] : rsp_cnt_q[1:0];
    mask_info.mask_hi    = rsp_mask_ext[MaskMsgBits-1:64];
    if (load_te) begin
      tx_msg_d.opcode = sb_train_opcode(LT_TRAINERROR, 1'b0);
      tx_msg_d.info   = te_info;
    end else if ((load_rsp && multi_rsp) || (load_rep && prev_multi)) begin
      tx_msg_d.has_data = 1'b1;
      tx_msg_d.data     = rsp_mask_ext[63:0];
      tx_msg_d.info     = mask_info;
    end else if (load_rep) begin
      tx_msg_d.info = prev_info_q;
    end else if (load_rsp) begin
      tx_msg_d.info = result_info_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
    end else if (load_req || load_rsp || load_te || load_rep) begin
      tx_valid_q <= 1'b1;
    end else if (sb_tx.ready) begin
      tx_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_req || load_rsp || load_te || load_rep) begin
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
  assign rsp_mod_o       = rep_pend_q ? rep_cnt_q[1:0] : rsp_cnt_q[1:0];
  assign prev_state_o    = prev_state_q;
  assign prev_valid_o    = prev_valid_q;
  assign rep_active_o    = rep_pend_q;
  assign pend_take_o     = pend_take;
  assign pend_info_o     = pend_info_q;
  assign pend_valid_o    = pend_q;
  assign pend_state_o    = pend_state_q;
  assign msg_wait_o      = in_xchg && !(part_rsp_done && part_req_q);
  assign sbinit_rep_ok_o = (state_i == LT_MB_PARAM) && !part_req_q && !rep_seen_q;

endmodule
