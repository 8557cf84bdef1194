// dnb_ltsm_msg: head of the training receive queue, classified against the LTSM state.
//
// Function: the head message (substate index s = opcode[5:1], response bit opcode[0]) is
//   classified against the current state c and the previous state p as the link training
//   section's table says (the cases are listed at p_classify): act (s = c: popped, act_o with
//   its fields), restart (an SBINIT request where the partner cannot be in SBINIT: popped,
//   remembered and restart_o), repeat (the request of p: the partner missed this die's
//   response there; popped, repeat_o), ahead (a request of a state the partner may be in
//   ahead of this die: held at the head while this die has the partner's request and
//   response of c, popped and remembered while it waits for either, msg_wait_i), early (a
//   request a resting state remembers: popped, early_req_o), TRAINERROR
//   message (popped: te_o, or te_idle_o in RESET and TRAINERROR), duplicate (a late response
//   of p: popped and dropped silently, dup_o), stale (popped and dropped: stale_o,
//   ERR_SB_STALE), hold (left at the head: ahead requests as above, the requests that end a
//   resting state at once, reported as triggers: RETRAIN in ACTIVE or L1, MT_SPEEDIDLE in
//   L1, SBINIT in L2; and every head in a cycle of stall_i, when the remembered request is
//   taken).
// Latency: combinational from the queue head and the state registers to ready and events.
// Handshakes: rx is valid/ready; ready for every head that is not held.
module dnb_ltsm_msg (
    // Training receive queue
           dnb_sb_msg_if.dst            rx,
    // Current LTSM state; the exchange state it was entered from (prev_valid_i)
    input  dnb_pkg::ltsm_state_e        state_i,
    input  dnb_pkg::ltsm_state_e        prev_state_i,
    input  logic                        prev_valid_i,
    // The remembered request is taken in this cycle: the head waits one cycle
    input  logic                        stall_i,
    // This die still waits for the partner's request or response of the current exchange state
    input  logic                        msg_wait_i,
    // MB_PARAM before the partner's MB_PARAM request and before a repeat: an SBINIT request
    // may still be a repeat
    input  logic                        sbinit_rep_ok_i,
    // Head acted on (popped): response bit and fields
    output logic                        act_o,
    output logic                        act_rsp_o,
    output logic                 [31:0] act_info_o,
    output logic                 [63:0] act_data_o,
    // Head dropped as stale (popped); late duplicate of the previous state's response,
    // dropped without an error (popped)
    output logic                        stale_o,
    output logic                        dup_o,
    // Partner's repeated request of the previous state (popped): send that response again
    output logic                        repeat_o,
    // Partner's SBINIT request while this die trains or runs (popped and remembered as an
    // early request): the partner restarted, go to RESET
    output logic                        restart_o,
    // Partner's TRAINERROR message (popped)
    output logic                        te_o,
    // Early request to remember (its substate on head_state_o); in RESET or TRAINERROR a
    // TRAINERROR message, which cancels a remembered request
    output logic                        early_req_o,
    output logic                        te_idle_o,
    // Head held at the queue (not popped)
    output logic                        hold_o,
    // Held heads that end a resting state
    output logic                        trig_retrain_o,
    output logic                        trig_speedidle_o,
    output logic                        trig_sbinit_o,
    // Substate index of the head, for the checker
    output dnb_pkg::ltsm_state_e        head_state_o
);
  import dnb_pkg::*;

  typedef enum logic [3:0] {
    H_ACT     = 4'd0,
    H_HOLD    = 4'd1,
    H_STALE   = 4'd2,
    H_TE      = 4'd3,
    H_IGNORE  = 4'd4,
    H_EARLY   = 4'd5,
    H_REPEAT  = 4'd6,
    H_RESTART = 4'd7,
    H_DUP     = 4'd8
  } head_class_e;

  logic        [4:0] s_idx;
  logic              s_rsp;
  logic              s_valid_code;
  head_class_e       head_class;
  logic              pop;

  assign s_idx = rx.msg.opcode[5:1];
  assign s_rsp = rx.msg.opcode[0];
  assign s_valid_code = (rx.msg.mclass == SBC_TRAIN) && (rx.msg.opcode[7:6] == 2'b00)
                        && (s_idx <= 5'(LT_TRAINERROR));
  assign head_state_o = ltsm_state_e'(s_idx);

  // ---------------------------------------------------------------------------------------
  // Classification: the order of the training table, one case per state group.
  //  - restart: an SBINIT request in any state but RESET, TRAINERROR, SBINIT and L2: the
  //    partner has restarted its training. Checked before the repeat: a restarted partner
  //    taken for a repeat would wait for an SBINIT request that never comes. The one SBINIT
  //    repeat left is the first SBINIT request in MB_PARAM before the partner's MB_PARAM
  //    request (sbinit_rep_ok_i): the partner may still be in SBINIT (it missed this die's
  //    response, or resent its request just before the response reached it); a second one
  //    there is a restart;
  //  - repeat: the request of the previous exchange state (the partner resends it because
  //    this die's response was lost; it is at most one state behind);
  //  - duplicate: the response of the previous exchange state, which this die took there
  //    already (the partner answered a repeated request again); harmless, so no error;
  //  - ahead: a request of a later state that the partner may be in ahead of this die: s in
  //    (c, LINKINIT] within SBINIT..LINKINIT, plus MT_SPEEDIDLE in MT_LINKSPEED and MT_REPAIR
  //    (the loop goes round), RETRAIN, L1 and L2 in LINKINIT (the partner is in ACTIVE
  //    already), MT_SPEEDIDLE in RETRAIN, MT_SPEEDIDLE and RETRAIN in L1. Held while this
  //    die has the partner's request and response of c (it leaves c without the queue);
  //    while either is missing (lost, or the partner restarted), popped and remembered,
  //    because the partner's repeat of the missing message queues behind it;
  //  - early: the requests a resting state remembers, SBINIT in RESET or TRAINERROR, L1 or
  //    L2 in ACTIVE (a resting state has no timer, so it must not hold a message it may
  //    never act on);
  //  - hold: ahead requests as above, and the requests that end a resting state at once,
  //    RETRAIN in ACTIVE and SBINIT in L2. A response is never held: the partner responds
  //    only to this die's request, sent in the response's own state, so a response of
  //    another state is stale;
  //  - stale: every other message, including another class or a bad opcode (the sideband
  //    passes neither), and a leftover of an abandoned training.
  // ---------------------------------------------------------------------------------------
  logic is_prev_req;
  logic is_prev_rsp;
  logic in_train;
  logic is_req;
  head_class_e ahead_class;

  assign is_prev_req = prev_valid_i && !s_rsp && (s_idx == 5'(prev_state_i));
  assign is_prev_rsp = prev_valid_i && s_rsp && (s_idx == 5'(prev_state_i));
  assign in_train    = state_i inside {[LT_SBINIT : LT_LINKINIT]};
  assign is_req      = !s_rsp;
  assign ahead_class = msg_wait_i ? H_EARLY : H_HOLD;

  always_comb begin : p_classify
    head_class = H_STALE;
    if (stall_i) begin
      head_class = H_HOLD;
    end else if (!s_valid_code) begin
      head_class = H_STALE;
    end else if (s_idx == 5'(LT_TRAINERROR)) begin
      head_class = (state_i inside {LT_RESET, LT_TRAINERROR}) ? H_IGNORE : H_TE;
    end else if (!(state_i inside {LT_RESET, LT_TRAINERROR, LT_SBINIT, LT_L2})
                 && (s_idx == 5'(LT_SBINIT)) && is_req && !(is_prev_req && sbinit_rep_ok_i)) begin
      head_class = H_RESTART;
    end else if (!(state_i inside {LT_RESET, LT_TRAINERROR}) && is_prev_req) begin
      head_class = H_REPEAT;
    end else if (!(state_i inside {LT_RESET, LT_TRAINERROR}) && is_prev_rsp) begin
      head_class = H_DUP;
    end else begin
      unique case (state_i)
        LT_RESET, LT_TRAINERROR: begin
          head_class = ((s_idx == 5'(LT_SBINIT)) && is_req) ? H_EARLY : H_STALE;
        end
        LT_ACTIVE: begin
          // RETRAIN is held and ends ACTIVE at once; an L1 or L2 request waits for the
          // adapter's own request, which may never come, so it is remembered instead of
          // held (a held head would hide a TRAINERROR message behind it).
          if ((s_idx == 5'(LT_RETRAIN)) && is_req) begin
            head_class = H_HOLD;
          end else if ((s_idx inside {5'(LT_L1), 5'(LT_L2)}) && is_req) begin
            head_class = H_EARLY;
          end
        end
        LT_RETRAIN: begin
          if (s_idx == 5'(LT_RETRAIN)) begin
            head_class = H_ACT;
          end else if ((s_idx == 5'(LT_MT_SPEEDIDLE)) && is_req) begin
            head_class = ahead_class;
          end
        end
        LT_L1: begin
          if (s_idx == 5'(LT_L1)) begin
            head_class = H_ACT;
          end else if ((s_idx inside {5'(LT_MT_SPEEDIDLE), 5'(LT_RETRAIN)}) && is_req) begin
            head_class = ahead_class;
          end
        end
        LT_L2: begin
          if (s_idx == 5'(LT_L2)) begin
            head_class = H_ACT;
          end else if (s_idx == 5'(LT_SBINIT)) begin
            head_class = H_HOLD;
          end
        end
        default: begin
          // Exchange substates SBINIT..LINKINIT.
          if (s_idx == 5'(state_i)) begin
            head_class = H_ACT;
          end else if (s_rsp || !in_train) begin
            head_class = H_STALE;
          end else if ((s_idx > 5'(state_i)) && (s_idx <= 5'(LT_LINKINIT))) begin
            head_class = ahead_class;
          end else if ((s_idx == 5'(LT_MT_SPEEDIDLE))
                       && (state_i inside {LT_MT_LINKSPEED, LT_MT_REPAIR})) begin
            head_class = ahead_class;
          end else if ((state_i == LT_LINKINIT)
                       && (s_idx inside {5'(LT_RETRAIN), 5'(LT_L1), 5'(LT_L2)})) begin
            head_class = ahead_class;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pop and events
  // ---------------------------------------------------------------------------------------
  assign pop = rx.valid && (head_class != H_HOLD);
  assign rx.ready = pop;
  assign act_o = rx.valid && (head_class == H_ACT);
  assign act_rsp_o = s_rsp;
  assign act_info_o = rx.msg.info;
  assign act_data_o = rx.msg.data;
  assign stale_o = rx.valid && (head_class == H_STALE);
  assign dup_o = rx.valid && (head_class == H_DUP);
  assign te_o = rx.valid && (head_class == H_TE);
  assign hold_o = rx.valid && (head_class == H_HOLD);
  assign early_req_o = rx.valid && ((head_class == H_EARLY) || (head_class == H_RESTART));
  assign repeat_o = rx.valid && (head_class == H_REPEAT);
  assign restart_o = rx.valid && (head_class == H_RESTART);
  assign te_idle_o = rx.valid && (head_class == H_IGNORE);

  assign trig_retrain_o   = hold_o && is_req && (s_idx == 5'(LT_RETRAIN))
                            && (state_i inside {LT_ACTIVE, LT_L1});
  assign trig_speedidle_o = hold_o && is_req && (s_idx == 5'(LT_MT_SPEEDIDLE))
                            && (state_i == LT_L1);
  assign trig_sbinit_o = hold_o && (s_idx == 5'(LT_SBINIT)) && (state_i == LT_L2);

endmodule
