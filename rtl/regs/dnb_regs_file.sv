// dnb_regs_file: the register file of the registers section, in the link clock domain.
// Two access ports: port A from the APB crossing, port B from the remote register agent (the
// partner's accesses). Port A has priority; an access is accepted in the cycle valid and ready
// are high and answered one cycle later (rsp_valid pulse with read data and error). Port B
// cannot write CMD or the RR_* registers (error). An RR_CMD write while the remote agent is
// busy starts nothing and is answered with an error (PSLVERR) and RR_STATUS.CMD_ERR, which the
// next accepted RR_CMD clears. Counters count the units' event pulses,
// INT_STATUS collects error events and link up/down, ERR_FIRST holds the first error since
// ERR_CLR (an error in the cycle of the clear is the first one after it; a counter event in the
// cycle of CNT_CLR is counted from zero). irq_o is a level, registered: any enabled INT_STATUS
// bit, one cycle later.
module dnb_regs_file #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Port A: local APB accesses.
    input  logic                                          a_valid_i,
    output logic                                          a_ready_o,
    input  dnb_regs_pkg::reg_req_t                        a_req_i,
    output logic                                          a_rsp_valid_o,
    output dnb_regs_pkg::reg_rsp_t                        a_rsp_o,
    // Port B: the partner's accesses through the remote agent.
    input  logic                                          b_valid_i,
    output logic                                          b_ready_o,
    input  dnb_regs_pkg::reg_req_t                        b_req_i,
    output logic                                          b_rsp_valid_o,
    output dnb_regs_pkg::reg_rsp_t                        b_rsp_o,
    // Local remote-access command to the remote agent, and its result.
    output logic                                          rr_start_o,
    output logic                                          rr_write_o,
    output logic                   [                15:0] rr_addr_o,
    output logic                   [                31:0] rr_wdata_o,
    input  logic                                          rr_busy_i,
    input  logic                                          rr_done_i,
    input  logic                                          rr_err_i,
    input  logic                   [                31:0] rr_rdata_i,
    input  logic                   [dnb_pkg::NUM_ERR-1:0] rr_evt_i,
    // Units.
           dnb_csr_if.regs                                csr,
    input  logic                                          link_up_i,
    // Interrupt (level, link clock).
    output logic                                          irq_o
);
  import dnb_pkg::*;
  import dnb_regs_pkg::*;
  import dnb_regs_map_pkg::*;

  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  localparam int unsigned FAIL_WORDS = (PL + 31) / 32;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  // RATE_CAP resets to the configuration's highest rate.
  localparam logic [31:0] CtrlReset = CTRL_RESET_BASE | fput(
      CTRL_RATE_CAP_LSB, CTRL_RATE_CAP_WIDTH, 32'(CFG.MAX_RATE)
  );

  // INT_STATUS keeps one bit per error code at the code's value; the counters sit at
  // consecutive words in cnt_e order.
  if (INT_STATUS_CRC_LSB != int'(ERR_CRC) || INT_STATUS_PHY_LINK_LSB != int'(ERR_PHY_LINK) ||
      INT_STATUS_SB_TIMEOUT_LSB != int'(ERR_SB_TIMEOUT)) begin : g_chk_int_bits
    $error("dnb_regs_file: INT_STATUS bits differ from the error codes");
  end
  if (CNT_SEQ_ERR_OFFSET != CNT_FLIT_TX_OFFSET + 12'(4 * (NUM_CNT - 1))) begin : g_chk_cnt
    $error("dnb_regs_file: counter registers are not NUM_CNT consecutive words");
  end


  // Access selection ------------------------------------------------------------------------
  logic     acc_valid;
  logic     acc_remote;
  reg_req_t acc_req;

  assign a_ready_o = 1'b1;
  assign b_ready_o = !a_valid_i;
  assign acc_valid = a_valid_i || b_valid_i;
  assign acc_remote = !a_valid_i;
  assign acc_req = a_valid_i ? a_req_i : b_req_i;

  logic wr_en;
  assign wr_en = acc_valid && acc_req.write;

  function automatic logic wr_at(reg_addr_t a, logic en, reg_addr_t acc_addr);
    return en && (acc_addr == a);
  endfunction

  // Control registers: each holds the register's image, writable bits only -------------------
  logic [31:0] ctrl_q;
  logic [31:0] arb_q;
  logic [31:0] flit_tmr_q;
  logic [31:0] ack_tmr_q;
  logic [31:0] replay_q;
  logic [31:0] train_tmo_q;
  logic [31:0] relock_q;
  logic [31:0] pattern_q;
  logic [31:0] sb_tmo_q;
  logic [31:0] train_resend_q;
  logic [31:0] eq_q;
  logic [31:0] lane_fail_sel_q;
  logic [31:0] lane_sel_q;
  logic [31:0] int_enable_q;
  logic [31:0] rr_addr_q;
  logic [31:0] rr_wdata_q;

  logic remote_denied;
  assign remote_denied = acc_remote && acc_req.write &&
      (acc_req.addr == CMD_OFFSET || acc_req.addr == RR_CMD_OFFSET ||
       acc_req.addr == RR_ADDR_OFFSET || acc_req.addr == RR_WDATA_OFFSET ||
       acc_req.addr == RR_STATUS_OFFSET || acc_req.addr == RR_RDATA_OFFSET);

  logic wr_ok;
  assign wr_ok = wr_en && !remote_denied;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctrl_q          <= CtrlReset;
      arb_q           <= ARB_RESET;
      flit_tmr_q      <= FLIT_TMR_RESET;
      ack_tmr_q       <= ACK_TMR_RESET;
      replay_q        <= REPLAY_RESET;
      train_tmo_q     <= TRAIN_TMO_RESET;
      relock_q        <= RELOCK_RESET;
      pattern_q       <= PATTERN_RESET;
      sb_tmo_q        <= SB_TMO_RESET;
      train_resend_q  <= TRAIN_RESEND_RESET;
      eq_q            <= 32'd0;
      lane_fail_sel_q <= 32'd0;
      lane_sel_q      <= 32'd0;
      int_enable_q    <= 32'd0;
      rr_addr_q       <= 32'd0;
      rr_wdata_q      <= 32'd0;
    end else begin
      if (wr_at(CTRL_OFFSET, wr_ok, acc_req.addr)) ctrl_q <= acc_req.wdata & CTRL_WMASK;
      if (wr_at(ARB_OFFSET, wr_ok, acc_req.addr)) arb_q <= acc_req.wdata & ARB_WMASK;
      if (wr_at(FLIT_TMR_OFFSET, wr_ok, acc_req.addr)) flit_tmr_q <= acc_req.wdata & FLIT_TMR_WMASK;
      if (wr_at(ACK_TMR_OFFSET, wr_ok, acc_req.addr)) ack_tmr_q <= acc_req.wdata & ACK_TMR_WMASK;
      if (wr_at(REPLAY_OFFSET, wr_ok, acc_req.addr)) replay_q <= acc_req.wdata & REPLAY_WMASK;
      if (wr_at(TRAIN_TMO_OFFSET, wr_ok, acc_req.addr)) begin
        train_tmo_q <= acc_req.wdata & TRAIN_TMO_WMASK;
      end
      if (wr_at(RELOCK_OFFSET, wr_ok, acc_req.addr)) relock_q <= acc_req.wdata & RELOCK_WMASK;
      if (wr_at(PATTERN_OFFSET, wr_ok, acc_req.addr)) pattern_q <= acc_req.wdata & PATTERN_WMASK;
      if (wr_at(SB_TMO_OFFSET, wr_ok, acc_req.addr)) sb_tmo_q <= acc_req.wdata & SB_TMO_WMASK;
      if (wr_at(TRAIN_RESEND_OFFSET, wr_ok, acc_req.addr)) begin
        train_resend_q <= acc_req.wdata & TRAIN_RESEND_WMASK;
      end
      if (wr_at(EQ_OFFSET, wr_ok, acc_req.addr)) eq_q <= acc_req.wdata & EQ_WMASK;
      if (wr_at(LANE_FAIL_SEL_OFFSET, wr_ok, acc_req.addr)) begin
        lane_fail_sel_q <= acc_req.wdata & LANE_FAIL_SEL_WMASK;
      end
      if (wr_at(LANE_SEL_OFFSET, wr_ok, acc_req.addr)) lane_sel_q <= acc_req.wdata & LANE_SEL_WMASK;
      if (wr_at(INT_ENABLE_OFFSET, wr_ok, acc_req.addr)) int_enable_q <= acc_req.wdata & INT_MASK;
      if (wr_at(RR_ADDR_OFFSET, wr_ok, acc_req.addr)) rr_addr_q <= acc_req.wdata & RR_ADDR_WMASK;
      if (wr_at(RR_WDATA_OFFSET, wr_ok, acc_req.addr)) rr_wdata_q <= acc_req.wdata & RR_WDATA_WMASK;
    end
  end

  // Command pulses ---------------------------------------------------------------------------
  logic [31:0] cmd_pulse;
  logic [ 1:0] rr_cmd_pulse;  // {write, read}
  logic        rr_cmd_wr;
  assign cmd_pulse = wr_at(CMD_OFFSET, wr_ok, acc_req.addr) ? (acc_req.wdata & CMD_WMASK) : 32'd0;
  assign rr_cmd_wr = wr_at(RR_CMD_OFFSET, wr_ok, acc_req.addr);
  assign rr_cmd_pulse = {
    rr_cmd_wr && acc_req.wdata[RR_CMD_WRITE_LSB], rr_cmd_wr && acc_req.wdata[RR_CMD_READ_LSB]
  };

  logic [31:0] cmd_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_q <= 32'd0;
    end else begin
      cmd_q <= cmd_pulse;
    end
  end

  logic rr_cmd_refused;
  logic rr_cmd_err_q;
  assign rr_start_o = (rr_cmd_pulse != 2'd0) && !rr_busy_i;
  assign rr_cmd_refused = (rr_cmd_pulse != 2'd0) && rr_busy_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rr_cmd_err_q <= 1'b0;
    end else if (rr_start_o) begin
      rr_cmd_err_q <= 1'b0;
    end else if (rr_cmd_refused) begin
      rr_cmd_err_q <= 1'b1;
    end
  end
  assign rr_write_o = rr_cmd_pulse[1];
  assign rr_addr_o  = rr_addr_q[RR_ADDR_ADDR_LSB+:RR_ADDR_ADDR_WIDTH];
  assign rr_wdata_o = rr_wdata_q[RR_WDATA_DATA_LSB+:RR_WDATA_DATA_WIDTH];

  // Control fields to the units ---------------------------------------------------------------
  always_comb begin
    csr.ctrl = '0;
    csr.ctrl.link_en = ctrl_q[CTRL_LINK_EN_LSB];
    csr.ctrl.idle_fill = ctrl_q[CTRL_IDLE_FILL_LSB];
    csr.ctrl.rate_cap = ctrl_q[CTRL_RATE_CAP_LSB+:CTRL_RATE_CAP_WIDTH];
    csr.ctrl.half_width_cap = ctrl_q[CTRL_HALF_WIDTH_CAP_LSB];
    csr.ctrl.fmt_mask = ctrl_q[CTRL_FMT_MASK_LSB+:CTRL_FMT_MASK_WIDTH];
    csr.ctrl.pm_deny = ctrl_q[CTRL_PM_DENY_LSB];
    csr.ctrl.retrain_req = cmd_q[CMD_RETRAIN_LSB];
    csr.ctrl.pm_req = cmd_q[CMD_PM_L1_LSB] ? 2'd1 : (cmd_q[CMD_PM_L2_LSB] ? 2'd2 : 2'd0);
    csr.ctrl.pm_exit = cmd_q[CMD_PM_EXIT_LSB];
    csr.ctrl.arb_weight = {
      arb_q[ARB_CREDIT_LSB+:ARB_CREDIT_WIDTH],
      arb_q[ARB_STREAM_LSB+:ARB_STREAM_WIDTH],
      arb_q[ARB_RSP_LSB+:ARB_RSP_WIDTH],
      arb_q[ARB_REQ_LSB+:ARB_REQ_WIDTH]
    };
    csr.ctrl.partial_flit_timeout =
        flit_tmr_q[FLIT_TMR_PARTIAL_FLIT_TIMEOUT_LSB+:FLIT_TMR_PARTIAL_FLIT_TIMEOUT_WIDTH];
    csr.ctrl.ack_threshold = flit_tmr_q[FLIT_TMR_ACK_THRESHOLD_LSB+:FLIT_TMR_ACK_THRESHOLD_WIDTH];
    csr.ctrl.ack_timeout = ack_tmr_q[ACK_TMR_ACK_TIMEOUT_LSB+:ACK_TMR_ACK_TIMEOUT_WIDTH];
    csr.ctrl.credit_timeout = ack_tmr_q[ACK_TMR_CREDIT_TIMEOUT_LSB+:ACK_TMR_CREDIT_TIMEOUT_WIDTH];
    csr.ctrl.replay_timeout = replay_q[REPLAY_REPLAY_TIMEOUT_LSB+:REPLAY_REPLAY_TIMEOUT_WIDTH];
    csr.ctrl.replay_max = replay_q[REPLAY_REPLAY_MAX_LSB+:REPLAY_REPLAY_MAX_WIDTH];
    csr.ctrl.train_timeout =
        train_tmo_q[TRAIN_TMO_TRAIN_TIMEOUT_LSB+:TRAIN_TMO_TRAIN_TIMEOUT_WIDTH];
    csr.ctrl.relock_time = relock_q[RELOCK_RELOCK_TIME_LSB+:RELOCK_RELOCK_TIME_WIDTH];
    csr.ctrl.resend_period =
        train_resend_q[TRAIN_RESEND_RESEND_PERIOD_LSB+:TRAIN_RESEND_RESEND_PERIOD_WIDTH];
    csr.ctrl.pattern_words = pattern_q[PATTERN_PATTERN_WORDS_LSB+:PATTERN_PATTERN_WORDS_WIDTH];
    csr.ctrl.pattern_err_max =
        pattern_q[PATTERN_PATTERN_ERR_MAX_LSB+:PATTERN_PATTERN_ERR_MAX_WIDTH];
    csr.ctrl.sb_timeout = sb_tmo_q[SB_TMO_SB_TIMEOUT_LSB+:SB_TMO_SB_TIMEOUT_WIDTH];
    csr.ctrl.tx_eq_preset = eq_q[EQ_TX_EQ_PRESET_LSB+:EQ_TX_EQ_PRESET_WIDTH];
    csr.ctrl.rx_eq_preset = eq_q[EQ_RX_EQ_PRESET_LSB+:EQ_RX_EQ_PRESET_WIDTH];
    csr.ctrl.lane_sel = lane_sel_q[LANE_SEL_LANE_LSB+:LANE_SEL_LANE_WIDTH];
  end

  // Events, counters, interrupts and first error ---------------------------------------------
  logic [NUM_ERR-1:0] err_evt;
  logic [NUM_CNT-1:0] cnt_evt;
  assign err_evt = csr.ltsm_err | csr.adp_err | csr.phy_err | csr.sb_err | csr.prot_err | rr_evt_i;
  // A retrain is counted once, when the LTSM enters RETRAIN: the adapter's LSM enters its own
  // RETRAIN for the same retrain a few cycles apart, and an OR of the two pulses would count it
  // twice.
  localparam logic [NUM_CNT-1:0] AdpCntMask = ~(NUM_CNT'(1) << CNT_RETRAIN);

  assign cnt_evt = csr.ltsm_cnt | (csr.adp_cnt & AdpCntMask) | csr.sb_cnt;

  logic link_up_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= link_up_i;
    end
  end

  logic [31:0] int_set;
  always_comb begin
    int_set = '0;
    int_set[NUM_ERR-1:1] = err_evt[NUM_ERR-1:1];
    int_set[INT_LINK_UP] = link_up_i && !link_up_q;
    int_set[INT_LINK_DOWN] = !link_up_i && link_up_q;
    int_set[INT_RR_DONE] = rr_done_i;
  end

  logic [31:0] int_status_q;
  logic [31:0] int_clear;
  assign int_clear = wr_at(INT_STATUS_OFFSET, wr_ok, acc_req.addr) ? acc_req.wdata : 32'd0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      int_status_q <= 32'd0;
    end else begin
      // A new event wins over a clear in the same cycle, so no event is lost.
      int_status_q <= ((int_status_q & ~int_clear) | int_set) & INT_MASK;
    end
  end

  // The interrupt level crosses to the APB clock: it leaves this domain from a register, so the
  // synchronizer never samples the glitches of the OR of the status and enable bits.
  logic irq_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  assign irq_o = irq_q;

  // First error: lowest error code among those in the first cycle with any error.
  logic [3:0] first_code;
  always_comb begin
    first_code = 4'd0;
    for (int i = NUM_ERR - 1; i >= 1; i--) begin
      if (err_evt[i]) first_code = 4'(i);
    end
  end

  logic [15:0] stamp_q;
  logic [31:0] err_first_q;
  logic [31:0] err_first_word;
  logic        err_clr;

  assign err_first_word = fput(
      ERR_FIRST_STAMP_LSB, ERR_FIRST_STAMP_WIDTH, 32'(stamp_q)
  ) | fput(
      ERR_FIRST_VALID_LSB, ERR_FIRST_VALID_WIDTH, 32'd1
  ) | fput(
      ERR_FIRST_LSM_STATE_LSB, ERR_FIRST_LSM_STATE_WIDTH, 32'(csr.lsm_state)
  ) | fput(
      ERR_FIRST_LTSM_STATE_LSB, ERR_FIRST_LTSM_STATE_WIDTH, 32'(csr.ltsm_state)
  ) | fput(
      ERR_FIRST_CODE_LSB, ERR_FIRST_CODE_WIDTH, 32'(first_code)
  );
  assign err_clr = wr_at(ERR_CLR_OFFSET, wr_ok, acc_req.addr) && acc_req.wdata[ERR_CLR_CLEAR_LSB];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stamp_q <= 16'd0;
      err_first_q <= 32'd0;
    end else begin
      stamp_q <= stamp_q + 16'd1;
      // An error in the cycle of the clear is the first error after it.
      if ((err_clr || !err_first_q[ERR_FIRST_VALID_LSB]) && (first_code != 4'd0)) begin
        err_first_q <= err_first_word;
      end else if (err_clr) begin
        err_first_q <= 32'd0;
      end
    end
  end

  logic [NUM_CNT-1:0][31:0] cnt_q;
  logic cnt_clr;
  assign cnt_clr = wr_at(CNT_CLR_OFFSET, wr_ok, acc_req.addr) && acc_req.wdata[CNT_CLR_CLEAR_LSB];

  // An event in the cycle of the clear is counted from zero.
  for (genvar c = 0; c < NUM_CNT; c++) begin : g_cnt
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cnt_q[c] <= 32'd0;
      end else if (cnt_clr) begin
        cnt_q[c] <= {31'd0, cnt_evt[c]};
      end else if (cnt_evt[c]) begin
        cnt_q[c] <= cnt_q[c] + 32'd1;
      end
    end
  end

  // Remote access result.
  logic [31:0] rr_rdata_q;
  logic        rr_done_q;
  logic        rr_err_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rr_done_q  <= 1'b0;
      rr_err_q   <= 1'b0;
      rr_rdata_q <= 32'd0;
    end else if (rr_start_o) begin
      rr_done_q <= 1'b0;
      rr_err_q  <= 1'b0;
    end else if (rr_done_i) begin
      rr_done_q  <= 1'b1;
      rr_err_q   <= rr_err_i;
      rr_rdata_q <= rr_rdata_i;
    end
  end

  // Read mux -------------------------------------------------------------------------------
  logic [31:0] cap0;
  logic [31:0] cap1;
  logic [31:0] status;
  logic [31:0] outstanding;
  logic [31:0] rr_status;
  logic [31:0] lane_fail_word;
  logic [ 2:0] fmt_cap;

  assign fmt_cap = dnb_cfg_pkg::fmt256_supported(CFG) ? 3'b111 : 3'b011;
  assign cap0 = fput(
      CAP0_MODULES_LSB, CAP0_MODULES_WIDTH, 32'(CFG.NUM_MODULES)
  ) | fput(
      CAP0_LANES_LSB, CAP0_LANES_WIDTH, 32'(CFG.LANES)
  ) | fput(
      CAP0_SPARES_LSB, CAP0_SPARES_WIDTH, 32'(CFG.SPARES)
  ) | fput(
      CAP0_MAX_RATE_LSB, CAP0_MAX_RATE_WIDTH, 32'(CFG.MAX_RATE)
  ) | fput(
      CAP0_FORMATS_LSB, CAP0_FORMATS_WIDTH, 32'(fmt_cap)
  ) | fput(
      CAP0_LANE_WORD_BITS_LSB, CAP0_LANE_WORD_BITS_WIDTH, 32'(CFG.LANE_WORD_BITS)
  );
  assign cap1 = fput(
      CAP1_RETRY_DEPTH_LSB, CAP1_RETRY_DEPTH_WIDTH, 32'(CFG.RETRY_DEPTH)
  ) | fput(
      CAP1_OUTSTANDING_LSB, CAP1_OUTSTANDING_WIDTH, 32'(CFG.OUTSTANDING)
  ) | fput(
      CAP1_CREDIT_SLOTS_LSB, CAP1_CREDIT_SLOTS_WIDTH, 32'(CFG.CREDIT_SLOTS)
  ) | fput(
      CAP1_DESKEW_LOG2_LSB, CAP1_DESKEW_LOG2_WIDTH, 32'($clog2(CFG.DESKEW_DEPTH))
  );
  assign status = fput(
      STATUS_LTSM_STATE_LSB, STATUS_LTSM_STATE_WIDTH, 32'(csr.ltsm_state)
  ) | fput(
      STATUS_LSM_STATE_LSB, STATUS_LSM_STATE_WIDTH, 32'(csr.lsm_state)
  ) | fput(
      STATUS_RATE_LSB, STATUS_RATE_WIDTH, 32'(csr.ltsm_rate)
  ) | fput(
      STATUS_HALF_WIDTH_LSB, STATUS_HALF_WIDTH_WIDTH, 32'(csr.ltsm_half_width)
  ) | fput(
      STATUS_FORMAT_LSB, STATUS_FORMAT_WIDTH, 32'(csr.adp_fmt)
  ) | fput(
      STATUS_LINK_UP_LSB, STATUS_LINK_UP_WIDTH, 32'(link_up_i)
  ) | fput(
      STATUS_REVERSED_LSB, STATUS_REVERSED_WIDTH, 32'(csr.ltsm_reversed)
  ) | fput(
      STATUS_RETRY_USED_LSB, STATUS_RETRY_USED_WIDTH, 32'(csr.adp_retry_used)
  );
  assign outstanding = fput(
      OUTSTANDING_WRITES_LSB, OUTSTANDING_WRITES_WIDTH, 32'(csr.prot_wr_outstanding)
  ) | fput(
      OUTSTANDING_READS_LSB, OUTSTANDING_READS_WIDTH, 32'(csr.prot_rd_outstanding)
  );
  assign rr_status = fput(
      RR_STATUS_BUSY_LSB, RR_STATUS_BUSY_WIDTH, 32'(rr_busy_i)
  ) | fput(
      RR_STATUS_DONE_LSB, RR_STATUS_DONE_WIDTH, 32'(rr_done_q)
  ) | fput(
      RR_STATUS_ERR_LSB, RR_STATUS_ERR_WIDTH, 32'(rr_err_q)
  ) | fput(
      RR_STATUS_CMD_ERR_LSB, RR_STATUS_CMD_ERR_WIDTH, 32'(rr_cmd_err_q)
  );

  // Failed-lane mask word: module LANE_FAIL_SEL.MODULE, 32-bit word LANE_FAIL_SEL.WORD.
  logic [M-1:0][FAIL_WORDS*32-1:0] fail_padded;
  logic [LANE_FAIL_SEL_MODULE_WIDTH-1:0] fail_module;
  logic [LANE_FAIL_SEL_WORD_WIDTH-1:0] fail_word;
  for (genvar m = 0; m < M; m++) begin : g_fail
    assign fail_padded[m] = (FAIL_WORDS * 32)'(csr.ltsm_lane_fail[m]);
  end
  assign fail_module = lane_fail_sel_q[LANE_FAIL_SEL_MODULE_LSB+:LANE_FAIL_SEL_MODULE_WIDTH];
  assign fail_word   = lane_fail_sel_q[LANE_FAIL_SEL_WORD_LSB+:LANE_FAIL_SEL_WORD_WIDTH];

  always_comb begin
    lane_fail_word = 32'd0;
    for (int m = 0; m < M; m++) begin
      for (int w = 0; w < FAIL_WORDS; w++) begin
        if (fail_module == LANE_FAIL_SEL_MODULE_WIDTH'(m) &&
            fail_word == LANE_FAIL_SEL_WORD_WIDTH'(w)) begin
          lane_fail_word = fail_padded[m][32*w+:32];
        end
      end
    end
  end

  // Byte offset within the counter block (the counters are words from CNT_FLIT_TX).
  localparam int unsigned CntRelBits = $clog2(NUM_CNT) + 2;
  logic [CntRelBits-1:0] cnt_rel;
  assign cnt_rel = CntRelBits'(acc_req.addr - CNT_FLIT_TX_OFFSET);

  logic [31:0] rdata;
  logic        rerr;
  always_comb begin
    rdata = 32'd0;
    rerr  = 1'b0;
    unique case (acc_req.addr)
      ID_OFFSET: rdata = ID_VALUE_RESET;
      CAP0_OFFSET: rdata = cap0;
      CAP1_OFFSET: rdata = cap1;
      CTRL_OFFSET: rdata = ctrl_q;
      CMD_OFFSET: rdata = 32'd0;
      ARB_OFFSET: rdata = arb_q;
      FLIT_TMR_OFFSET: rdata = flit_tmr_q;
      ACK_TMR_OFFSET: rdata = ack_tmr_q;
      REPLAY_OFFSET: rdata = replay_q;
      TRAIN_TMO_OFFSET: rdata = train_tmo_q;
      RELOCK_OFFSET: rdata = relock_q;
      PATTERN_OFFSET: rdata = pattern_q;
      SB_TMO_OFFSET: rdata = sb_tmo_q;
      TRAIN_RESEND_OFFSET: rdata = train_resend_q;
      EQ_OFFSET: rdata = eq_q;
      STATUS_OFFSET: rdata = status;
      OUTSTANDING_OFFSET: rdata = outstanding;
      LANE_FAIL_OFFSET: rdata = lane_fail_word;
      LANE_FAIL_SEL_OFFSET: rdata = lane_fail_sel_q;
      LANE_SEL_OFFSET: rdata = lane_sel_q;
      LANE_ERR_OFFSET:
      rdata = fput(LANE_ERR_COUNT_LSB, LANE_ERR_COUNT_WIDTH, 32'(csr.phy_lane_err));
      INT_STATUS_OFFSET: rdata = int_status_q;
      INT_ENABLE_OFFSET: rdata = int_enable_q;
      ERR_FIRST_OFFSET: rdata = err_first_q;
      ERR_CLR_OFFSET: rdata = 32'd0;
      CNT_CLR_OFFSET: rdata = 32'd0;
      RR_ADDR_OFFSET: rdata = rr_addr_q;
      RR_WDATA_OFFSET: rdata = rr_wdata_q;
      RR_CMD_OFFSET: rdata = 32'd0;
      RR_STATUS_OFFSET: rdata = rr_status;
      RR_RDATA_OFFSET: rdata = fput(RR_RDATA_DATA_LSB, RR_RDATA_DATA_WIDTH, rr_rdata_q);
      default: begin
        if (acc_req.addr >= CNT_FLIT_TX_OFFSET && acc_req.addr <= CNT_SEQ_ERR_OFFSET &&
            cnt_rel[1:0] == 2'b00) begin
          rdata = cnt_q[cnt_rel[$clog2(NUM_CNT)+1:2]];
        end else begin
          rerr = 1'b1;
        end
      end
    endcase
    if (remote_denied || rr_cmd_refused) rerr = 1'b1;
  end

  // Response register.
  reg_rsp_t rsp_q;
  logic     rsp_a_q;
  logic     rsp_b_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_a_q <= 1'b0;
      rsp_b_q <= 1'b0;
    end else begin
      rsp_a_q <= a_valid_i;
      rsp_b_q <= b_valid_i && !a_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid) begin
      rsp_q <= '{rdata: acc_req.write ? 32'd0 : rdata, err: rerr};
    end
  end

  assign a_rsp_valid_o = rsp_a_q;
  assign b_rsp_valid_o = rsp_b_q;
  assign a_rsp_o = rsp_q;
  assign b_rsp_o = rsp_q;

endmodule
