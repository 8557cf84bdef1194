// dnb_ltsm_chk: assertions for dnb_ltsm, bound from dnb_ltsm_bind.
//
// Checks: the state is a legal encoding and exactly one state group (exchange substate, RESET,
//   ACTIVE, TRAINERROR) holds; the state change flag matches the next state; the training
//   transmit queue holds valid with a stable message until ready and carries the training
//   class only; the receive queue head is classified exactly one way (silently dropped only as
//   the previous exchange state's response), popped only when present and not held, acted on
//   only in the exchange substate its substate index names, remembered as early only for a
//   state the partner may be in ahead, SBINIT in RESET/TRAINERROR, L1/L2 in ACTIVE or a
//   restart; held only in ACTIVE and L2, in the cycle a remembered request is taken, or with
//   the partner's request and response there (no held head keeps a missing message away);
//   a partner's TRAINERROR message leads to TRAINERROR; RESET is left only for SBINIT,
//   TRAINERROR only for RESET, ACTIVE entered only from LINKINIT or L1; PHY pulses one cycle;
//   the PM entry window open after this die's L1/L2 response, only in a timed L1/L2 exchange.
// Early messages (link training section): a response is loaded only in the state its opcode
//   names, after that state's first cycle, once the partner's request for it was popped in it
//   or a request remembered as early was taken at its entry. Requests received and remembered
//   are tracked here from the queue handshake and head classification, not from the design's
//   exchange flags.
// Latency and handshakes: none; input-only module.
module dnb_ltsm_chk (
    // Link clock and reset
    input logic                        clk_i,
    input logic                        rst_ni,
    // State
    input dnb_pkg::ltsm_state_e        state_q,
    input dnb_pkg::ltsm_state_e        state_d,
    input logic                        state_chg,
    input logic                        in_xchg,
    // Training transmit queue
    input logic                        tx_valid,
    input logic                        tx_ready,
    input dnb_pkg::sb_msg_t            tx_msg,
    // Training receive queue and the head classification
    input logic                        rx_valid,
    input logic                        rx_ready,
    input logic                        rx_rsp,
    input dnb_pkg::ltsm_state_e        head_state,
    input logic                        act,
    input logic                        stale,
    input logic                        dup,
    input dnb_pkg::ltsm_state_e        prev_state,
    input logic                        prev_valid,
    input logic                        te,
    input logic                        early_req,
    input logic                        te_idle,
    input logic                        hold,
    input logic                        repeat_req,
    // The partner's request or response of the current exchange state is still missing
    input logic                        msg_wait,
    // PHY pulses
    input logic                        deskew_start,
    input logic                        lfsr_reset,
    // PM entry window to the PHY, with the transmit mode; exchange done, substate timer running
    input logic                        pm_entry,
    input dnb_pkg::phy_tx_mode_e       tx_mode,
    input logic                        exit_ok,
    input logic                        timed,
    // Transmit register load: a response, and the message loaded
    input logic                        entry_q,
    input logic                        load_rsp,
    input logic                        load_rep,
    input logic                  [7:0] load_opcode
);
  import dnb_pkg::*;

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q <= LT_TRAINERROR)
  else $error("dnb_ltsm: illegal state encoding");

  a_one_state_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
      {in_xchg, state_q == LT_RESET, state_q == LT_ACTIVE, state_q == LT_TRAINERROR}
  ))
  else $error("dnb_ltsm: not exactly one state group");

  a_state_chg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_chg == (state_d != state_q))
  else $error("dnb_ltsm: state change flag does not match the next state");

  a_tx_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_msg
  ))
  else $error("dnb_ltsm: training message dropped or changed before ready");

  a_tx_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_valid |-> tx_msg.mclass == SBC_TRAIN)
  else $error("dnb_ltsm: transmit message not of the training class");

  a_rx_pop_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_ready |-> rx_valid && !hold)
  else $error("dnb_ltsm: receive queue popped without a head or with a held head");

  a_rx_one_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_valid |-> $onehot(
      {act, stale, dup, te, early_req, te_idle, hold, repeat_req}
  ))
  else $error("dnb_ltsm: receive head not classified exactly one way");

  a_dup_prev_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dup |-> rx_rsp && prev_valid && (head_state == prev_state))
  else $error("dnb_ltsm: message dropped silently that is not the previous state's response");

  a_act_in_its_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    act |-> in_xchg && (head_state == state_q))
  else $error("dnb_ltsm: message acted on in a state that does not accept it");

  // States the partner may be in ahead of this die (training order of the link training
  // section), written out here apart from the design's classification.
  logic ahead_ok;

  always_comb begin : p_ahead_ok
    ahead_ok = 1'b0;
    if ((state_q inside {[LT_SBINIT : LT_LINKINIT]}) && (head_state > state_q)
        && (head_state <= LT_LINKINIT)) begin
      ahead_ok = 1'b1;
    end
    if ((state_q inside {LT_MT_LINKSPEED, LT_MT_REPAIR, LT_RETRAIN, LT_L1})
        && (head_state == LT_MT_SPEEDIDLE)) begin
      ahead_ok = 1'b1;
    end
    if ((state_q == LT_LINKINIT) && (head_state inside {LT_RETRAIN, LT_L1, LT_L2})) begin
      ahead_ok = 1'b1;
    end
    if ((state_q == LT_L1) && (head_state == LT_RETRAIN)) begin
      ahead_ok = 1'b1;
    end
  end

  a_early_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    early_req |-> !rx_rsp
                  && (((state_q inside {LT_RESET, LT_TRAINERROR}) && (head_state == LT_SBINIT))
                      || ((state_q == LT_ACTIVE) && (head_state inside {LT_L1, LT_L2}))
                      || ahead_ok
                      || (!(state_q inside {LT_RESET, LT_TRAINERROR, LT_SBINIT, LT_L2})
                          && (head_state == LT_SBINIT) && (state_d == LT_RESET))))
  else $error("dnb_ltsm: early request remembered in a state that does not take it");

  a_te_fails :
  assert property (@(posedge clk_i) disable iff (!rst_ni) te |-> state_d == LT_TRAINERROR)
  else $error("dnb_ltsm: partner's TRAINERROR message did not lead to TRAINERROR");

  a_reset_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == LT_RESET) && (state_d != LT_RESET) |-> state_d == LT_SBINIT)
  else $error("dnb_ltsm: RESET left for a state other than SBINIT");

  a_trainerror_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == LT_TRAINERROR) && (state_d != LT_TRAINERROR) |-> state_d == LT_RESET)
  else $error("dnb_ltsm: TRAINERROR left for a state other than RESET");

  a_active_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_d == LT_ACTIVE) && (state_q != LT_ACTIVE) |-> state_q inside {LT_LINKINIT, LT_L1})
  else $error("dnb_ltsm: ACTIVE entered from a state other than LINKINIT or L1");

  a_deskew_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deskew_start |=> !deskew_start)
  else $error("dnb_ltsm: deskew_start longer than one cycle");

  a_lfsr_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lfsr_reset |=> !lfsr_reset)
  else $error("dnb_ltsm: lfsr_reset longer than one cycle");

  // Partner's request of the current state: popped in it, or remembered early and taken at its
  // entry (the next entry to a state other than RESET ends the memory; a TRAINERROR message
  // in RESET or TRAINERROR cancels it).
  logic req_seen_q;
  logic in_xchg_or_rest;

  assign in_xchg_or_rest = !(state_q inside {LT_RESET, LT_TRAINERROR});
  logic        mem_q;
  ltsm_state_e mem_state_q;
  logic        mem_take;
  logic        mem_end;

  // ACTIVE keeps a RETRAIN, L1 or L2 request remembered in LINKINIT.
  assign mem_end  = entry_q && (state_q != LT_RESET)
                    && !((state_q == LT_ACTIVE) && (mem_state_q inside {LT_RETRAIN, LT_L1, LT_L2}));
  assign mem_take = mem_end && mem_q && (mem_state_q == state_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mem_q       <= 1'b0;
      mem_state_q <= LT_RESET;
    end else if (rx_valid && rx_ready && early_req) begin
      mem_q       <= 1'b1;
      mem_state_q <= head_state;
    end else if ((rx_valid && rx_ready && te_idle) || mem_end) begin
      mem_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || state_chg) begin
      req_seen_q <= 1'b0;
    end else if ((rx_valid && rx_ready && act && !rx_rsp && (head_state == state_q))
                 || mem_take) begin
      req_seen_q <= 1'b1;
    end
  end

  // A repeat of the previous state's responses: only after a repeated request of that state
  // was popped in the current state.
  logic        rep_seen_q;
  ltsm_state_e rep_state_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || state_chg) begin
      rep_seen_q <= 1'b0;
    end else if (rx_valid && rx_ready && repeat_req) begin
      rep_seen_q  <= 1'b1;
      rep_state_q <= head_state;
    end
  end

  a_repeat_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_rep |-> rep_seen_q && (load_opcode == sb_train_opcode(
      rep_state_q, 1'b1
  )))
  else $error("dnb_ltsm: previous state's response repeated without a repeated request");

  a_repeat_prev :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repeat_req |-> !rx_rsp && (head_state != state_q) && in_xchg_or_rest)
  else $error("dnb_ltsm: a repeat classified for the current state or in RESET/TRAINERROR");

  a_rsp_own_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_rsp |-> load_opcode == sb_train_opcode(
      state_q, 1'b1
  ))
  else $error("dnb_ltsm: response loaded in a state other than its own");

  a_rsp_after_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_rsp |-> !entry_q && req_seen_q)
  else $error("dnb_ltsm: response loaded before the partner's request reached its state");

  a_hold_rest_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold |-> (state_q inside {LT_ACTIVE, LT_L2}) || mem_take || !msg_wait)
  else $error("dnb_ltsm: receive head held in a state that waits for a response");

  // Cover: a message held at the head (partner ahead), an early request remembered.
  c_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold);
  c_remember_early :
  cover property (@(posedge clk_i) disable iff (!rst_ni) early_req);
  c_remembered_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mem_take);

  // PM entry window: the partner can end its exchange (and turn its transmitter off) once it
  // has this die's L1/L2 response, so the window must be open from then on until this die's
  // exchange is done; it is a timed wait, in data mode only.
  logic pm_rsp_q;  // this die's L1/L2 response loaded in the current state

  always_ff @(posedge clk_i) begin
    if (!rst_ni || state_chg) begin
      pm_rsp_q <= 1'b0;
    end else if (load_rsp && (state_q inside {LT_L1, LT_L2})) begin
      pm_rsp_q <= 1'b1;
    end
  end

  a_pm_entry_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pm_rsp_q && !exit_ok && !state_chg |=> pm_entry)
  else $error("dnb_ltsm: L1/L2 response sent, exchange not done, but no PM entry window");

  // The window is registered with the transmit mode: it follows the state of the cycle before.
  logic pm_timed_q;  // a timed L1/L2 exchange in the previous cycle

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pm_timed_q <= 1'b0;
    end else begin
      pm_timed_q <= (state_q inside {LT_L1, LT_L2}) && timed;
    end
  end

  a_pm_entry_where :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pm_entry |-> pm_timed_q && (tx_mode == TXM_DATA))
  else $error("dnb_ltsm: PM entry window outside a timed L1/L2 exchange in data mode");

endmodule
