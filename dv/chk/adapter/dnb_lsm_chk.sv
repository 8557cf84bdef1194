// dnb_lsm_chk: assertions for dnb_lsm, bound from dnb_adapter_bind.
//
// Checks: the link and PM states hold legal encodings; PM entry (LM_PM_REQ or LM_PM_ACK
//   queued, RDI_REQ_L1/L2 requested) starts only with the retry buffer empty and the packer
//   drained (in Raw for RAW_DRAIN cycles in a row, so the TX gearbox has sent its last DATA
//   flit); link_up is high exactly in ACTIVE, L1 and RETRAIN, except in a RETRAIN after a
//   Raw retrain; a retrain condition in ACTIVE always leaves ACTIVE (never ignored, also during
//   PM entry); a Raw retrain leaves RETRAIN only for PARAM, LINKERROR or RESET; a protocol
//   reset takes PARAM, ACTIVE, L1 and RETRAIN to LINKERROR with LM_LINKERROR queued, holds
//   RESET with RDI_REQ_RESET, and link_up is low from its second cycle; the partner's
//   pools are in range and do not change while link_up is high; the packer is stopped outside
//   ACTIVE; registered stop and transmit reset equal their decode of the state registers;
//   nothing is transmitted before the partner's receive path runs; the sideband transmit
//   queue holds valid and message until ready; the PM drain lasts at most timeout_i + 1
//   cycles and the step requesting L1/L2 at most timeout_i/2 + 1 (timeout_i non-zero), left
//   only for L1, L2, RETRAIN or LINKERROR; no entry starts while pm_deny_i is set; LM_PM_NAK
//   is queued only in ACTIVE. Cover: a PM drain with flits unacknowledged.
// Latency and handshakes: none; input-only module.
module dnb_lsm_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG       = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter int unsigned           RAW_DRAIN = 64
) (
    // Clock and reset of the checked state manager
    input logic clk_i,
    input logic rst_ni,
    // States
    input dnb_pkg::lsm_state_e state_q,
    input logic [1:0] pm_q,
    input logic [1:0] pm_d,
    input logic partner_up_q,
    // PM entry
    input logic retry_empty_i,
    input logic tx_idle_i,
    input logic pm_msg_set,
    input dnb_pkg::fmt_e fmt_q,
    input logic pm_nak_set,
    input logic [23:0] timeout_i,
    input logic pm_deny_i,
    input dnb_pkg::rdi_req_e state_req,
    // Link outputs
    input logic link_up_o,
    input logic stop_o,
    input logic tx_reset_o,
    // Retrain and Raw link loss
    input logic retrain_start,
    input logic raw_loss_q,
    input dnb_pkg::lsm_state_e state_d,
    // Protocol reset and the LM_LINKERROR it queues
    input logic prot_reset_i,
    input logic linkerror_set,
    // The partner's pools
    input logic [dnb_pkg::NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] partner_pool_o,
    // Sideband queues
    input logic sb_tx_valid,
    input logic sb_tx_ready,
    input dnb_pkg::sb_msg_t sb_tx_msg
);
  import dnb_pkg::*;

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {LS_RESET, LS_PARAM, LS_ACTIVE, LS_L1, LS_L2, LS_RETRAIN, LS_LINKERROR})
  else $error("dnb_lsm: illegal state %0d", state_q);

  a_pm_only_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pm_q != 2'd0) |-> (state_q == LS_ACTIVE))
  else $error("dnb_lsm: PM handshake outside ACTIVE");

  a_pm_entry_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pm_msg_set |-> (retry_empty_i && tx_idle_i))
  else $error("dnb_lsm: PM entry message with flits unacknowledged or in the packer");

  // Consecutive cycles with the retry buffer empty and the packer drained, counted here.
  logic [7:0] drained_cnt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !(retry_empty_i && tx_idle_i)) begin
      drained_cnt <= '0;
    end else if (drained_cnt != '1) begin
      drained_cnt <= drained_cnt + 1'b1;
    end
  end

  a_pm_entry_raw_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pm_msg_set && (fmt_q == FMT_RAW) |-> (32'(drained_cnt) >= RAW_DRAIN))
  else $error("dnb_lsm: Raw PM entry message after only %0d drained cycles", drained_cnt);

  a_pm_request_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_req inside {RDI_REQ_L1, RDI_REQ_L2}) && (state_q == LS_ACTIVE) |-> retry_empty_i)
  else $error("dnb_lsm: L1/L2 requested with the retry buffer not empty");

  a_link_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    link_up_o == ((state_q inside {LS_ACTIVE, LS_L1}) || ((state_q == LS_RETRAIN) && !raw_loss_q)))
  else $error("dnb_lsm: link_up does not match the state");
  a_retrain_not_ignored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == LS_ACTIVE) && retrain_start |-> (state_d != LS_ACTIVE))
  else $error("dnb_lsm: a retrain condition in ACTIVE was ignored");
  a_raw_loss_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == LS_RETRAIN) && raw_loss_q && (state_d != LS_RETRAIN) |->
      (state_d inside {LS_PARAM, LS_LINKERROR, LS_RESET}))
  else $error("dnb_lsm: the link came back from a Raw retrain without a parameter exchange");
  a_prot_reset_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prot_reset_i && (state_q inside {LS_PARAM, LS_ACTIVE, LS_L1, LS_RETRAIN}) |->
      (state_d == LS_LINKERROR) && linkerror_set)
  else $error("dnb_lsm: a protocol reset did not take the link down with LM_LINKERROR");
  a_prot_reset_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prot_reset_i && (state_q == LS_RESET) |-> (state_d == LS_RESET) && (state_req == RDI_REQ_RESET))
  else $error("dnb_lsm: RESET left, or the PHY not held in reset, during a protocol reset");
  a_prot_reset_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prot_reset_i && $past(
      prot_reset_i
  ) |-> !link_up_o)
  else $error("dnb_lsm: link_up high in a protocol reset");
  for (genvar c = 0; c < dnb_pkg::NUM_CLASSES; c++) begin : g_pool
    a_pool_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_up_o |-> (32'(partner_pool_o[c]) >= 4 * dnb_cfg_pkg::beat_slots(
        CFG
    ) + 16) && (32'(partner_pool_o[c]) <= 2048))
    else $error("dnb_lsm: partner pool %0d of class %0d out of range", partner_pool_o[c], c);
    a_pool_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) link_up_o && $past(
        link_up_o
    ) |-> $stable(
        partner_pool_o[c]
    ))
    else $error("dnb_lsm: partner pool of class %0d changed while link_up was high", c);
  end

  a_stop_outside_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q != LS_ACTIVE) |-> stop_o)
  else $error("dnb_lsm: packer not stopped outside ACTIVE");

  // The registered outputs equal the decode of the state registers (no added cycle).
  a_stop_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stop_o == ((state_q != LS_ACTIVE) || (pm_q != 2'd0) || !partner_up_q))
  else $error("dnb_lsm: stop differs from the decode of the state registers");

  a_tx_reset_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_reset_o == (!link_up_o || !partner_up_q))
  else $error("dnb_lsm: transmit reset differs from the decode of the state registers");

  a_tx_after_partner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !partner_up_q |-> tx_reset_o)
  else $error("dnb_lsm: transmit path released before the partner's LM_ACTIVE_RSP");

  a_sb_tx_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_tx_valid && !sb_tx_ready |=> sb_tx_valid && $stable(
      sb_tx_msg
  ))
  else $error("dnb_lsm: sideband message changed before ready");

  // The PM drain is bounded: counted here from the PM state alone.
  localparam logic [1:0] PmDrain = 2'd1;
  int unsigned drain_cycles;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (pm_q != PmDrain)) begin
      drain_cycles <= 0;
    end else begin
      drain_cycles <= drain_cycles + 1;
    end
  end

  a_pm_drain_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (timeout_i != '0) && (pm_q == PmDrain) |-> (drain_cycles <= 32'(timeout_i)))
  else $error("dnb_lsm: PM drain lasted %0d cycles, time-out %0d", drain_cycles + 1, timeout_i);

  // The step requesting L1/L2 is bounded and ends in a defined state: counted here from the
  // PM state alone.
  localparam logic [1:0] PmNone = 2'd0;
  localparam logic [1:0] PmEnter = 2'd3;
  int unsigned enter_cycles;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (pm_q != PmEnter)) begin
      enter_cycles <= 0;
    end else begin
      enter_cycles <= enter_cycles + 1;
    end
  end

  a_pm_enter_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (timeout_i != '0) && (pm_q == PmEnter) |-> (enter_cycles <= 32'(timeout_i >> 1)))
  else
    $error(
        "dnb_lsm: L1/L2 request step lasted %0d cycles, time-out %0d", enter_cycles + 1, timeout_i
    );

  a_pm_enter_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pm_q == PmEnter) && (pm_d != PmEnter) |->
      (state_d inside {LS_L1, LS_L2, LS_RETRAIN, LS_LINKERROR}))
  else $error("dnb_lsm: L1/L2 request step left for %s", state_d.name());

  a_pm_deny :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pm_q == PmNone) && pm_deny_i |-> (pm_d == PmNone))
  else $error("dnb_lsm: PM entry started while PM_DENY is set");

  // Cover point of the test plan: a PM entry drains while flits are still unacknowledged.
  c_pm_drain_unacked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (pm_q == PmDrain) && !retry_empty_i);

  a_pm_nak_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pm_nak_set |-> (state_q == LS_ACTIVE))
  else $error("dnb_lsm: LM_PM_NAK queued outside ACTIVE");

endmodule
