// dnb_lsm: adapter link state manager.
//
// Function: states of dnb_pkg::lsm_state_e. RESET waits for the PHY's RDI_ACTIVE; PARAM
//   exchanges LM_PARAM_REQ/RSP (formats offered, trained rate and receive pool per class; the
//   rate must match, the partner's pools, on partner_pool_o, must be in range) and
//   LM_ACTIVE_REQ/RSP, and enters ACTIVE when its own LM_ACTIVE_RSP is sent (receive path
//   running, link_up high); it transmits no flit until the partner's LM_ACTIVE_RSP. In ACTIVE
//   escalation, retrain_req_i or the PHY's RDI_RETRAIN lead to RETRAIN, also during a PM entry
//   (aborted); in Raw format such a retrain drops link_up and returns through PARAM. PM entry
//   (refused while pm_deny_i) stops the packer, waits (timed; LM_PM_NAK) for an empty retry
//   buffer and a drained packer (Raw: longer), exchanges LM_PM_REQ/ACK, requests RDI_REQ_L1/L2
//   (timed: then a retrain). L1 exits through RETRAIN (replay_all_o in every format); L2 and
//   LINKERROR drop link_up and return to RESET with the PHY. A protocol reset (prot_reset_i)
//   takes PARAM, ACTIVE, L1, RETRAIN to LINKERROR with LM_LINKERROR (ERR_LINK_DOWN) and holds
//   the PHY in reset from RESET until it ends. A message waits for its state or is dropped.
// Latency: outputs decode the state registers (link_up, tx_reset, stop from flops loaded with
//   the next state's decode); a message at the queue head is handled and popped at once.
// Handshakes: sb_tx is valid/ready from a holding register (message stable until ready);
//   sb_rx is popped with ready; rdi.state_req is a level held until state_sts answers.
// Reset: synchronous, to LS_RESET.
module dnb_lsm #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG              = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter int unsigned           DRAIN_CYCLES     = 4,
    // Raw: the drain also covers the TX gearbox (Raw stores no flit that an ack would clear)
    parameter int unsigned           RAW_DRAIN_CYCLES = 64
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // RDI state request and status
    dnb_rdi_if.adapter_state rdi,
    // Link-management sideband queues
    dnb_sb_msg_if.src sb_tx,
    dnb_sb_msg_if.dst sb_rx,
    // Control fields
    input logic [2:0] fmt_mask_i,  // formats offered: 0 Raw, 1 68B, 2 256B
    input logic retrain_req_i,  // pulse
    input logic [1:0] pm_req_i,  // pulse: 1 L1, 2 L2
    input logic pm_exit_i,  // pulse: leave L1 or L2
    input logic pm_deny_i,  // level: refuse PM entry (local and partner requests)
    input logic [23:0] timeout_i,  // exchange time-out in cycles (0: none)
    // Protocol layer reset (level, link clock): the die's bridges and tracker are in reset
    input logic prot_reset_i,
    // Retry engine and transmit path status
    input logic retry_empty_i,  // retry buffer holds no flit
    input logic escalate_i,  // pulse: replays without progress
    input logic tx_idle_i,  // packer holds no slot or DATA flit
    // Link state outputs
    output dnb_pkg::lsm_state_e state_o,
    output dnb_pkg::fmt_e fmt_o,
    output logic link_up_o,
    output logic link_reset_o,  // level: receive path in reset
    output logic tx_reset_o,  // level: transmit path in reset
    output logic flush_o,  // level: gearboxes empty (not ACTIVE)
    output logic stop_o,  // level: the packer takes no FDI item
    output logic replay_all_o,  // pulse: replay after a retrain
    output logic retrain_o,  // pulse: a retrain starts
    // The partner's receive pool per class (slots), from its LM_PARAM_REQ
    output logic [dnb_pkg::NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] partner_pool_o,
    output logic [dnb_pkg::NUM_ERR-1:0] err_o  // error events
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam logic [2:0] FmtSupported = {fmt256_supported(CFG), 1'b1, 1'b1};
  localparam int unsigned CB = CRED_CNT_BITS;
  localparam logic [CB-1:0] CreditSlots = CB'(CFG.CREDIT_SLOTS);
  // Range of a partner's pool: that of CREDIT_SLOTS (same beat size on both dies).
  localparam logic [CB-1:0] PoolMin = CB'(4 * beat_slots(CFG) + 16);
  localparam logic [CB-1:0] PoolMax = CB'(2048);
  localparam int unsigned DW = $clog2(RAW_DRAIN_CYCLES + 1);
  localparam int unsigned TmrBits = $bits(timeout_i);
  // pm_req_i encodings (the register file never sets both bits).
  localparam logic [1:0] PmReqNone = 2'd0;
  localparam logic [1:0] PmReqL1 = 2'd1;
  localparam logic [1:0] PmReqL2 = 2'd2;

  // Fields of the parameter messages (formats section, link management messages).
  typedef struct packed {
    logic [RATE_BITS-1:0] rate;
    logic [2:0]           fmts;  // request: formats offered; response: [1:0] the format chosen
  } param_info_t;

  typedef struct packed {
    logic [CB-1:0] str;
    logic [CB-1:0] rsp;
    logic [CB-1:0] req;
  } param_pools_t;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  if (DRAIN_CYCLES < 3) begin : g_chk_drain
    $error("dnb_lsm: DRAIN_CYCLES must cover the retry transmitter's 2-cycle pipeline");
  end
  if (RAW_DRAIN_CYCLES < DRAIN_CYCLES) begin : g_chk_raw_drain
    $error("dnb_lsm: RAW_DRAIN_CYCLES must be at least DRAIN_CYCLES");
  end

  // PM entry handshake inside ACTIVE.
  typedef enum logic [1:0] {
    PM_NONE  = 2'd0,  // no PM entry in progress
    PM_DRAIN = 2'd1,  // packer stopped; waiting for an empty retry buffer
    PM_WAIT  = 2'd2,  // LM_PM_REQ sent; waiting for the partner's answer
    PM_ENTER = 2'd3   // both agreed; requesting RDI_REQ_L1/L2
  } pm_state_e;

  // Messages to send, in the order of the exchange (lowest index goes first).
  typedef enum logic [2:0] {
    TXM_PARAM_REQ  = 3'd0,
    TXM_PARAM_RSP  = 3'd1,
    TXM_ACTIVE_REQ = 3'd2,
    TXM_ACTIVE_RSP = 3'd3,
    TXM_PM_REQ     = 3'd4,
    TXM_PM_ACK     = 3'd5,
    TXM_PM_NAK     = 3'd6,
    TXM_LINKERROR  = 3'd7
  } txm_e;
  localparam int unsigned NTXM = 8;

  lsm_state_e state_q;
  lsm_state_e state_d;
  pm_state_e  pm_q;
  pm_state_e  pm_d;

  // ---------------------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= LS_RESET;
      pm_q    <= PM_NONE;
    end else begin
      state_q <= state_d;
      pm_q    <= pm_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Received message decode
  // ---------------------------------------------------------------------------------------
  logic       rx_head;
  logic [7:0] rx_op;
  logic       rx_param_req;
  logic       rx_param_rsp;
  logic       rx_active_req;
  logic       rx_active_rsp;
  logic       rx_pm_req;
  logic       rx_pm_ack;
  logic       rx_pm_nak;
  logic       rx_linkerror;

  assign rx_head       = sb_rx.valid && (sb_rx.msg.mclass == SBC_LINK);
  assign rx_op         = sb_rx.msg.opcode;
  assign rx_param_req  = rx_head && (rx_op == LM_PARAM_REQ);
  assign rx_param_rsp  = rx_head && (rx_op == LM_PARAM_RSP);
  assign rx_active_req = rx_head && (rx_op == LM_ACTIVE_REQ);
  assign rx_active_rsp = rx_head && (rx_op == LM_ACTIVE_RSP);
  assign rx_pm_req     = rx_head && (rx_op == LM_PM_REQ);
  assign rx_pm_ack     = rx_head && (rx_op == LM_PM_ACK);
  assign rx_pm_nak     = rx_head && (rx_op == LM_PM_NAK);
  assign rx_linkerror  = rx_head && (rx_op == LM_LINKERROR);

  // ---------------------------------------------------------------------------------------
  // Queue head: act, hold (the partner is ahead) or drop (stale)
  // ---------------------------------------------------------------------------------------
  logic params_done;
  logic rx_hold;
  logic act_param;  // a PARAM_REQ or PARAM_RSP is acted on
  logic act_active_req;
  logic act_active_rsp;
  logic act_pm_req;
  logic act_pm_ans;  // PM_ACK or PM_NAK answers our PM_REQ
  logic act_linkerror;

  // Only a PARAM_REQ can legitimately arrive in RESET (the partner's PHY reached RDI_ACTIVE
  // first), and in a RETRAIN after a Raw retrain (the partner is back in PARAM first). In
  // PARAM the partner's ACTIVE_REQ waits for our own parameter exchange, and a PM_REQ from a
  // partner already in ACTIVE waits for ours. A PM message in RETRAIN belongs to a PM entry
  // the retrain aborted and is dropped. Everything else that is not acted on is stale and
  // dropped.
  logic raw_loss_q;  // in RETRAIN: a Raw retrain, link_up is down

  always_comb begin
    rx_hold = 1'b0;
    unique case (state_q)
      LS_RESET:   rx_hold = rx_param_req;
      LS_PARAM:   rx_hold = (rx_active_req && !params_done) || rx_pm_req;
      LS_RETRAIN: rx_hold = raw_loss_q && rx_param_req;
      default:    rx_hold = 1'b0;
    endcase
  end

  assign act_param = (state_q == LS_PARAM) && (rx_param_req || rx_param_rsp);
  assign act_active_req = (state_q == LS_PARAM) && rx_active_req && params_done;
  assign act_active_rsp = (state_q inside {LS_PARAM, LS_ACTIVE, LS_RETRAIN, LS_L1}) &&
                          rx_active_rsp;
  assign act_pm_req = (state_q == LS_ACTIVE) && rx_pm_req && (pm_q != PM_ENTER);
  assign act_pm_ans = (state_q == LS_ACTIVE) && (pm_q == PM_WAIT) && (rx_pm_ack || rx_pm_nak);
  assign act_linkerror = (state_q inside {LS_PARAM, LS_ACTIVE, LS_RETRAIN, LS_L1}) && rx_linkerror;

  assign sb_rx.ready = sb_rx.valid && !rx_hold;

  // ---------------------------------------------------------------------------------------
  // Parameter exchange (PARAM)
  // ---------------------------------------------------------------------------------------
  logic         [2:0] offer;
  logic         [2:0] common;
  fmt_e               best;
  logic               best_ok;
  logic               rate_ok;
  logic               pools_ok;
  logic               mismatch;
  param_info_t        rx_info;
  param_pools_t       rx_pools;
  param_pools_t       pool_q;
  fmt_e               fmt_q;
  logic               got_req_q;  // partner's LM_PARAM_REQ handled, response queued
  logic               got_rsp_q;  // partner's LM_PARAM_RSP received
  logic               rsp_sent_q;  // our LM_PARAM_RSP sent
  logic               act_req_q;  // our LM_ACTIVE_REQ queued
  logic               partner_up_q;  // partner's LM_ACTIVE_RSP received: its receive path runs
  logic               tx_done;
  logic         [7:0] tx_done_op;

  assign rx_info = param_info_t'(sb_rx.msg.info[$bits(param_info_t)-1:0]);
  assign rx_pools = param_pools_t'(sb_rx.msg.data[$bits(param_pools_t)-1:0]);
  assign offer = FmtSupported & fmt_mask_i;
  assign common = offer & rx_info.fmts;
  // Both PHYs train to one rate: a partner reporting another one is a fault.
  assign rate_ok = (rx_info.rate == rdi.rate);
  assign pools_ok = sb_rx.msg.has_data &&
                    (rx_pools.req >= PoolMin) && (rx_pools.req <= PoolMax) &&
                    (rx_pools.rsp >= PoolMin) && (rx_pools.rsp <= PoolMax) &&
                    (rx_pools.str >= PoolMin) && (rx_pools.str <= PoolMax);

  always_comb begin
    best_ok = 1'b1;
    if (common[FMT_MASK_256]) begin
      best = FMT_256;
    end else if (common[FMT_MASK_68]) begin
      best = FMT_68;
    end else begin
      best    = FMT_RAW;
      best_ok = common[FMT_MASK_RAW];
    end
  end

  assign params_done = got_rsp_q && rsp_sent_q;

  // A parameter message that disagrees with the local side ends in LINKERROR on both dies. A
  // response must name the format this side chose from the partner's request; its pools are
  // those of the request and are not read again.
  assign mismatch = act_param &&
                    ((rx_param_req && (!best_ok || !rate_ok || !pools_ok)) ||
                     (rx_param_rsp && (!rate_ok || !got_req_q ||
                                       (fmt_e'(rx_info.fmts[1:0]) != fmt_q))));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_q != LS_PARAM)) begin
      got_req_q  <= 1'b0;
      got_rsp_q  <= 1'b0;
      rsp_sent_q <= 1'b0;
      act_req_q  <= 1'b0;
    end else begin
      if (act_param && rx_param_req && !mismatch) got_req_q <= 1'b1;
      if (act_param && rx_param_rsp && !mismatch) got_rsp_q <= 1'b1;
      if (tx_done && (tx_done_op == LM_PARAM_RSP)) rsp_sent_q <= 1'b1;
      if (params_done) act_req_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fmt_q <= FMT_RAW;
    end else if (act_param && rx_param_req && best_ok) begin
      fmt_q <= best;
    end
  end

  // The partner's pools: taken from a request that is not a mismatch, so they are in range
  // whenever link_up is high (link_up rises only after the exchange).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pool_q <= '{str: PoolMin, rsp: PoolMin, req: PoolMin};
    end else if (act_param && rx_param_req && !mismatch) begin
      pool_q <= rx_pools;
    end
  end

  assign partner_pool_o[CL_REQ] = pool_q.req;
  assign partner_pool_o[CL_RSP] = pool_q.rsp;
  assign partner_pool_o[CL_STR] = pool_q.str;

  // The partner's LM_ACTIVE_RSP may arrive before or after our own (both are possible with
  // the two sideband directions independent); it is kept until the link is reset. The next
  // value is a signal of its own: the registered link outputs below decode it.
  logic partner_up_d;

  always_comb begin
    partner_up_d = partner_up_q;
    if ((state_q inside {LS_RESET, LS_L2, LS_LINKERROR}) || raw_loss_q) begin
      partner_up_d = 1'b0;
    end else if (act_active_rsp) begin
      partner_up_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      partner_up_q <= 1'b0;
    end else begin
      partner_up_q <= partner_up_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Drain detection for PM entry
  // ---------------------------------------------------------------------------------------
  // In the CRC formats an empty retry buffer means every DATA flit was acknowledged, so
  // DRAIN_CYCLES only covers the retry transmitter's pipeline. Raw stores no flit, so the
  // empty buffer says nothing: the drain lasts until the packer's last DATA flit has also left
  // the TX gearbox, which then empties at the PHY's cadence (2 cycles of the retry
  // transmitter, then at most 7 chunks of 16 bytes at RF-control at a chunk period of up to 4
  // cycles), else a flit still in the accumulator when L1 is entered would be lost.
  logic [DW-1:0] drain_q;
  logic [DW-1:0] drain_len;
  logic          drained;

  assign drain_len = (fmt_q == FMT_RAW) ? DW'(RAW_DRAIN_CYCLES) : DW'(DRAIN_CYCLES);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !(retry_empty_i && tx_idle_i)) begin
      drain_q <= '0;
    end else if (drain_q != '1) begin
      drain_q <= drain_q + 1'b1;
    end
  end

  assign drained = (drain_q >= drain_len) && retry_empty_i && tx_idle_i;

  // A local PM request in the cycle the drain completes holds the completion for one cycle,
  // so that the request joins the entry before any PM message is queued (below).
  logic drain_done;
  assign drain_done = drained && (pm_req_i == PmReqNone);

  // ---------------------------------------------------------------------------------------
  // Exchange time-out: a sideband packet that was lost (bad check byte) would otherwise leave
  // the LSM waiting for good in the parameter exchange, for the partner's LM_ACTIVE_RSP or for
  // the answer to its LM_PM_REQ; a retry buffer that cannot empty would hold the PM drain (and
  // the FDI's ready) for ever. The count restarts with every link or PM state change.
  // ---------------------------------------------------------------------------------------
  logic               waiting;
  logic               train_wait;  // the parameter exchange or the partner's LM_ACTIVE_RSP
  logic [TmrBits-1:0] wait_tmr_q;
  logic               wait_expired;
  logic [TmrBits-1:0] drain_limit;
  logic               drain_expired;
  logic               pm_owed_q;  // the partner asked; LM_PM_ACK is owed once drained

  assign train_wait = (state_q == LS_PARAM) || ((state_q == LS_ACTIVE) && !partner_up_q);
  assign waiting    = train_wait || (pm_q != PM_NONE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !waiting || (state_d != state_q) || (pm_d != pm_q)) begin
      wait_tmr_q <= '0;
    end else if (wait_tmr_q != '1) begin
      wait_tmr_q <= wait_tmr_q + TmrBits'(1);
    end
  end

  assign wait_expired = (timeout_i != '0) && (wait_tmr_q >= timeout_i);
  // A drain the partner waits for (it sent LM_PM_REQ) gives up after half the time-out, so
  // that its LM_PM_NAK reaches the partner before the partner's own wait for the answer ends.
  assign drain_limit = pm_owed_q ? (timeout_i >> 1) : timeout_i;
  assign drain_expired = (timeout_i != '0) && (pm_q == PM_DRAIN) && !drained &&
                         (wait_tmr_q >= drain_limit);

  // PHY entry time-out: the PHY enters L1/L2 only once both dies ask (the LTSM's entry
  // exchange, itself timed by the full time-out with TRAINERROR at its end). A partner that
  // never asks (its answer was lost, or it gave up) is met by a retrain at half the count,
  // ahead of the LTSM's TRAINERROR. A PHY reporting L1/L2 in that cycle is entered instead.
  logic phy_entered;
  logic enter_expired;

  assign phy_entered = rdi.state_sts inside {RDI_L1, RDI_L2};
  assign enter_expired = (timeout_i != '0) && (pm_q == PM_ENTER) && !phy_entered &&
                         (wait_tmr_q >= (timeout_i >> 1));

  // ---------------------------------------------------------------------------------------
  // Next state: link states
  // ---------------------------------------------------------------------------------------
  logic retrain_start;
  logic left_active_q;  // in RETRAIN: the PHY has left RDI_ACTIVE
  logic exit_req_q;  // in L1 or L2: exit requested
  logic rsp_active_sent;

  assign rsp_active_sent = tx_done && (tx_done_op == LM_ACTIVE_RSP);
  // A retrain is never ignored: in any step of a PM entry it aborts the entry.
  assign retrain_start   = escalate_i || retrain_req_i || (rdi.state_sts == RDI_RETRAIN);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LS_RESET: begin
        if ((rdi.state_sts == RDI_ACTIVE) && !prot_reset_i) state_d = LS_PARAM;
      end
      LS_PARAM: begin
        if (mismatch || act_linkerror || wait_expired || prot_reset_i ||
            (rdi.state_sts == RDI_LINKERROR)) begin
          state_d = LS_LINKERROR;
        end else if (rdi.state_sts != RDI_ACTIVE) begin
          state_d = LS_RESET;
        end else if (rsp_active_sent) begin
          state_d = LS_ACTIVE;
        end
      end
      LS_ACTIVE: begin
        if (act_linkerror || (wait_expired && !partner_up_q) || prot_reset_i ||
            !(rdi.state_sts inside {RDI_ACTIVE, RDI_RETRAIN, RDI_L1, RDI_L2})) begin
          state_d = LS_LINKERROR;
        end else if (retrain_start || enter_expired) begin
          state_d = LS_RETRAIN;
        end else if ((pm_q == PM_ENTER) && (rdi.state_sts == RDI_L1)) begin
          state_d = LS_L1;
        end else if ((pm_q == PM_ENTER) && (rdi.state_sts == RDI_L2)) begin
          state_d = LS_L2;
        end
      end
      LS_L1: begin
        if (act_linkerror || prot_reset_i ||
            (rdi.state_sts inside {RDI_LINKERROR, RDI_RESET})) begin
          state_d = LS_LINKERROR;
        end else if (rdi.state_sts != RDI_L1) begin
          state_d = LS_RETRAIN;
        end
      end
      LS_L2: begin
        if (rdi.state_sts == RDI_RESET) state_d = LS_RESET;
      end
      LS_RETRAIN: begin
        // RDI_L2 here: an L2 entry exchange that completed as the LSM gave it up; the link
        // is lost as in L2.
        if (act_linkerror || prot_reset_i ||
            (rdi.state_sts inside {RDI_LINKERROR, RDI_RESET, RDI_L2})) begin
          state_d = LS_LINKERROR;
        end else if (left_active_q && (rdi.state_sts == RDI_ACTIVE)) begin
          // After a Raw retrain the link comes back as after a reset.
          state_d = raw_loss_q ? LS_PARAM : LS_ACTIVE;
        end
      end
      LS_LINKERROR: begin
        if (rdi.state_sts == RDI_RESET) state_d = LS_RESET;
      end
      default: state_d = LS_RESET;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Next state: PM entry handshake
  // ---------------------------------------------------------------------------------------
  logic pm_own_q;  // the local side asked for PM entry
  logic pm_l2_q;  // PM entry is to L2 (either side asked for L2)
  logic pm_take_req;  // a local PM request joins the entry (none yet, or still draining)
  logic pm_deny_local;  // a local request that would start an entry, refused by pm_deny_i
  logic pm_deny_partner;  // a partner's LM_PM_REQ that would start one, answered LM_PM_NAK
  logic pm_refuse_l2;  // a local L2 request that meets an L1 entry past its drain
  logic pm_covered;  // a local request for the low-power state the die is in
  logic pm_refuse_state;  // a local request outside ACTIVE, not covered
  logic pm_refuse;

  // A local request is taken while no LM_PM_REQ or LM_PM_ACK has been queued for this entry
  // (no entry yet, or still draining), so it can still change the level: L2 wins over L1.
  // Later, an L2 request meeting an L1 entry is refused (ERR_PM_NAK); an L1 request meeting
  // any entry is covered by it.
  // pm_deny_i is read only where an entry would start (no entry in progress); an entry under
  // way, and the requests that meet it, are not affected by it.
  assign pm_take_req     = (state_q == LS_ACTIVE) && (pm_req_i != PmReqNone) &&
                           (((pm_q == PM_NONE) && !pm_deny_i) || (pm_q == PM_DRAIN));
  assign pm_deny_local   = (state_q == LS_ACTIVE) && (pm_req_i != PmReqNone) &&
                           (pm_q == PM_NONE) && pm_deny_i;
  assign pm_deny_partner = act_pm_req && (pm_q == PM_NONE) && pm_deny_i;
  assign pm_refuse_l2    = (state_q == LS_ACTIVE) && (pm_req_i == PmReqL2) &&
                           ((pm_q == PM_WAIT) || (pm_q == PM_ENTER)) && !pm_l2_q;
  // Requests are taken in ACTIVE only; elsewhere they are refused (nothing is remembered),
  // except one for the state the die is in.
  assign pm_covered      = ((state_q == LS_L1) && (pm_req_i == PmReqL1)) ||
                           ((state_q == LS_L2) && (pm_req_i == PmReqL2));
  assign pm_refuse_state = (state_q != LS_ACTIVE) && (pm_req_i != PmReqNone) && !pm_covered;
  assign pm_refuse = pm_refuse_l2 || pm_deny_local || pm_refuse_state;

  always_comb begin
    pm_d = pm_q;
    if ((state_q != LS_ACTIVE) || (state_d != LS_ACTIVE)) begin
      pm_d = PM_NONE;
    end else begin
      unique case (pm_q)
        PM_NONE: begin
          if (((pm_req_i != PmReqNone) || act_pm_req) && !pm_deny_i) pm_d = PM_DRAIN;
        end
        PM_DRAIN: begin
          if (drain_done) pm_d = pm_own_q ? PM_WAIT : PM_ENTER;
          else if (drain_expired) pm_d = PM_NONE;
        end
        PM_WAIT: begin
          if (act_pm_ans) pm_d = rx_pm_ack ? PM_ENTER : PM_NONE;
          else if (wait_expired) pm_d = PM_NONE;
        end
        PM_ENTER: pm_d = PM_ENTER;
        default:  pm_d = PM_NONE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (pm_d == PM_NONE)) begin
      pm_own_q  <= 1'b0;
      pm_owed_q <= 1'b0;
      pm_l2_q   <= 1'b0;
    end else begin
      if (pm_take_req) pm_own_q <= 1'b1;
      if (pm_take_req && (pm_req_i == PmReqL2)) pm_l2_q <= 1'b1;
      if (act_pm_req && sb_rx.msg.info[0]) pm_l2_q <= 1'b1;
      if (act_pm_req && (pm_q != PM_WAIT)) pm_owed_q <= 1'b1;
      if ((pm_q == PM_DRAIN) && drain_done) pm_owed_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // RETRAIN and low-power bookkeeping
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_q != LS_RETRAIN)) begin
      // A retrain entered from L1 has already left RDI_ACTIVE.
      left_active_q <= (state_q == LS_L1);
    end else if (rdi.state_sts != RDI_ACTIVE) begin
      left_active_q <= 1'b1;
    end
  end

  // A retrain entered from ACTIVE in Raw format loses the flits in flight (no replay): the
  // link is lost for the protocol layer until a new parameter exchange. The exit from L1
  // keeps the link (PM entry drained both sides).
  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_q != LS_RETRAIN)) begin
      raw_loss_q <= (state_q == LS_ACTIVE) && (state_d == LS_RETRAIN) && (fmt_q == FMT_RAW);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !(state_q inside {LS_L1, LS_L2})) begin
      exit_req_q <= 1'b0;
    end else if (pm_exit_i) begin
      exit_req_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Messages to send: pending flags, loaded one at a time into the holding register
  // ---------------------------------------------------------------------------------------
  logic    [NTXM-1:0] pend_q;
  logic    [NTXM-1:0] pend_set;
  logic    [NTXM-1:0] pend_load;
  logic               tx_valid_q;
  sb_msg_t            tx_msg_q;
  sb_msg_t            tx_msg_d;
  logic               tx_load;

  // A protocol reset takes the link down on both dies: the partner learns it from LM_LINKERROR
  // (code ERR_LINK_DOWN), so it drains its outstanding requests at once.
  logic               prot_down;

  assign prot_down = prot_reset_i && (state_q inside {LS_PARAM, LS_ACTIVE, LS_L1, LS_RETRAIN});

  always_comb begin
    pend_set = '0;
    pend_set[TXM_PARAM_REQ] = (state_q != LS_PARAM) && (state_d == LS_PARAM);
    pend_set[TXM_PARAM_RSP] = act_param && rx_param_req && !mismatch;
    pend_set[TXM_ACTIVE_REQ] = (state_q == LS_PARAM) && params_done && !act_req_q;
    pend_set[TXM_ACTIVE_RSP] = act_active_req;
    pend_set[TXM_PM_REQ] = (pm_q == PM_DRAIN) && drain_done && pm_own_q;
    pend_set[TXM_PM_ACK]     = ((pm_q == PM_DRAIN) && drain_done && pm_owed_q) ||
                               ((pm_q == PM_WAIT) && act_pm_req);
    // A die whose drain timed out cannot enter, and one with pm_deny_i will not: it refuses
    // the partner's request.
    pend_set[TXM_PM_NAK] = (drain_expired && pm_owed_q) || pm_deny_partner;
    pend_set[TXM_LINKERROR] = mismatch || prot_down;
  end

  // Error code of the pending LM_LINKERROR.
  err_code_e lerr_code_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lerr_code_q <= ERR_PARAM_MISMATCH;
    end else if (pend_set[TXM_LINKERROR]) begin
      lerr_code_q <= mismatch ? ERR_PARAM_MISMATCH : ERR_LINK_DOWN;
    end
  end

  always_comb begin
    pend_load = '0;
    if (!tx_valid_q) begin
      for (int unsigned i = 0; i < NTXM; i++) begin
        if (pend_q[i] && (pend_load == '0)) begin
          pend_load[i] = 1'b1;
        end
      end
    end
  end

  assign tx_load = (pend_load != '0);

  // Leaving the link drops every pending message but LM_LINKERROR; a Raw retrain drops all
  // of them, and leaving ACTIVE drops the messages of an aborted PM entry.
  localparam logic [NTXM-1:0] PmMsgs = (NTXM'(1) << TXM_PM_REQ) | (NTXM'(1) << TXM_PM_ACK) |
                                      (NTXM'(1) << TXM_PM_NAK);
  logic raw_loss_d;

  assign raw_loss_d = (state_q == LS_ACTIVE) && (state_d == LS_RETRAIN) && (fmt_q == FMT_RAW);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_d inside {LS_RESET, LS_L2}) || raw_loss_d) begin
      pend_q <= '0;
    end else if (state_d == LS_LINKERROR) begin
      pend_q <= (pend_q | pend_set) & ~pend_load & (NTXM'(1) << TXM_LINKERROR);
    end else if (state_d != LS_ACTIVE) begin
      pend_q <= (pend_q | pend_set) & ~pend_load & ~PmMsgs;
    end else begin
      pend_q <= (pend_q | pend_set) & ~pend_load;
    end
  end

  // Parameter messages: the trained rate, the formats offered (request) or the format chosen
  // (response), and this die's receive pool per class.
  param_info_t  tx_info;
  param_pools_t tx_pools;

  assign tx_info.rate = rdi.rate;
  assign tx_info.fmts = pend_load[TXM_PARAM_REQ] ? offer : 3'(fmt_q);
  assign tx_pools     = '{str: CreditSlots, rsp: CreditSlots, req: CreditSlots};

  always_comb begin
    tx_msg_d        = '0;
    tx_msg_d.mclass = SBC_LINK;
    if (pend_load[TXM_PARAM_REQ] || pend_load[TXM_PARAM_RSP]) begin
      tx_msg_d.opcode = pend_load[TXM_PARAM_REQ] ? LM_PARAM_REQ : LM_PARAM_RSP;
      tx_msg_d.info[$bits(param_info_t)-1:0] = tx_info;
      tx_msg_d.has_data = 1'b1;
      tx_msg_d.data[$bits(param_pools_t)-1:0] = tx_pools;
    end else if (pend_load[TXM_ACTIVE_REQ]) begin
      tx_msg_d.opcode = LM_ACTIVE_REQ;
    end else if (pend_load[TXM_ACTIVE_RSP]) begin
      tx_msg_d.opcode = LM_ACTIVE_RSP;
    end else if (pend_load[TXM_PM_REQ]) begin
      tx_msg_d.opcode  = LM_PM_REQ;
      tx_msg_d.info[0] = pm_l2_q;
    end else if (pend_load[TXM_PM_ACK]) begin
      tx_msg_d.opcode  = LM_PM_ACK;
      tx_msg_d.info[0] = pm_l2_q;
    end else if (pend_load[TXM_PM_NAK]) begin
      tx_msg_d.opcode = LM_PM_NAK;
    end else begin
      tx_msg_d.opcode    = LM_LINKERROR;
      tx_msg_d.info[3:0] = lerr_code_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
    end else if (tx_load) begin
      tx_valid_q <= 1'b1;
    end else if (sb_tx.ready) begin
      tx_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tx_load) begin
      tx_msg_q <= tx_msg_d;
    end
  end

  assign tx_done     = tx_valid_q && sb_tx.ready;
  assign tx_done_op  = tx_msg_q.opcode;
  assign sb_tx.valid = tx_valid_q;
  assign sb_tx.msg   = tx_msg_q;

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    rdi.state_req = RDI_REQ_NOP;
    unique case (state_q)
      LS_RESET: begin
        // The PHY stays in reset (or returns to it) until the protocol reset ends.
        if (prot_reset_i) rdi.state_req = RDI_REQ_RESET;
      end
      LS_ACTIVE: begin
        if (pm_q == PM_ENTER) begin
          rdi.state_req = pm_l2_q ? RDI_REQ_L2 : RDI_REQ_L1;
        end
      end
      LS_RETRAIN: begin
        // An L1 entry exchange that completed as the LSM gave it up (PHY entry time-out) is
        // left like L1, and the retrain goes on through the L1 exit.
        if (rdi.state_sts == RDI_L1) rdi.state_req = RDI_REQ_ACTIVE;
        else if (!left_active_q) rdi.state_req = RDI_REQ_RETRAIN;
      end
      LS_L1: begin
        if (exit_req_q) rdi.state_req = RDI_REQ_ACTIVE;
      end
      LS_L2: begin
        if (exit_req_q) rdi.state_req = RDI_REQ_RESET;
      end
      LS_LINKERROR: begin
        if (rdi.state_sts != RDI_RESET) rdi.state_req = RDI_REQ_RESET;
      end
      default: rdi.state_req = RDI_REQ_NOP;
    endcase
  end

  assign state_o = state_q;
  assign fmt_o   = fmt_q;
  // link_up, the transmit reset and stop are registered: each flop takes the decode of the
  // next state, so it equals the decode of the state registers in every cycle (asserted in
  // the checker) with no added cycle, and the packer, the FDI's ready and the reset fan-out
  // start from a flop instead of a compare of several state registers.
  logic raw_loss_nx;
  logic link_up_nx;
  logic link_up_q;
  logic tx_reset_q;
  logic stop_q;

  assign raw_loss_nx = (state_q != LS_RETRAIN) ? raw_loss_d : raw_loss_q;
  assign link_up_nx  = (state_d inside {LS_ACTIVE, LS_L1}) ||
                       ((state_d == LS_RETRAIN) && !raw_loss_nx);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_up_q  <= 1'b0;
      tx_reset_q <= 1'b1;
      stop_q     <= 1'b1;
    end else begin
      link_up_q  <= link_up_nx;
      tx_reset_q <= !link_up_nx || !partner_up_d;
      stop_q     <= (state_d != LS_ACTIVE) || (pm_d != PM_NONE) || !partner_up_d;
    end
  end

  assign link_up_o = link_up_q;
  assign link_reset_o = !link_up_q;
  assign tx_reset_o = tx_reset_q;
  assign flush_o = (state_q != LS_ACTIVE);
  assign stop_o = stop_q;
  // In Raw only an L1 exit returns from RETRAIN to ACTIVE: its replay request sends the lone
  // replay-start CTRL flit and holds the transmitter until the partner's flit (retry engine).
  assign replay_all_o = (state_q == LS_RETRAIN) && (state_d == LS_ACTIVE);
  assign retrain_o = (state_q != LS_RETRAIN) && (state_d == LS_RETRAIN);

  always_comb begin
    err_o = '0;
    err_o[ERR_LINK_DOWN] = link_up_o && ((state_d == LS_LINKERROR) || raw_loss_d);
    err_o[ERR_PARAM_MISMATCH] = mismatch;
    // PM entry given up: refused by the partner, no answer in time, the own drain timed out,
    // the PHY did not enter in time (a retrain that is not one of its own); or a local
    // request refused.
    err_o[ERR_PM_NAK]         = (act_pm_ans && rx_pm_nak) ||
                                ((pm_q == PM_WAIT) && !act_pm_ans && wait_expired) ||
                                ((pm_d == PM_NONE) && drain_expired) ||
                                (enter_expired && !retrain_start && (state_d == LS_RETRAIN)) ||
                                pm_refuse;
    err_o[ERR_TRAIN_TIMEOUT] = wait_expired && train_wait;
  end

endmodule
