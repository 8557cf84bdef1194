// dnb_regs_file: the register file of the registers section, in the link clock domain.
// Two access ports: port A from the APB crossing, port B from the remote register agent (the
// partner's accesses). Port A has priority; an access is accepted in the cycle valid and ready
// are high and answered one cycle later (rsp_valid pulse with read data and error). Port B
// cannot write CMD or the RR_* registers (error). An RR_CMD write while the remote agent is
// busy starts nothing and is answered with an error (PSLVERR) and RR_STATUS.CMD_ERR, which the
// next accepted RR_CMD clears. Counters count the units' event pulses,
// INT_STATUS collects error events and link up/down, ERR_FIRST holds the first error since
// ERR_CLR. irq_o is a level, registered: any enabled INT_STATUS bit, one cycle later.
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

  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  localparam int unsigned FAIL_WORDS = (PL + 31) / 32;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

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

  // Control registers -------------------------------------------------------------------------
  logic [31:0] ctrl_q;
  logic [15:0] arb_q;
  logic [15:0] flit_tmr_q;
  logic [31:0] ack_tmr_q;
  logic [19:0] replay_q;
  logic [23:0] train_tmo_q;
  logic [23:0] relock_q;
  logic [23:0] pattern_q;
  logic [15:0] sb_tmo_q;
  logic [7:0] eq_q;
  logic [3:0] lane_fail_sel_q;
  logic [7:0] lane_sel_q;
  logic [31:0] int_enable_q;
  logic [15:0] rr_addr_q;
  logic [31:0] rr_wdata_q;

  logic remote_denied;
  assign remote_denied = acc_remote && acc_req.write &&
      (acc_req.addr == R_CMD || acc_req.addr == R_RR_CMD || acc_req.addr == R_RR_ADDR ||
       acc_req.addr == R_RR_WDATA);

  logic wr_ok;
  assign wr_ok = wr_en && !remote_denied;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctrl_q          <= {24'd0, 3'b111, 1'b0, CFG.MAX_RATE[1:0], 1'b0, 1'b1};
      arb_q           <= ARB_RESET;
      flit_tmr_q      <= {ACK_THRESHOLD_RESET, 8'd0};
      ack_tmr_q       <= {CREDIT_TIMEOUT_RESET, ACK_TIMEOUT_RESET};
      replay_q        <= {REPLAY_MAX_RESET, REPLAY_TIMEOUT_RESET};
      train_tmo_q     <= TRAIN_TIMEOUT_RESET;
      relock_q        <= RELOCK_RESET;
      pattern_q       <= {8'd0, PATTERN_WORDS_RESET};
      sb_tmo_q        <= SB_TIMEOUT_RESET;
      eq_q            <= 8'd0;
      lane_fail_sel_q <= 4'd0;
      lane_sel_q      <= 8'd0;
      int_enable_q    <= 32'd0;
      rr_addr_q       <= 16'd0;
      rr_wdata_q      <= 32'd0;
    end else begin
      if (wr_at(R_CTRL, wr_ok, acc_req.addr)) ctrl_q <= {24'd0, acc_req.wdata[7:0]};
      if (wr_at(R_ARB, wr_ok, acc_req.addr)) arb_q <= acc_req.wdata[15:0];
      if (wr_at(R_FLIT_TMR, wr_ok, acc_req.addr)) flit_tmr_q <= acc_req.wdata[15:0];
      if (wr_at(R_ACK_TMR, wr_ok, acc_req.addr)) ack_tmr_q <= acc_req.wdata;
      if (wr_at(R_REPLAY, wr_ok, acc_req.addr)) replay_q <= acc_req.wdata[19:0];
      if (wr_at(R_TRAIN_TMO, wr_ok, acc_req.addr)) train_tmo_q <= acc_req.wdata[23:0];
      if (wr_at(R_RELOCK, wr_ok, acc_req.addr)) relock_q <= acc_req.wdata[23:0];
      if (wr_at(R_PATTERN, wr_ok, acc_req.addr)) pattern_q <= acc_req.wdata[23:0];
      if (wr_at(R_SB_TMO, wr_ok, acc_req.addr)) sb_tmo_q <= acc_req.wdata[15:0];
      if (wr_at(R_EQ, wr_ok, acc_req.addr)) eq_q <= acc_req.wdata[7:0];
      if (wr_at(R_LANE_FAIL_SEL, wr_ok, acc_req.addr)) lane_fail_sel_q <= acc_req.wdata[3:0];
      if (wr_at(R_LANE_SEL, wr_ok, acc_req.addr)) lane_sel_q <= acc_req.wdata[7:0];
      if (wr_at(R_INT_ENABLE, wr_ok, acc_req.addr)) int_enable_q <= acc_req.wdata & INT_MASK;
      if (wr_at(R_RR_ADDR, wr_ok, acc_req.addr)) rr_addr_q <= acc_req.wdata[15:0];
      if (wr_at(R_RR_WDATA, wr_ok, acc_req.addr)) rr_wdata_q <= acc_req.wdata;
    end
  end

  // Command pulses ---------------------------------------------------------------------------
  logic [3:0] cmd_pulse;
  logic [1:0] rr_cmd_pulse;
  assign cmd_pulse = wr_at(R_CMD, wr_ok, acc_req.addr) ? acc_req.wdata[3:0] : 4'd0;
  assign rr_cmd_pulse = wr_at(R_RR_CMD, wr_ok, acc_req.addr) ? acc_req.wdata[1:0] : 2'd0;

  logic [3:0] cmd_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_q <= 4'd0;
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
  assign rr_addr_o  = rr_addr_q;
  assign rr_wdata_o = rr_wdata_q;

  // Control fields to the units ---------------------------------------------------------------
  always_comb begin
    csr.ctrl = '0;
    csr.ctrl.link_en = ctrl_q[0];
    csr.ctrl.idle_fill = ctrl_q[1];
    csr.ctrl.rate_cap = ctrl_q[3:2];
    csr.ctrl.half_width_cap = ctrl_q[4];
    csr.ctrl.fmt_mask = ctrl_q[7:5];
    csr.ctrl.retrain_req = cmd_q[0];
    csr.ctrl.pm_req = cmd_q[1] ? 2'd1 : (cmd_q[2] ? 2'd2 : 2'd0);
    csr.ctrl.pm_exit = cmd_q[3];
    csr.ctrl.arb_weight = arb_q;
    csr.ctrl.partial_flit_timeout = flit_tmr_q[7:0];
    csr.ctrl.ack_threshold = flit_tmr_q[15:8];
    csr.ctrl.ack_timeout = ack_tmr_q[15:0];
    csr.ctrl.credit_timeout = ack_tmr_q[31:16];
    csr.ctrl.replay_timeout = replay_q[15:0];
    csr.ctrl.replay_max = replay_q[19:16];
    csr.ctrl.train_timeout = train_tmo_q;
    csr.ctrl.relock_time = relock_q;
    csr.ctrl.pattern_words = pattern_q[15:0];
    csr.ctrl.pattern_err_max = pattern_q[23:16];
    csr.ctrl.sb_timeout = sb_tmo_q;
    csr.ctrl.tx_eq_preset = eq_q[3:0];
    csr.ctrl.rx_eq_preset = eq_q[7:4];
    csr.ctrl.lane_sel = lane_sel_q;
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
  assign int_clear = wr_at(R_INT_STATUS, wr_ok, acc_req.addr) ? acc_req.wdata : 32'd0;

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
  logic        err_clr;
  assign err_clr = wr_at(R_ERR_CLR, wr_ok, acc_req.addr) && acc_req.wdata[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stamp_q <= 16'd0;
      err_first_q <= 32'd0;
    end else begin
      stamp_q <= stamp_q + 16'd1;
      if (err_clr) begin
        err_first_q <= 32'd0;
      end else if (!err_first_q[15] && (first_code != 4'd0)) begin
        err_first_q <= {stamp_q, 1'b1, 3'd0, csr.lsm_state, csr.ltsm_state, first_code};
      end
    end
  end

  logic [NUM_CNT-1:0][31:0] cnt_q;
  logic cnt_clr;
  assign cnt_clr = wr_at(R_CNT_CLR, wr_ok, acc_req.addr) && acc_req.wdata[0];

  for (genvar c = 0; c < NUM_CNT; c++) begin : g_cnt
    always_ff @(posedge clk_i) begin
      if (!rst_ni || cnt_clr) begin
        cnt_q[c] <= 32'd0;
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
  logic [31:0] lane_fail_word;
  logic [ 2:0] fmt_cap;

  assign fmt_cap = dnb_cfg_pkg::fmt256_supported(CFG) ? 3'b111 : 3'b011;
  assign cap0 = {
    8'd0,
    5'(CFG.LANE_WORD_BITS),
    fmt_cap,
    2'(CFG.MAX_RATE),
    4'(CFG.SPARES),
    7'(CFG.LANES),
    3'(CFG.NUM_MODULES)
  };
  assign cap1 = {
    4'($clog2(CFG.DESKEW_DEPTH)), 12'(CFG.CREDIT_SLOTS), 8'(CFG.OUTSTANDING), 8'(CFG.RETRY_DEPTH)
  };
  assign status = {
    6'd0,
    csr.adp_retry_used,
    4'(csr.ltsm_reversed),
    link_up_i,
    csr.adp_fmt,
    csr.ltsm_half_width,
    csr.ltsm_rate,
    csr.lsm_state,
    csr.ltsm_state
  };

  // Failed-lane mask word: module LANE_FAIL_SEL[3:2], 32-bit word LANE_FAIL_SEL[1:0].
  logic [M-1:0][FAIL_WORDS*32-1:0] fail_padded;
  for (genvar m = 0; m < M; m++) begin : g_fail
    assign fail_padded[m] = (FAIL_WORDS * 32)'(csr.ltsm_lane_fail[m]);
  end

  always_comb begin
    lane_fail_word = 32'd0;
    for (int m = 0; m < M; m++) begin
      for (int w = 0; w < FAIL_WORDS; w++) begin
        if (lane_fail_sel_q[3:2] == 2'(m) && lane_fail_sel_q[1:0] == 2'(w)) begin
          lane_fail_word = fail_padded[m][32*w+:32];
        end
      end
    end
  end

  logic [31:0] rdata;
  logic        rerr;
  always_comb begin
    rdata = 32'd0;
    rerr  = 1'b0;
    unique case (acc_req.addr)
      R_ID: rdata = ID_VALUE;
      R_CAP0: rdata = cap0;
      R_CAP1: rdata = cap1;
      R_CTRL: rdata = ctrl_q;
      R_CMD: rdata = 32'd0;
      R_ARB: rdata = {16'd0, arb_q};
      R_FLIT_TMR: rdata = {16'd0, flit_tmr_q};
      R_ACK_TMR: rdata = ack_tmr_q;
      R_REPLAY: rdata = {12'd0, replay_q};
      R_TRAIN_TMO: rdata = {8'd0, train_tmo_q};
      R_RELOCK: rdata = {8'd0, relock_q};
      R_PATTERN: rdata = {8'd0, pattern_q};
      R_SB_TMO: rdata = {16'd0, sb_tmo_q};
      R_EQ: rdata = {24'd0, eq_q};
      R_STATUS: rdata = status;
      R_OUTSTANDING: rdata = {16'd0, csr.prot_rd_outstanding, csr.prot_wr_outstanding};
      R_LANE_FAIL: rdata = lane_fail_word;
      R_LANE_FAIL_SEL: rdata = {28'd0, lane_fail_sel_q};
      R_LANE_SEL: rdata = {24'd0, lane_sel_q};
      R_LANE_ERR: rdata = {16'd0, csr.phy_lane_err};
      R_INT_STATUS: rdata = int_status_q;
      R_INT_ENABLE: rdata = int_enable_q;
      R_ERR_FIRST: rdata = err_first_q;
      R_ERR_CLR: rdata = 32'd0;
      R_CNT_CLR: rdata = 32'd0;
      R_RR_ADDR: rdata = {16'd0, rr_addr_q};
      R_RR_WDATA: rdata = rr_wdata_q;
      R_RR_CMD: rdata = 32'd0;
      R_RR_STATUS: rdata = {28'd0, rr_cmd_err_q, rr_err_q, rr_done_q, rr_busy_i};
      R_RR_RDATA: rdata = rr_rdata_q;
      default: begin
        if (acc_req.addr >= R_CNT_BASE && acc_req.addr < R_CNT_BASE + 12'(4 * NUM_CNT) &&
            acc_req.addr[1:0] == 2'b00) begin
          rdata = cnt_q[acc_req.addr[4:2]];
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
