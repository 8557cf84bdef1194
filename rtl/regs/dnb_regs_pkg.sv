// dnb_regs_pkg: the register block's access types, the writable bits and reset values of its
// registers and the interrupt bits it names, all built from dnb_regs_map_pkg (offsets, field
// positions and reset values generated from the SystemRDL source by make regs; sw/dnb_regs.h
// carries the same values for software).
// No logic, no latency.
package dnb_regs_pkg;
  import dnb_regs_map_pkg::*;

  localparam int unsigned REG_ADDR_BITS = 12;
  typedef logic [REG_ADDR_BITS-1:0] reg_addr_t;

  // Fields by name: fmask gives a field's bits, fput a value placed in its field (positions
  // from dnb_regs_map_pkg).
  function automatic logic [31:0] fmask(int unsigned lsb, int unsigned width);
    return 32'((64'd1 << width) - 64'd1) << lsb;
  endfunction

  function automatic logic [31:0] fput(int unsigned lsb, int unsigned width, logic [31:0] value);
    return (value & fmask(0, width)) << lsb;
  endfunction

  // Writable bits (_WMASK) and reset values (_RESET) of the RW and W1P registers.
  localparam logic [31:0] CTRL_WMASK = fmask(
      CTRL_LINK_EN_LSB, CTRL_LINK_EN_WIDTH
  ) | fmask(
      CTRL_IDLE_FILL_LSB, CTRL_IDLE_FILL_WIDTH
  ) | fmask(
      CTRL_RATE_CAP_LSB, CTRL_RATE_CAP_WIDTH
  ) | fmask(
      CTRL_HALF_WIDTH_CAP_LSB, CTRL_HALF_WIDTH_CAP_WIDTH
  ) | fmask(
      CTRL_FMT_MASK_LSB, CTRL_FMT_MASK_WIDTH
  ) | fmask(
      CTRL_PM_DENY_LSB, CTRL_PM_DENY_WIDTH
  );
  // CTRL's reset value without RATE_CAP, which resets to the configuration's highest rate.
  localparam logic [31:0] CTRL_RESET_BASE = fput(
      CTRL_LINK_EN_LSB, CTRL_LINK_EN_WIDTH, CTRL_LINK_EN_RESET
  ) | fput(
      CTRL_IDLE_FILL_LSB, CTRL_IDLE_FILL_WIDTH, CTRL_IDLE_FILL_RESET
  ) | fput(
      CTRL_HALF_WIDTH_CAP_LSB, CTRL_HALF_WIDTH_CAP_WIDTH, CTRL_HALF_WIDTH_CAP_RESET
  ) | fput(
      CTRL_FMT_MASK_LSB, CTRL_FMT_MASK_WIDTH, CTRL_FMT_MASK_RESET
  ) | fput(
      CTRL_PM_DENY_LSB, CTRL_PM_DENY_WIDTH, CTRL_PM_DENY_RESET
  );
  localparam logic [31:0] ARB_WMASK = fmask(
      ARB_REQ_LSB, ARB_REQ_WIDTH
  ) | fmask(
      ARB_RSP_LSB, ARB_RSP_WIDTH
  ) | fmask(
      ARB_STREAM_LSB, ARB_STREAM_WIDTH
  ) | fmask(
      ARB_CREDIT_LSB, ARB_CREDIT_WIDTH
  );
  localparam logic [31:0] ARB_RESET = fput(
      ARB_REQ_LSB, ARB_REQ_WIDTH, ARB_REQ_RESET
  ) | fput(
      ARB_RSP_LSB, ARB_RSP_WIDTH, ARB_RSP_RESET
  ) | fput(
      ARB_STREAM_LSB, ARB_STREAM_WIDTH, ARB_STREAM_RESET
  ) | fput(
      ARB_CREDIT_LSB, ARB_CREDIT_WIDTH, ARB_CREDIT_RESET
  );
  localparam logic [31:0] FLIT_TMR_WMASK = fmask(
      FLIT_TMR_PARTIAL_FLIT_TIMEOUT_LSB, FLIT_TMR_PARTIAL_FLIT_TIMEOUT_WIDTH
  ) | fmask(
      FLIT_TMR_ACK_THRESHOLD_LSB, FLIT_TMR_ACK_THRESHOLD_WIDTH
  );
  localparam logic [31:0] FLIT_TMR_RESET = fput(
      FLIT_TMR_PARTIAL_FLIT_TIMEOUT_LSB,
      FLIT_TMR_PARTIAL_FLIT_TIMEOUT_WIDTH,
      FLIT_TMR_PARTIAL_FLIT_TIMEOUT_RESET
  ) | fput(
      FLIT_TMR_ACK_THRESHOLD_LSB, FLIT_TMR_ACK_THRESHOLD_WIDTH, FLIT_TMR_ACK_THRESHOLD_RESET
  );
  localparam logic [31:0] ACK_TMR_WMASK = fmask(
      ACK_TMR_ACK_TIMEOUT_LSB, ACK_TMR_ACK_TIMEOUT_WIDTH
  ) | fmask(
      ACK_TMR_CREDIT_TIMEOUT_LSB, ACK_TMR_CREDIT_TIMEOUT_WIDTH
  );
  localparam logic [31:0] ACK_TMR_RESET = fput(
      ACK_TMR_ACK_TIMEOUT_LSB, ACK_TMR_ACK_TIMEOUT_WIDTH, ACK_TMR_ACK_TIMEOUT_RESET
  ) | fput(
      ACK_TMR_CREDIT_TIMEOUT_LSB, ACK_TMR_CREDIT_TIMEOUT_WIDTH, ACK_TMR_CREDIT_TIMEOUT_RESET
  );
  localparam logic [31:0] REPLAY_WMASK = fmask(
      REPLAY_REPLAY_TIMEOUT_LSB, REPLAY_REPLAY_TIMEOUT_WIDTH
  ) | fmask(
      REPLAY_REPLAY_MAX_LSB, REPLAY_REPLAY_MAX_WIDTH
  );
  localparam logic [31:0] REPLAY_RESET = fput(
      REPLAY_REPLAY_TIMEOUT_LSB, REPLAY_REPLAY_TIMEOUT_WIDTH, REPLAY_REPLAY_TIMEOUT_RESET
  ) | fput(
      REPLAY_REPLAY_MAX_LSB, REPLAY_REPLAY_MAX_WIDTH, REPLAY_REPLAY_MAX_RESET
  );
  localparam logic [31:0] TRAIN_TMO_WMASK = fmask(
      TRAIN_TMO_TRAIN_TIMEOUT_LSB, TRAIN_TMO_TRAIN_TIMEOUT_WIDTH
  );
  localparam logic [31:0] TRAIN_TMO_RESET = fput(
      TRAIN_TMO_TRAIN_TIMEOUT_LSB, TRAIN_TMO_TRAIN_TIMEOUT_WIDTH, TRAIN_TMO_TRAIN_TIMEOUT_RESET
  );
  localparam logic [31:0] RELOCK_WMASK = fmask(RELOCK_RELOCK_TIME_LSB, RELOCK_RELOCK_TIME_WIDTH);
  localparam logic [31:0] RELOCK_RESET = fput(
      RELOCK_RELOCK_TIME_LSB, RELOCK_RELOCK_TIME_WIDTH, RELOCK_RELOCK_TIME_RESET
  );
  localparam logic [31:0] PATTERN_WMASK = fmask(
      PATTERN_PATTERN_WORDS_LSB, PATTERN_PATTERN_WORDS_WIDTH
  ) | fmask(
      PATTERN_PATTERN_ERR_MAX_LSB, PATTERN_PATTERN_ERR_MAX_WIDTH
  );
  localparam logic [31:0] PATTERN_RESET = fput(
      PATTERN_PATTERN_WORDS_LSB, PATTERN_PATTERN_WORDS_WIDTH, PATTERN_PATTERN_WORDS_RESET
  ) | fput(
      PATTERN_PATTERN_ERR_MAX_LSB, PATTERN_PATTERN_ERR_MAX_WIDTH, PATTERN_PATTERN_ERR_MAX_RESET
  );
  localparam logic [31:0] SB_TMO_WMASK = fmask(SB_TMO_SB_TIMEOUT_LSB, SB_TMO_SB_TIMEOUT_WIDTH);
  localparam logic [31:0] SB_TMO_RESET = fput(
      SB_TMO_SB_TIMEOUT_LSB, SB_TMO_SB_TIMEOUT_WIDTH, SB_TMO_SB_TIMEOUT_RESET
  );
  localparam logic [31:0] TRAIN_RESEND_WMASK = fmask(
      TRAIN_RESEND_RESEND_PERIOD_LSB, TRAIN_RESEND_RESEND_PERIOD_WIDTH
  );
  localparam logic [31:0] TRAIN_RESEND_RESET = fput(
      TRAIN_RESEND_RESEND_PERIOD_LSB,
      TRAIN_RESEND_RESEND_PERIOD_WIDTH,
      TRAIN_RESEND_RESEND_PERIOD_RESET
  );
  localparam logic [31:0] EQ_WMASK = fmask(
      EQ_TX_EQ_PRESET_LSB, EQ_TX_EQ_PRESET_WIDTH
  ) | fmask(
      EQ_RX_EQ_PRESET_LSB, EQ_RX_EQ_PRESET_WIDTH
  );
  localparam logic [31:0] LANE_FAIL_SEL_WMASK = fmask(
      LANE_FAIL_SEL_WORD_LSB, LANE_FAIL_SEL_WORD_WIDTH
  ) | fmask(
      LANE_FAIL_SEL_MODULE_LSB, LANE_FAIL_SEL_MODULE_WIDTH
  );
  localparam logic [31:0] LANE_SEL_WMASK = fmask(LANE_SEL_LANE_LSB, LANE_SEL_LANE_WIDTH);
  localparam logic [31:0] RR_ADDR_WMASK = fmask(RR_ADDR_ADDR_LSB, RR_ADDR_ADDR_WIDTH);
  localparam logic [31:0] RR_WDATA_WMASK = fmask(RR_WDATA_DATA_LSB, RR_WDATA_DATA_WIDTH);
  localparam logic [31:0] CMD_WMASK = fmask(
      CMD_RETRAIN_LSB, CMD_RETRAIN_WIDTH
  ) | fmask(
      CMD_PM_L1_LSB, CMD_PM_L1_WIDTH
  ) | fmask(
      CMD_PM_L2_LSB, CMD_PM_L2_WIDTH
  ) | fmask(
      CMD_PM_EXIT_LSB, CMD_PM_EXIT_WIDTH
  );

  // INT_STATUS bits above the error codes.
  localparam int unsigned INT_LINK_UP = INT_STATUS_LINK_UP_LSB;
  localparam int unsigned INT_LINK_DOWN = INT_STATUS_LINK_DOWN_LSB;
  localparam int unsigned INT_RR_DONE = INT_STATUS_RR_DONE_LSB;
  // Implemented INT_STATUS bits: the error codes CRC .. PHY_LINK (consecutive, one bit per
  // code at the code's value) and the three events.
  localparam logic [31:0] INT_MASK = ((32'd1 << (INT_STATUS_PHY_LINK_LSB + 1)) -
      (32'd1 << INT_STATUS_CRC_LSB)) | (32'd1 << INT_LINK_UP) | (32'd1 << INT_LINK_DOWN) |
      (32'd1 << INT_RR_DONE);

  // One register access on the link-clock side (from the APB crossing or the remote agent).
  typedef struct packed {
    reg_addr_t   addr;
    logic        write;
    logic [31:0] wdata;
  } reg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } reg_rsp_t;

endpackage
