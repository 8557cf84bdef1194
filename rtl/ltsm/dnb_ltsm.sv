// dnb_ltsm: link training state machine (link training section): trains the mainband over the
// sideband and keeps the link's physical state (ACTIVE, RETRAIN, L1, L2, TRAINERROR).
//
// Function: every state from SBINIT to LINKINIT, RETRAIN, L1 and L2 is an exchange substate
//   (dnb_ltsm_xchg: request, response once the partner's request and the local work are
//   there, exit ExitDelay cycles after both responses). Received messages are classified by
//   dnb_ltsm_msg: for the current state acted on; for a later state held, or remembered while
//   a response is missing; for an earlier state dropped (ERR_SB_STALE) or answered again.
//   dnb_ltsm_rate keeps rate, width, reversal and the PLL relock wait; dnb_ltsm_lanes the lanes;
//   dnb_ltsm_timer the substate timeout (CTRL.TRAIN_TIMEOUT, also the TRAINERROR dwell);
//   dnb_ltsm_out the PHY setup and RDI state. This module: state register, next-state logic,
//   context flags, events. An L1/L2 entry exchange is left for RETRAIN on RDI_REQ_RETRAIN.
// Latency: PHY, front-end, RDI and status outputs are registered, one cycle after the state.
//   Training messages leave through a one-entry register one or more cycles after the
//   condition that sends them.
// Link health: the PHY's deskew_fail in ACTIVE (deskew, lock or valid framing lost) starts a
//   retrain. fe.pll_lock and fe.rx_clk_lock pass through dnb_tech_sync here only (to the PHY).
// Handshakes: sb_tx and sb_rx are valid/ready (dnb_sb_msg_if); a loaded message stays until
//   taken, across state changes. rdi.state_req is a level held by the adapter until
//   rdi.state_sts answers. csr.ctrl.retrain_req is a one-cycle pulse.
module dnb_ltsm #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Link clock and reset (synchronous, active low)
    input logic                clk_i,
    input logic                rst_ni,
    // Logical PHY control and results
          dnb_phy_ctrl_if.ltsm phy,
    // Front end: rate, PLL lock, equalization, forwarded clock lock
          dnb_fe_if.ltsm       fe,
    // RDI state request from the adapter, state, rate and width to it
          dnb_rdi_if.ltsm      rdi,
    // Training sideband messages: transmit and receive queues
          dnb_sb_msg_if.src    sb_tx,
          dnb_sb_msg_if.dst    sb_rx,
    // Control fields, status and events
          dnb_csr_if.ltsm      csr
);
  import dnb_pkg::*;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  localparam int unsigned TimerBits = 24;
  localparam int unsigned ErrTimeout = int'(ERR_TRAIN_TIMEOUT);
  localparam int unsigned ErrFail = int'(ERR_TRAIN_FAIL);
  localparam int unsigned ErrStale = int'(ERR_SB_STALE);
  localparam int unsigned ErrParam = int'(ERR_PARAM_MISMATCH);
  localparam int unsigned CntRetrain = int'(CNT_RETRAIN);

  if (M > 4) begin : g_chk_modules
    $error("dnb_ltsm: at most 4 modules (info[3:0] per-module fields)");
  end

  typedef logic [M-1:0][PL-1:0] mask_t;

  // State ------------------------------------------------------------------------------------
  ltsm_state_e                 state_q;
  ltsm_state_e                 state_d;
  ltsm_state_e                 xchg_next;
  logic                        xchg_fail;
  logic                        state_chg;
  logic                        go;  // a transition other than timeout or failure
  logic                        entry_q;  // first cycle in state_q
  logic                        in_xchg;  // state_q has a request/response exchange
  logic                        timed;  // the substate timer applies
  logic                        to_timeout;
  logic                        to_fail;
  logic                        param_exit;  // SBINIT or MB_PARAM exit (parameter checks)
  // Head of the receive queue
  logic                        act;
  logic                        act_rsp;
  logic        [         31:0] act_info;
  logic        [         63:0] act_data;
  logic                        act_req_evt;
  logic                        act_rsp_evt;
  logic                        stale_evt;
  logic                        dup_evt;
  logic                        te_evt;
  logic                        early_req_evt;
  logic                        te_idle_evt;
  logic                        head_hold;
  logic                        trig_retrain;
  logic                        trig_speedidle;
  logic                        trig_retrain_head;
  logic                        trig_speedidle_head;
  logic                        msg_wait;
  logic                        sbinit_rep_ok;
  logic                        pend_take;
  logic        [         31:0] pend_info;
  logic                        pend_valid;
  ltsm_state_e                 pend_state;
  logic                        req_evt;  // partner's request of this state: head or remembered
  logic        [         31:0] req_info;
  logic                        trig_sbinit;
  logic                        repeat_evt;
  logic                        restart_evt;
  ltsm_state_e                 head_state;
  ltsm_state_e                 prev_state;
  logic                        prev_valid;
  logic                        rep_active;
  logic                        rate_step;
  // Exchange
  logic                        local_ok;
  logic                        exit_ok;
  logic                        part_req;
  logic        [         31:0] part_req_info;
  logic        [         31:0] part_rsp_info;
  logic        [         31:0] result_info;
  logic        [          1:0] rsp_mod;
  logic        [        M-1:0] rev_fail;
  // PHY setup pulses and result timing
  logic                        deskew_start;
  logic                        lfsr_reset;
  logic                        armed;
  // Rate, width, reversal
  logic        [          1:0] local_max_rate;
  logic        [          1:0] agreed_rate;
  logic                        agreed_half;
  logic                        param_bad;
  logic        [          1:0] narrow;
  logic        [          1:0] link_modules;
  logic        [        M-1:0] mod_act;  // modules the link uses
  logic        [        M-1:0] clk_lock_act;  // forwarded clocks locked, unused modules as locked
  mask_t                       cmp_err_act;  // compare errors of the modules the link uses
  logic        [          1:0] cur_rate;
  logic        [          1:0] fe_rate;
  logic                        half_width;
  logic        [        M-1:0] half_upper;
  logic        [        M-1:0] cand_upper;
  logic        [        M-1:0] reverse;
  logic                        relock_done;
  logic                        relock_expired;
  logic                        clk_done;
  logic        [        M-1:0] clk_trk;
  logic        [        M-1:0] vld_spare_ok;
  logic        [        M-1:0] rx_vld_spare_q;  // valid repair, receive direction
  logic        [        M-1:0] tx_vld_spare_q;  // valid repair, transmit direction
  // Substate timer
  logic                        train_expired;
  logic        [TimerBits-1:0] train_count;
  // Lane masks
  mask_t                       rx_fail;
  mask_t                       tx_fail;
  logic                        local_good;
  logic                        part_good;
  logic                        full_ok;
  logic                        half_ok;
  logic        [       PL-1:0] rsp_mask;
  logic        [       PL-1:0] part_mask;
  logic        [         79:0] part_mask_ext;
  logic                        local_half;
  // Status and events
  ltsm_state_e                 fail_state_q;
  logic                        retrain_flag_q;
  logic                        retrain_by_adapter_q;
  logic        [          3:0] tx_eq_q;
  logic        [          3:0] rx_eq_q;
  logic        [  NUM_ERR-1:0] err_q;
  logic        [  NUM_CNT-1:0] cnt_q;

  // Lock status from the analog front end, brought into the link clock before any use: the
  // only synchronizers of these signals in the block; the PHY's link health monitor reads
  // the same copies (phy.pll_lock, phy.clk_lock).
  logic        [        M-1:0] clk_lock_sync;
  logic                        pll_lock_sync;

  for (genvar m = 0; m < M; m++) begin : g_lock_sync
    dnb_tech_sync u_clk_lock_sync (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (fe.rx_clk_lock[m]),
        .q_o   (clk_lock_sync[m])
    );
  end

  dnb_tech_sync u_pll_lock_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (fe.pll_lock),
      .q_o   (pll_lock_sync)
  );

  // =========================================================================================
  // State register: reset and load only.
  // =========================================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= LT_RESET;
      entry_q <= 1'b1;
    end else begin
      state_q <= state_d;
      entry_q <= state_chg;
    end
  end

  assign state_chg = go || to_timeout || to_fail;
  assign in_xchg   = (state_q inside {[LT_SBINIT : LT_LINKINIT]})
                     || (state_q inside {LT_RETRAIN, LT_L1, LT_L2});
  assign timed = in_xchg && !((state_q inside {LT_L1, LT_L2}) && exit_ok);

  // =========================================================================================
  // Receive queue head
  // =========================================================================================
  dnb_ltsm_msg u_msg (
      .rx              (sb_rx),
      .state_i         (state_q),
      .prev_state_i    (prev_state),
      .prev_valid_i    (prev_valid),
      .stall_i         (pend_take),
      .msg_wait_i      (msg_wait),
      .sbinit_rep_ok_i (sbinit_rep_ok),
      .act_o           (act),
      .act_rsp_o       (act_rsp),
      .act_info_o      (act_info),
      .act_data_o      (act_data),
      .stale_o         (stale_evt),
      .dup_o           (dup_evt),
      .repeat_o        (repeat_evt),
      .restart_o       (restart_evt),
      .te_o            (te_evt),
      .early_req_o     (early_req_evt),
      .te_idle_o       (te_idle_evt),
      .hold_o          (head_hold),
      .trig_retrain_o  (trig_retrain_head),
      .trig_speedidle_o(trig_speedidle_head),
      .trig_sbinit_o   (trig_sbinit),
      .head_state_o    (head_state)
  );

  assign act_req_evt = act && !act_rsp;
  assign act_rsp_evt = act && act_rsp;
  // The remembered request is taken in the entry cycle, while the head waits (stall), so the
  // two never come in one cycle.
  assign req_evt = act_req_evt || pend_take;
  assign req_info = pend_take ? pend_info : act_info;
  // A remembered RETRAIN request ends ACTIVE (or L1 after its exchange) like a held one; a
  // remembered MT_SPEEDIDLE request ends L1.
  assign trig_retrain = trig_retrain_head
                        || (pend_valid && (pend_state == LT_RETRAIN)
                            && (state_q inside {LT_ACTIVE, LT_L1}));
  assign trig_speedidle = trig_speedidle_head
                          || (pend_valid && (pend_state == LT_MT_SPEEDIDLE) && (state_q == LT_L1));
  // Typed views of the exchanged info fields (formats section, sideband message set).
  lt_info_mask_t    act_mask_info;
  lt_info_version_t part_rsp_version;
  lt_info_modules_t loc_modules;
  lt_info_modules_t part_rsp_modules;
  lt_info_flag_t    loc_flag;
  lt_info_flag_t    part_rsp_flag;
  lt_info_flag_t    part_req_flag;

  assign act_mask_info    = act_info;
  assign part_rsp_version = part_rsp_info;
  assign loc_modules      = result_info;
  assign part_rsp_modules = part_rsp_info;
  assign loc_flag         = result_info;
  assign part_rsp_flag    = part_rsp_info;
  assign part_req_flag    = part_req_info;

  assign part_mask_ext    = {act_mask_info.mask_hi, act_data};
  assign part_mask        = part_mask_ext[PL-1:0];

  // =========================================================================================
  // Exchange flags, local work and the transmit message register
  // =========================================================================================
  // The modules the link uses (the ones both dies have, from MB_PARAM on): a module without
  // a partner never locks its clock or matches a pattern, and is left out of every verdict.
  for (genvar m = 0; m < M; m++) begin : g_rev_fail
    assign mod_act[m]      = (m <= int'(link_modules));
    assign rev_fail[m]     = mod_act[m] && (|phy.rev_err_mask[m]);
    assign clk_lock_act[m] = clk_lock_sync[m] || !mod_act[m];
    assign cmp_err_act[m]  = mod_act[m] ? phy.cmp_err_mask[m] : '0;
  end

  dnb_ltsm_xchg #(
      .CFG(CFG)
  ) u_xchg (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .state_i             (state_q),
      .entry_i             (entry_q),
      .state_chg_i         (state_chg),
      .fail_state_i        (fail_state_q),
      .act_req_i           (act_req_evt),
      .act_rsp_i           (act_rsp_evt),
      .act_info_i          (act_info),
      .repeat_i            (repeat_evt),
      .early_req_i         (early_req_evt),
      .early_state_i       (head_state),
      .te_idle_i           (te_idle_evt),
      .resend_period_i     (csr.ctrl.resend_period),
      .armed_i             (armed),
      .cmp_words_i         (phy.cmp_words),
      .pattern_words_i     (csr.ctrl.pattern_words),
      .link_modules_i      (link_modules),
      .vld_ok_i            (phy.vld_ok | ~mod_act),
      .vld_spare_ok_i      (vld_spare_ok),
      .rev_detect_i        (phy.rev_detect),
      .rev_fail_i          (rev_fail),
      .deskew_done_i       (phy.deskew_done),
      .deskew_fail_i       (phy.deskew_fail),
      .rx_clk_lock_i       (clk_lock_act),
      .clk_done_i          (clk_done),
      .relock_done_i       (relock_done),
      .local_max_rate_i    (local_max_rate),
      .half_width_cap_i    (csr.ctrl.half_width_cap),
      .agreed_rate_i       (agreed_rate),
      .agreed_half_i       (agreed_half),
      .cur_rate_i          (cur_rate),
      .local_good_i        (local_good),
      .local_half_i        (local_half),
      .retrain_by_adapter_i(retrain_by_adapter_q),
      .rsp_mask_i          (rsp_mask),
      .prev_state_o        (prev_state),
      .prev_valid_o        (prev_valid),
      .rep_active_o        (rep_active),
      .pend_take_o         (pend_take),
      .pend_info_o         (pend_info),
      .pend_valid_o        (pend_valid),
      .pend_state_o        (pend_state),
      .msg_wait_o          (msg_wait),
      .sbinit_rep_ok_o     (sbinit_rep_ok),
      .local_ok_o          (local_ok),
      .exit_ok_o           (exit_ok),
      .part_req_o          (part_req),
      .part_req_info_o     (part_req_info),
      .part_rsp_info_o     (part_rsp_info),
      .result_info_o       (result_info),
      .rsp_mod_o           (rsp_mod),
      .sb_tx               (sb_tx)
  );

  // Half width when the failed lanes of some module exceed the spares.
  assign local_half = half_width || !full_ok;

  // =========================================================================================
  // Next state: exchange exits (both responses done), by substate.
  // =========================================================================================
  always_comb begin : p_next_xchg
    xchg_next = state_q;
    xchg_fail = 1'b0;
    unique case (state_q)
      LT_SBINIT: begin
        // The partner's sideband protocol version (in its response; a remembered early
        // request keeps no fields) must be this die's.
        xchg_next = LT_MB_PARAM;
        xchg_fail = (part_rsp_version.version != LT_SB_VERSION);
      end
      LT_MB_PARAM: begin
        xchg_next = LT_MB_CAL;
        xchg_fail = param_bad;
      end
      LT_MB_CAL:       xchg_next = LT_MB_REPAIRCLK;
      LT_MB_REPAIRCLK: begin
        xchg_next = LT_MB_REPAIRVAL;
        xchg_fail = !((&(loc_modules.per_module[M-1:0] | ~mod_act))
                      && (&(part_rsp_modules.per_module[M-1:0] | ~mod_act)));
      end
      LT_MB_REPAIRVAL: begin
        xchg_next = LT_MB_REVERSAL;
        xchg_fail = !((&(loc_modules.per_module[M-1:0] | ~mod_act))
                      && (&(part_rsp_modules.per_module[M-1:0] | ~mod_act)));
      end
      LT_MB_REVERSAL:  xchg_next = LT_MB_REPAIRMB;
      LT_MB_REPAIRMB: begin
        xchg_next = LT_MT_SPEEDIDLE;
        xchg_fail = !half_ok;
      end
      LT_MT_SPEEDIDLE: xchg_next = LT_MT_DESKEW;
      LT_MT_DESKEW: begin
        xchg_next = LT_MT_DATATRAIN;
        xchg_fail = !(loc_flag.flag && part_rsp_flag.flag);
      end
      LT_MT_DATATRAIN: xchg_next = LT_MT_LINKSPEED;
      LT_MT_LINKSPEED: begin
        // Both dies hold both lane findings, so both take the same branch.
        if (local_good && part_req_flag.flag) begin
          xchg_next = LT_LINKINIT;
        end else if (half_ok) begin
          xchg_next = LT_MT_REPAIR;
        end else if (cur_rate != 2'd0) begin
          xchg_next = LT_MT_SPEEDIDLE;
        end else begin
          xchg_fail = 1'b1;
        end
      end
      LT_MT_REPAIR:    xchg_next = LT_MT_SPEEDIDLE;
      LT_LINKINIT:     xchg_next = LT_ACTIVE;
      LT_RETRAIN:      xchg_next = LT_MT_SPEEDIDLE;
      default:         xchg_next = state_q;
    endcase
  end

  // Next state: resting states, exchange exits, then timeout and failure override. go marks a
  // transition, so the state change is an OR of conditions rather than a compare of the
  // next state with the current one (every branch taken leads to another state).
  always_comb begin : p_next_state
    state_d    = state_q;
    go         = 1'b0;
    to_timeout = 1'b0;
    to_fail    = 1'b0;
    unique case (state_q)
      LT_RESET: begin
        if (csr.ctrl.link_en && (rdi.state_req != RDI_REQ_RESET)) begin
          state_d = LT_SBINIT;
          go      = 1'b1;
        end
      end
      LT_ACTIVE: begin
        if (rdi.state_req == RDI_REQ_RESET) begin
          state_d = LT_RESET;
          go      = 1'b1;
        end else if ((rdi.state_req == RDI_REQ_RETRAIN) || csr.ctrl.retrain_req
                     || trig_retrain || phy.deskew_fail) begin
          // deskew_fail in ACTIVE: the PHY's link health monitor lost the receiver.
          state_d = LT_RETRAIN;
          go      = 1'b1;
        end else if (rdi.state_req == RDI_REQ_L1) begin
          state_d = LT_L1;
          go      = 1'b1;
        end else if (rdi.state_req == RDI_REQ_L2) begin
          state_d = LT_L2;
          go      = 1'b1;
        end
      end
      LT_L1: begin
        if (rdi.state_req == RDI_REQ_RESET) begin
          state_d = LT_RESET;
          go      = 1'b1;
        end else if (!exit_ok && (rdi.state_req == RDI_REQ_RETRAIN)) begin
          // The adapter gave up an entry the partner never joined (PHY entry time-out).
          state_d = LT_RETRAIN;
          go      = 1'b1;
        end else if (exit_ok) begin
          if (!part_rsp_flag.flag) begin
            state_d = LT_ACTIVE;  // partner refused
            go      = 1'b1;
          end else if (trig_retrain) begin
            state_d = LT_RETRAIN;
            go      = 1'b1;
          end else if ((rdi.state_req == RDI_REQ_ACTIVE) || trig_speedidle) begin
            state_d = LT_MT_SPEEDIDLE;
            go      = 1'b1;
          end
        end
      end
      LT_L2: begin
        if ((rdi.state_req == RDI_REQ_RESET) || trig_sbinit) begin
          state_d = LT_RESET;
          go      = 1'b1;
        end else if (!exit_ok && (rdi.state_req == RDI_REQ_RETRAIN)) begin
          state_d = LT_RETRAIN;
          go      = 1'b1;
        end
      end
      LT_TRAINERROR: begin
        if (train_expired) begin
          state_d = LT_RESET;
          go      = 1'b1;
        end
      end
      default: begin
        if (exit_ok) begin
          if (xchg_fail) begin
            to_fail = 1'b1;
          end else begin
            state_d = xchg_next;
            go      = 1'b1;
          end
        end
      end
    endcase
    if (timed && train_expired && !go && !to_fail) begin
      to_timeout = 1'b1;
    end
    if (te_evt) begin
      to_fail = !to_timeout;
    end
    if (to_timeout || to_fail) begin
      state_d = LT_TRAINERROR;
    end
    // The partner restarted its training (its SBINIT request, remembered): start over from
    // RESET, which goes on to SBINIT and answers the remembered request there.
    if (restart_evt) begin
      state_d    = LT_RESET;
      go         = 1'b1;
      to_timeout = 1'b0;
      to_fail    = 1'b0;
    end
  end

  assign param_exit = (state_q inside {LT_SBINIT, LT_MB_PARAM}) && exit_ok;

  // =========================================================================================
  // Substate timer (also the TRAINERROR dwell)
  // =========================================================================================
  dnb_ltsm_timer #(
      .WIDTH(TimerBits)
  ) u_train_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (state_chg),
      .limit_i  (csr.ctrl.train_timeout),
      .expired_o(train_expired),
      .count_o  (train_count)
  );

  // =========================================================================================
  // Rate, width, reversal and the PLL relock wait
  // =========================================================================================
  dnb_ltsm_rate #(
      .CFG(CFG)
  ) u_rate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .state_i         (state_q),
      .state_d_i       (state_d),
      .entry_i         (entry_q),
      .state_chg_i     (state_chg),
      .act_req_i       (req_evt),
      .act_info_i      (req_info),
      .part_req_half_i (part_req_flag.flag),
      .part_rsp_rev_i  (part_rsp_modules.per_module[M-1:0]),
      .local_half_i    (local_half),
      .half_upper_i    (cand_upper),
      .rate_cap_i      (csr.ctrl.rate_cap),
      .half_width_cap_i(csr.ctrl.half_width_cap),
      .relock_time_i   (csr.ctrl.relock_time),
      .pll_lock_i      (pll_lock_sync),
      .local_max_rate_o(local_max_rate),
      .agreed_rate_o   (agreed_rate),
      .agreed_half_o   (agreed_half),
      .param_bad_o     (param_bad),
      .narrow_o        (narrow),
      .link_modules_o  (link_modules),
      .cur_rate_o      (cur_rate),
      .fe_rate_o       (fe_rate),
      .half_width_o    (half_width),
      .half_upper_o    (half_upper),
      .reverse_o       (reverse),
      .relock_done_o   (relock_done),
      .relock_expired_o(relock_expired)
  );

  // A rate step down (MT_LINKSPEED to MT_SPEEDIDLE) restores the masks and width found in
  // MB_REPAIRMB: lanes that failed at the higher rate get another chance at the lower one.
  assign rate_step = state_chg && (state_q == LT_MT_LINKSPEED) && (state_d == LT_MT_SPEEDIDLE);

  // =========================================================================================
  // Lane masks and decisions
  // =========================================================================================
  dnb_ltsm_lanes #(
      .CFG(CFG)
  ) u_lanes (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(state_q == LT_RESET),
      .rm_local_load_i(local_ok && (state_q == LT_MB_REPAIRMB)),
      .rm_part_load_i(act_rsp_evt && (state_q == LT_MB_REPAIRMB)),
      .dt_clear_i(state_chg && (state_d == LT_MT_DATATRAIN)),
      .dt_local_load_i(local_ok && (state_q == LT_MT_DATATRAIN)),
      .dt_part_load_i(act_rsp_evt && (state_q == LT_MT_DATATRAIN)),
      .cmp_err_mask_i(cmp_err_act),
      .rx_vld_spare_i(rx_vld_spare_q),
      .tx_vld_spare_i(tx_vld_spare_q),
      .part_mod_i(act_mask_info.module_idx),
      .part_mask_i(part_mask),
      .apply_rm_i     ((state_chg && (state_q == LT_MB_REPAIRMB) && (state_d == LT_MT_SPEEDIDLE))
                       || rate_step),
      .apply_dt_i(state_chg && (state_q == LT_MT_REPAIR) && (state_d == LT_MT_SPEEDIDLE)),
      .cand_rm_i(state_q == LT_MB_REPAIRMB),
      .rsp_mod_i(rsp_mod),
      .rsp_dt_i((state_q == LT_MT_DATATRAIN) || (rep_active && (prev_state == LT_MT_DATATRAIN))),
      .rsp_mask_o(rsp_mask),
      .rx_fail_o(rx_fail),
      .tx_fail_o(tx_fail),
      .local_good_o(local_good),
      .part_good_o(part_good),
      .full_ok_o(full_ok),
      .half_ok_o(half_ok),
      .half_upper_o(cand_upper)
  );


  // =========================================================================================
  // =========================================================================================
  // Context flags
  // =========================================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fail_state_q         <= LT_RESET;
      retrain_flag_q       <= 1'b0;
      retrain_by_adapter_q <= 1'b0;
    end else begin
      if (to_timeout || to_fail) begin
        fail_state_q <= state_q;
      end
      if (state_chg) begin
        if ((state_d == LT_RETRAIN) || ((state_q == LT_L1) && (state_d == LT_MT_SPEEDIDLE))) begin
          retrain_flag_q <= 1'b1;
        end else if (state_d inside {LT_ACTIVE, LT_RESET, LT_TRAINERROR}) begin
          retrain_flag_q <= 1'b0;
        end
      end
      if (state_chg && (state_d == LT_RETRAIN)) begin
        retrain_by_adapter_q <= (rdi.state_req == RDI_REQ_RETRAIN);
      end
    end
  end

  // =========================================================================================
  // PHY setup and RDI state per state
  // =========================================================================================
  dnb_ltsm_out #(
      .CFG(CFG)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (state_q),
      .entry_i       (entry_q),
      .state_chg_i   (state_chg),
      .act_req_i     (req_evt),
      .part_req_i    (part_req),
      .exit_ok_i     (exit_ok),
      .part_accept_i (part_rsp_flag.flag),
      .retrain_flag_i(retrain_flag_q),
      .reverse_i     (reverse),
      .tx_mode_o     (phy.tx_mode),
      .tx_pat_o      (phy.tx_pat),
      .rx_pat_o      (phy.rx_pat),
      .cmp_start_o   (phy.cmp_start),
      .deskew_start_o(deskew_start),
      .lfsr_reset_o  (lfsr_reset),
      .reverse_o     (phy.reverse),
      .armed_o       (armed),
      .pm_entry_o    (phy.pm_entry),
      .state_sts_o   (rdi.state_sts)
  );

  // A lane ID compare (MB_REVERSAL, MB_REPAIRMB) that never started although the partner sends
  // the pattern (its request came) found at most a quarter of some module's lanes, fewer than
  // half width needs: its timeout is a training failure, no usable lanes left.
  logic no_lanes;

  assign no_lanes = (state_q inside {LT_MB_REVERSAL, LT_MB_REPAIRMB}) && part_req &&
                    (phy.cmp_words == '0);

  // Equalization presets, error and counter events: registered.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_eq_q <= '0;
      rx_eq_q <= '0;
      err_q   <= '0;
      cnt_q   <= '0;
    end else begin
      tx_eq_q           <= csr.ctrl.tx_eq_preset;
      rx_eq_q           <= csr.ctrl.rx_eq_preset;
      err_q             <= '0;
      err_q[ErrTimeout] <= to_timeout && !no_lanes;
      // A failed exit of SBINIT or MB_PARAM is a parameter mismatch (sideband version, lanes
      // or spares); other failures are training failures.
      err_q[ErrFail]    <= (to_fail && !(param_exit && xchg_fail)) || (to_timeout && no_lanes);
      err_q[ErrParam]   <= to_fail && param_exit && xchg_fail;
      err_q[ErrStale]   <= stale_evt;
      cnt_q             <= '0;
      cnt_q[CntRetrain] <= state_chg && (state_d == LT_RETRAIN);
    end
  end

  assign phy.deskew_start = deskew_start;
  assign phy.fail_mask    = rx_fail;
  assign phy.tx_fail_mask = tx_fail;
  assign phy.half_width   = half_width;
  assign phy.half_upper   = half_upper;
  assign phy.rate         = fe_rate;
  assign phy.lfsr_reset   = lfsr_reset;
  assign phy.narrow       = narrow;
  assign phy.link_modules = link_modules;
  assign phy.pll_lock     = pll_lock_sync;
  assign phy.clk_lock     = clk_lock_sync;

  assign fe.rate          = fe_rate;
  // Valid repair: the spare copy on the last link lane passed PAT_VALID (no error count above
  // the limit on that lane).
  for (genvar m = 0; m < M; m++) begin : g_vld_spare
    assign vld_spare_ok[m] = !cmp_err_act[m][PL-1];
  end

  // Taken when MB_REPAIRVAL is left: this receiver's own finding and the partner's report.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_q == LT_RESET)) begin
      rx_vld_spare_q <= '0;
      tx_vld_spare_q <= '0;
    end else if (state_chg && (state_q == LT_MB_REPAIRVAL) && (state_d == LT_MB_REVERSAL)) begin
      rx_vld_spare_q <= loc_modules.failed[M-1:0];
      tx_vld_spare_q <= part_rsp_modules.failed[M-1:0];
    end
  end

  assign phy.rx_vld_spare = rx_vld_spare_q;
  assign phy.tx_vld_spare = tx_vld_spare_q;

  // Forwarded-clock wait and clock repair (MB_REPAIRCLK, MT_SPEEDIDLE).
  dnb_ltsm_clk #(
      .M(M)
  ) u_clk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .state_i      (state_q),
      .state_chg_i  (state_chg),
      .relock_done_i(relock_done),
      .part_req_i   (part_req),
      .relock_time_i(csr.ctrl.relock_time),
      .clk_lock_i   (clk_lock_act),
      .clk_done_o   (clk_done),
      .rx_clk_trk_o (clk_trk)
  );

  assign fe.rx_clk_trk = clk_trk;

  for (genvar m = 0; m < M; m++) begin : g_eq
    assign fe.tx_eq[m] = tx_eq_q;
    assign fe.rx_eq[m] = rx_eq_q;
  end

  assign rdi.rate            = cur_rate;
  assign rdi.half_width      = half_width;

  assign csr.ltsm_state      = state_q;
  assign csr.ltsm_rate       = cur_rate;
  assign csr.ltsm_half_width = half_width;
  assign csr.ltsm_reversed   = reverse;
  assign csr.ltsm_lane_fail  = rx_fail;
  assign csr.ltsm_err        = err_q;
  assign csr.ltsm_cnt        = cnt_q;

  // Read by the bound checker only.
  logic unused_chk;
  assign unused_chk = ^{train_count, head_state, head_hold, part_good, dup_evt,
                        result_info, part_req_info, part_rsp_info, part_mask_ext,
                        act_mask_info.rsvd, part_rsp_version.rsvd, loc_modules.rsvd,
                        part_rsp_modules.rsvd,
                        loc_flag.rsvd, part_rsp_flag.rsvd, part_req_flag.rsvd, relock_expired};

endmodule
