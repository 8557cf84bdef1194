// dnb_regs_map_pkg: offsets and field positions of the register map, generated
// by make regs (PeakRDL, exporter rtl/regs/peakrdl_sv_fields.py) from
// rtl/regs/dnb_regs.rdl with Baseband-DFE's parameters; do not edit. Reset values
// that the configuration sets (CAP0, CAP1, CTRL.RATE_CAP) are Baseband-DFE's: the
// RTL takes those from its configuration. No logic, no latency.
package dnb_regs_map_pkg;

  // ID
  localparam logic [11:0] ID_OFFSET = 12'h000;
  localparam int unsigned ID_VALUE_LSB = 0;
  localparam int unsigned ID_VALUE_WIDTH = 32;
  localparam logic [31:0] ID_VALUE_RESET = 32'h444E4231;

  // CAP0
  localparam logic [11:0] CAP0_OFFSET = 12'h004;
  localparam int unsigned CAP0_MODULES_LSB = 0;
  localparam int unsigned CAP0_MODULES_WIDTH = 3;
  localparam logic [31:0] CAP0_MODULES_RESET = 32'h00000002;
  localparam int unsigned CAP0_LANES_LSB = 3;
  localparam int unsigned CAP0_LANES_WIDTH = 7;
  localparam logic [31:0] CAP0_LANES_RESET = 32'h00000040;
  localparam int unsigned CAP0_SPARES_LSB = 10;
  localparam int unsigned CAP0_SPARES_WIDTH = 4;
  localparam logic [31:0] CAP0_SPARES_RESET = 32'h00000004;
  localparam int unsigned CAP0_MAX_RATE_LSB = 14;
  localparam int unsigned CAP0_MAX_RATE_WIDTH = 2;
  localparam logic [31:0] CAP0_MAX_RATE_RESET = 32'h00000002;
  localparam int unsigned CAP0_FORMATS_LSB = 16;
  localparam int unsigned CAP0_FORMATS_WIDTH = 3;
  localparam logic [31:0] CAP0_FORMATS_RESET = 32'h00000007;
  localparam int unsigned CAP0_LANE_WORD_BITS_LSB = 19;
  localparam int unsigned CAP0_LANE_WORD_BITS_WIDTH = 6;
  localparam logic [31:0] CAP0_LANE_WORD_BITS_RESET = 32'h00000010;

  // CAP1
  localparam logic [11:0] CAP1_OFFSET = 12'h008;
  localparam int unsigned CAP1_RETRY_DEPTH_LSB = 0;
  localparam int unsigned CAP1_RETRY_DEPTH_WIDTH = 8;
  localparam logic [31:0] CAP1_RETRY_DEPTH_RESET = 32'h00000040;
  localparam int unsigned CAP1_OUTSTANDING_LSB = 8;
  localparam int unsigned CAP1_OUTSTANDING_WIDTH = 8;
  localparam logic [31:0] CAP1_OUTSTANDING_RESET = 32'h00000040;
  localparam int unsigned CAP1_CREDIT_SLOTS_LSB = 16;
  localparam int unsigned CAP1_CREDIT_SLOTS_WIDTH = 12;
  localparam logic [31:0] CAP1_CREDIT_SLOTS_RESET = 32'h00000200;
  localparam int unsigned CAP1_DESKEW_LOG2_LSB = 28;
  localparam int unsigned CAP1_DESKEW_LOG2_WIDTH = 4;
  localparam logic [31:0] CAP1_DESKEW_LOG2_RESET = 32'h00000004;

  // CTRL
  localparam logic [11:0] CTRL_OFFSET = 12'h010;
  localparam int unsigned CTRL_LINK_EN_LSB = 0;
  localparam int unsigned CTRL_LINK_EN_WIDTH = 1;
  localparam logic [31:0] CTRL_LINK_EN_RESET = 32'h00000001;
  localparam int unsigned CTRL_IDLE_FILL_LSB = 1;
  localparam int unsigned CTRL_IDLE_FILL_WIDTH = 1;
  localparam logic [31:0] CTRL_IDLE_FILL_RESET = 32'h00000000;
  localparam int unsigned CTRL_RATE_CAP_LSB = 2;
  localparam int unsigned CTRL_RATE_CAP_WIDTH = 2;
  localparam logic [31:0] CTRL_RATE_CAP_RESET = 32'h00000002;
  localparam int unsigned CTRL_HALF_WIDTH_CAP_LSB = 4;
  localparam int unsigned CTRL_HALF_WIDTH_CAP_WIDTH = 1;
  localparam logic [31:0] CTRL_HALF_WIDTH_CAP_RESET = 32'h00000000;
  localparam int unsigned CTRL_FMT_MASK_LSB = 5;
  localparam int unsigned CTRL_FMT_MASK_WIDTH = 3;
  localparam logic [31:0] CTRL_FMT_MASK_RESET = 32'h00000007;
  localparam int unsigned CTRL_PM_DENY_LSB = 8;
  localparam int unsigned CTRL_PM_DENY_WIDTH = 1;
  localparam logic [31:0] CTRL_PM_DENY_RESET = 32'h00000000;

  // CMD
  localparam logic [11:0] CMD_OFFSET = 12'h014;
  localparam int unsigned CMD_RETRAIN_LSB = 0;
  localparam int unsigned CMD_RETRAIN_WIDTH = 1;
  localparam logic [31:0] CMD_RETRAIN_RESET = 32'h00000000;
  localparam int unsigned CMD_PM_L1_LSB = 1;
  localparam int unsigned CMD_PM_L1_WIDTH = 1;
  localparam logic [31:0] CMD_PM_L1_RESET = 32'h00000000;
  localparam int unsigned CMD_PM_L2_LSB = 2;
  localparam int unsigned CMD_PM_L2_WIDTH = 1;
  localparam logic [31:0] CMD_PM_L2_RESET = 32'h00000000;
  localparam int unsigned CMD_PM_EXIT_LSB = 3;
  localparam int unsigned CMD_PM_EXIT_WIDTH = 1;
  localparam logic [31:0] CMD_PM_EXIT_RESET = 32'h00000000;

  // ARB
  localparam logic [11:0] ARB_OFFSET = 12'h018;
  localparam int unsigned ARB_REQ_LSB = 0;
  localparam int unsigned ARB_REQ_WIDTH = 4;
  localparam logic [31:0] ARB_REQ_RESET = 32'h00000003;
  localparam int unsigned ARB_RSP_LSB = 4;
  localparam int unsigned ARB_RSP_WIDTH = 4;
  localparam logic [31:0] ARB_RSP_RESET = 32'h00000003;
  localparam int unsigned ARB_STREAM_LSB = 8;
  localparam int unsigned ARB_STREAM_WIDTH = 4;
  localparam logic [31:0] ARB_STREAM_RESET = 32'h00000003;
  localparam int unsigned ARB_CREDIT_LSB = 12;
  localparam int unsigned ARB_CREDIT_WIDTH = 4;
  localparam logic [31:0] ARB_CREDIT_RESET = 32'h00000000;

  // FLIT_TMR
  localparam logic [11:0] FLIT_TMR_OFFSET = 12'h01C;
  localparam int unsigned FLIT_TMR_PARTIAL_FLIT_TIMEOUT_LSB = 0;
  localparam int unsigned FLIT_TMR_PARTIAL_FLIT_TIMEOUT_WIDTH = 8;
  localparam logic [31:0] FLIT_TMR_PARTIAL_FLIT_TIMEOUT_RESET = 32'h00000000;
  localparam int unsigned FLIT_TMR_ACK_THRESHOLD_LSB = 8;
  localparam int unsigned FLIT_TMR_ACK_THRESHOLD_WIDTH = 8;
  localparam logic [31:0] FLIT_TMR_ACK_THRESHOLD_RESET = 32'h00000008;

  // ACK_TMR
  localparam logic [11:0] ACK_TMR_OFFSET = 12'h020;
  localparam int unsigned ACK_TMR_ACK_TIMEOUT_LSB = 0;
  localparam int unsigned ACK_TMR_ACK_TIMEOUT_WIDTH = 16;
  localparam logic [31:0] ACK_TMR_ACK_TIMEOUT_RESET = 32'h00000040;
  localparam int unsigned ACK_TMR_CREDIT_TIMEOUT_LSB = 16;
  localparam int unsigned ACK_TMR_CREDIT_TIMEOUT_WIDTH = 16;
  localparam logic [31:0] ACK_TMR_CREDIT_TIMEOUT_RESET = 32'h00000040;

  // REPLAY
  localparam logic [11:0] REPLAY_OFFSET = 12'h024;
  localparam int unsigned REPLAY_REPLAY_TIMEOUT_LSB = 0;
  localparam int unsigned REPLAY_REPLAY_TIMEOUT_WIDTH = 16;
  localparam logic [31:0] REPLAY_REPLAY_TIMEOUT_RESET = 32'h00000800;
  localparam int unsigned REPLAY_REPLAY_MAX_LSB = 16;
  localparam int unsigned REPLAY_REPLAY_MAX_WIDTH = 4;
  localparam logic [31:0] REPLAY_REPLAY_MAX_RESET = 32'h00000004;

  // TRAIN_TMO
  localparam logic [11:0] TRAIN_TMO_OFFSET = 12'h028;
  localparam int unsigned TRAIN_TMO_TRAIN_TIMEOUT_LSB = 0;
  localparam int unsigned TRAIN_TMO_TRAIN_TIMEOUT_WIDTH = 24;
  localparam logic [31:0] TRAIN_TMO_TRAIN_TIMEOUT_RESET = 32'h00030D40;

  // RELOCK
  localparam logic [11:0] RELOCK_OFFSET = 12'h02C;
  localparam int unsigned RELOCK_RELOCK_TIME_LSB = 0;
  localparam int unsigned RELOCK_RELOCK_TIME_WIDTH = 24;
  localparam logic [31:0] RELOCK_RELOCK_TIME_RESET = 32'h000003E8;

  // PATTERN
  localparam logic [11:0] PATTERN_OFFSET = 12'h030;
  localparam int unsigned PATTERN_PATTERN_WORDS_LSB = 0;
  localparam int unsigned PATTERN_PATTERN_WORDS_WIDTH = 16;
  localparam logic [31:0] PATTERN_PATTERN_WORDS_RESET = 32'h00000100;
  localparam int unsigned PATTERN_PATTERN_ERR_MAX_LSB = 16;
  localparam int unsigned PATTERN_PATTERN_ERR_MAX_WIDTH = 8;
  localparam logic [31:0] PATTERN_PATTERN_ERR_MAX_RESET = 32'h00000000;

  // SB_TMO
  localparam logic [11:0] SB_TMO_OFFSET = 12'h034;
  localparam int unsigned SB_TMO_SB_TIMEOUT_LSB = 0;
  localparam int unsigned SB_TMO_SB_TIMEOUT_WIDTH = 16;
  localparam logic [31:0] SB_TMO_SB_TIMEOUT_RESET = 32'h00001000;

  // EQ
  localparam logic [11:0] EQ_OFFSET = 12'h038;
  localparam int unsigned EQ_TX_EQ_PRESET_LSB = 0;
  localparam int unsigned EQ_TX_EQ_PRESET_WIDTH = 4;
  localparam logic [31:0] EQ_TX_EQ_PRESET_RESET = 32'h00000000;
  localparam int unsigned EQ_RX_EQ_PRESET_LSB = 4;
  localparam int unsigned EQ_RX_EQ_PRESET_WIDTH = 4;
  localparam logic [31:0] EQ_RX_EQ_PRESET_RESET = 32'h00000000;

  // TRAIN_RESEND
  localparam logic [11:0] TRAIN_RESEND_OFFSET = 12'h03C;
  localparam int unsigned TRAIN_RESEND_RESEND_PERIOD_LSB = 0;
  localparam int unsigned TRAIN_RESEND_RESEND_PERIOD_WIDTH = 16;
  localparam logic [31:0] TRAIN_RESEND_RESEND_PERIOD_RESET = 32'h00000400;

  // STATUS
  localparam logic [11:0] STATUS_OFFSET = 12'h040;
  localparam int unsigned STATUS_LTSM_STATE_LSB = 0;
  localparam int unsigned STATUS_LTSM_STATE_WIDTH = 5;
  localparam logic [31:0] STATUS_LTSM_STATE_RESET = 32'h00000000;
  localparam int unsigned STATUS_LSM_STATE_LSB = 5;
  localparam int unsigned STATUS_LSM_STATE_WIDTH = 3;
  localparam logic [31:0] STATUS_LSM_STATE_RESET = 32'h00000000;
  localparam int unsigned STATUS_RATE_LSB = 8;
  localparam int unsigned STATUS_RATE_WIDTH = 2;
  localparam logic [31:0] STATUS_RATE_RESET = 32'h00000000;
  localparam int unsigned STATUS_HALF_WIDTH_LSB = 10;
  localparam int unsigned STATUS_HALF_WIDTH_WIDTH = 1;
  localparam logic [31:0] STATUS_HALF_WIDTH_RESET = 32'h00000000;
  localparam int unsigned STATUS_FORMAT_LSB = 11;
  localparam int unsigned STATUS_FORMAT_WIDTH = 2;
  localparam logic [31:0] STATUS_FORMAT_RESET = 32'h00000000;
  localparam int unsigned STATUS_LINK_UP_LSB = 13;
  localparam int unsigned STATUS_LINK_UP_WIDTH = 1;
  localparam logic [31:0] STATUS_LINK_UP_RESET = 32'h00000000;
  localparam int unsigned STATUS_REVERSED_LSB = 14;
  localparam int unsigned STATUS_REVERSED_WIDTH = 4;
  localparam logic [31:0] STATUS_REVERSED_RESET = 32'h00000000;
  localparam int unsigned STATUS_RETRY_USED_LSB = 18;
  localparam int unsigned STATUS_RETRY_USED_WIDTH = 8;
  localparam logic [31:0] STATUS_RETRY_USED_RESET = 32'h00000000;

  // OUTSTANDING
  localparam logic [11:0] OUTSTANDING_OFFSET = 12'h044;
  localparam int unsigned OUTSTANDING_WRITES_LSB = 0;
  localparam int unsigned OUTSTANDING_WRITES_WIDTH = 8;
  localparam logic [31:0] OUTSTANDING_WRITES_RESET = 32'h00000000;
  localparam int unsigned OUTSTANDING_READS_LSB = 8;
  localparam int unsigned OUTSTANDING_READS_WIDTH = 8;
  localparam logic [31:0] OUTSTANDING_READS_RESET = 32'h00000000;

  // LANE_FAIL
  localparam logic [11:0] LANE_FAIL_OFFSET = 12'h048;
  localparam int unsigned LANE_FAIL_MASK_LSB = 0;
  localparam int unsigned LANE_FAIL_MASK_WIDTH = 32;
  localparam logic [31:0] LANE_FAIL_MASK_RESET = 32'h00000000;

  // LANE_FAIL_SEL
  localparam logic [11:0] LANE_FAIL_SEL_OFFSET = 12'h04C;
  localparam int unsigned LANE_FAIL_SEL_WORD_LSB = 0;
  localparam int unsigned LANE_FAIL_SEL_WORD_WIDTH = 2;
  localparam logic [31:0] LANE_FAIL_SEL_WORD_RESET = 32'h00000000;
  localparam int unsigned LANE_FAIL_SEL_MODULE_LSB = 2;
  localparam int unsigned LANE_FAIL_SEL_MODULE_WIDTH = 2;
  localparam logic [31:0] LANE_FAIL_SEL_MODULE_RESET = 32'h00000000;

  // LANE_SEL
  localparam logic [11:0] LANE_SEL_OFFSET = 12'h050;
  localparam int unsigned LANE_SEL_LANE_LSB = 0;
  localparam int unsigned LANE_SEL_LANE_WIDTH = 8;
  localparam logic [31:0] LANE_SEL_LANE_RESET = 32'h00000000;

  // LANE_ERR
  localparam logic [11:0] LANE_ERR_OFFSET = 12'h054;
  localparam int unsigned LANE_ERR_COUNT_LSB = 0;
  localparam int unsigned LANE_ERR_COUNT_WIDTH = 16;
  localparam logic [31:0] LANE_ERR_COUNT_RESET = 32'h00000000;

  // INT_STATUS
  localparam logic [11:0] INT_STATUS_OFFSET = 12'h060;
  localparam int unsigned INT_STATUS_CRC_LSB = 1;
  localparam int unsigned INT_STATUS_CRC_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_CRC_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_SEQ_LSB = 2;
  localparam int unsigned INT_STATUS_SEQ_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_SEQ_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_REPLAY_ESC_LSB = 3;
  localparam int unsigned INT_STATUS_REPLAY_ESC_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_REPLAY_ESC_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_LINK_DOWN_ERR_LSB = 4;
  localparam int unsigned INT_STATUS_LINK_DOWN_ERR_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_LINK_DOWN_ERR_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_TRAIN_TIMEOUT_LSB = 5;
  localparam int unsigned INT_STATUS_TRAIN_TIMEOUT_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_TRAIN_TIMEOUT_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_TRAIN_FAIL_LSB = 6;
  localparam int unsigned INT_STATUS_TRAIN_FAIL_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_TRAIN_FAIL_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_SB_PACKET_LSB = 7;
  localparam int unsigned INT_STATUS_SB_PACKET_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_SB_PACKET_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_SB_STALE_LSB = 8;
  localparam int unsigned INT_STATUS_SB_STALE_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_SB_STALE_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_SB_TIMEOUT_LSB = 9;
  localparam int unsigned INT_STATUS_SB_TIMEOUT_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_SB_TIMEOUT_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_PARAM_MISMATCH_LSB = 10;
  localparam int unsigned INT_STATUS_PARAM_MISMATCH_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_PARAM_MISMATCH_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_PROTO_LSB = 11;
  localparam int unsigned INT_STATUS_PROTO_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_PROTO_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_PM_NAK_LSB = 12;
  localparam int unsigned INT_STATUS_PM_NAK_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_PM_NAK_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_AXI_LINKLOSS_LSB = 13;
  localparam int unsigned INT_STATUS_AXI_LINKLOSS_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_AXI_LINKLOSS_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_PHY_LINK_LSB = 14;
  localparam int unsigned INT_STATUS_PHY_LINK_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_PHY_LINK_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_LINK_UP_LSB = 16;
  localparam int unsigned INT_STATUS_LINK_UP_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_LINK_UP_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_LINK_DOWN_LSB = 17;
  localparam int unsigned INT_STATUS_LINK_DOWN_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_LINK_DOWN_RESET = 32'h00000000;
  localparam int unsigned INT_STATUS_RR_DONE_LSB = 18;
  localparam int unsigned INT_STATUS_RR_DONE_WIDTH = 1;
  localparam logic [31:0] INT_STATUS_RR_DONE_RESET = 32'h00000000;

  // INT_ENABLE
  localparam logic [11:0] INT_ENABLE_OFFSET = 12'h064;
  localparam int unsigned INT_ENABLE_CRC_LSB = 1;
  localparam int unsigned INT_ENABLE_CRC_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_CRC_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_SEQ_LSB = 2;
  localparam int unsigned INT_ENABLE_SEQ_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_SEQ_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_REPLAY_ESC_LSB = 3;
  localparam int unsigned INT_ENABLE_REPLAY_ESC_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_REPLAY_ESC_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_LINK_DOWN_ERR_LSB = 4;
  localparam int unsigned INT_ENABLE_LINK_DOWN_ERR_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_LINK_DOWN_ERR_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_TRAIN_TIMEOUT_LSB = 5;
  localparam int unsigned INT_ENABLE_TRAIN_TIMEOUT_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_TRAIN_TIMEOUT_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_TRAIN_FAIL_LSB = 6;
  localparam int unsigned INT_ENABLE_TRAIN_FAIL_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_TRAIN_FAIL_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_SB_PACKET_LSB = 7;
  localparam int unsigned INT_ENABLE_SB_PACKET_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_SB_PACKET_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_SB_STALE_LSB = 8;
  localparam int unsigned INT_ENABLE_SB_STALE_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_SB_STALE_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_SB_TIMEOUT_LSB = 9;
  localparam int unsigned INT_ENABLE_SB_TIMEOUT_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_SB_TIMEOUT_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_PARAM_MISMATCH_LSB = 10;
  localparam int unsigned INT_ENABLE_PARAM_MISMATCH_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_PARAM_MISMATCH_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_PROTO_LSB = 11;
  localparam int unsigned INT_ENABLE_PROTO_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_PROTO_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_PM_NAK_LSB = 12;
  localparam int unsigned INT_ENABLE_PM_NAK_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_PM_NAK_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_AXI_LINKLOSS_LSB = 13;
  localparam int unsigned INT_ENABLE_AXI_LINKLOSS_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_AXI_LINKLOSS_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_PHY_LINK_LSB = 14;
  localparam int unsigned INT_ENABLE_PHY_LINK_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_PHY_LINK_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_LINK_UP_LSB = 16;
  localparam int unsigned INT_ENABLE_LINK_UP_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_LINK_UP_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_LINK_DOWN_LSB = 17;
  localparam int unsigned INT_ENABLE_LINK_DOWN_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_LINK_DOWN_RESET = 32'h00000000;
  localparam int unsigned INT_ENABLE_RR_DONE_LSB = 18;
  localparam int unsigned INT_ENABLE_RR_DONE_WIDTH = 1;
  localparam logic [31:0] INT_ENABLE_RR_DONE_RESET = 32'h00000000;

  // ERR_FIRST
  localparam logic [11:0] ERR_FIRST_OFFSET = 12'h068;
  localparam int unsigned ERR_FIRST_CODE_LSB = 0;
  localparam int unsigned ERR_FIRST_CODE_WIDTH = 4;
  localparam logic [31:0] ERR_FIRST_CODE_RESET = 32'h00000000;
  localparam int unsigned ERR_FIRST_LTSM_STATE_LSB = 4;
  localparam int unsigned ERR_FIRST_LTSM_STATE_WIDTH = 5;
  localparam logic [31:0] ERR_FIRST_LTSM_STATE_RESET = 32'h00000000;
  localparam int unsigned ERR_FIRST_LSM_STATE_LSB = 9;
  localparam int unsigned ERR_FIRST_LSM_STATE_WIDTH = 3;
  localparam logic [31:0] ERR_FIRST_LSM_STATE_RESET = 32'h00000000;
  localparam int unsigned ERR_FIRST_VALID_LSB = 15;
  localparam int unsigned ERR_FIRST_VALID_WIDTH = 1;
  localparam logic [31:0] ERR_FIRST_VALID_RESET = 32'h00000000;
  localparam int unsigned ERR_FIRST_STAMP_LSB = 16;
  localparam int unsigned ERR_FIRST_STAMP_WIDTH = 16;
  localparam logic [31:0] ERR_FIRST_STAMP_RESET = 32'h00000000;

  // ERR_CLR
  localparam logic [11:0] ERR_CLR_OFFSET = 12'h06C;
  localparam int unsigned ERR_CLR_CLEAR_LSB = 0;
  localparam int unsigned ERR_CLR_CLEAR_WIDTH = 1;
  localparam logic [31:0] ERR_CLR_CLEAR_RESET = 32'h00000000;

  // CNT_FLIT_TX
  localparam logic [11:0] CNT_FLIT_TX_OFFSET = 12'h080;
  localparam int unsigned CNT_FLIT_TX_VALUE_LSB = 0;
  localparam int unsigned CNT_FLIT_TX_VALUE_WIDTH = 32;
  localparam logic [31:0] CNT_FLIT_TX_VALUE_RESET = 32'h00000000;

  // CNT_FLIT_RX
  localparam logic [11:0] CNT_FLIT_RX_OFFSET = 12'h084;
  localparam int unsigned CNT_FLIT_RX_VALUE_LSB = 0;
  localparam int unsigned CNT_FLIT_RX_VALUE_WIDTH = 32;
  localparam logic [31:0] CNT_FLIT_RX_VALUE_RESET = 32'h00000000;

  // CNT_CRC_ERR
  localparam logic [11:0] CNT_CRC_ERR_OFFSET = 12'h088;
  localparam int unsigned CNT_CRC_ERR_VALUE_LSB = 0;
  localparam int unsigned CNT_CRC_ERR_VALUE_WIDTH = 32;
  localparam logic [31:0] CNT_CRC_ERR_VALUE_RESET = 32'h00000000;

  // CNT_REPLAY
  localparam logic [11:0] CNT_REPLAY_OFFSET = 12'h08C;
  localparam int unsigned CNT_REPLAY_VALUE_LSB = 0;
  localparam int unsigned CNT_REPLAY_VALUE_WIDTH = 32;
  localparam logic [31:0] CNT_REPLAY_VALUE_RESET = 32'h00000000;

  // CNT_RETRAIN
  localparam logic [11:0] CNT_RETRAIN_OFFSET = 12'h090;
  localparam int unsigned CNT_RETRAIN_VALUE_LSB = 0;
  localparam int unsigned CNT_RETRAIN_VALUE_WIDTH = 32;
  localparam logic [31:0] CNT_RETRAIN_VALUE_RESET = 32'h00000000;

  // CNT_SB_ERR
  localparam logic [11:0] CNT_SB_ERR_OFFSET = 12'h094;
  localparam int unsigned CNT_SB_ERR_VALUE_LSB = 0;
  localparam int unsigned CNT_SB_ERR_VALUE_WIDTH = 32;
  localparam logic [31:0] CNT_SB_ERR_VALUE_RESET = 32'h00000000;

  // CNT_PROTO_DROP
  localparam logic [11:0] CNT_PROTO_DROP_OFFSET = 12'h098;
  localparam int unsigned CNT_PROTO_DROP_VALUE_LSB = 0;
  localparam int unsigned CNT_PROTO_DROP_VALUE_WIDTH = 32;
  localparam logic [31:0] CNT_PROTO_DROP_VALUE_RESET = 32'h00000000;

  // CNT_SEQ_ERR
  localparam logic [11:0] CNT_SEQ_ERR_OFFSET = 12'h09C;
  localparam int unsigned CNT_SEQ_ERR_VALUE_LSB = 0;
  localparam int unsigned CNT_SEQ_ERR_VALUE_WIDTH = 32;
  localparam logic [31:0] CNT_SEQ_ERR_VALUE_RESET = 32'h00000000;

  // CNT_CLR
  localparam logic [11:0] CNT_CLR_OFFSET = 12'h0A0;
  localparam int unsigned CNT_CLR_CLEAR_LSB = 0;
  localparam int unsigned CNT_CLR_CLEAR_WIDTH = 1;
  localparam logic [31:0] CNT_CLR_CLEAR_RESET = 32'h00000000;

  // RR_ADDR
  localparam logic [11:0] RR_ADDR_OFFSET = 12'h0C0;
  localparam int unsigned RR_ADDR_ADDR_LSB = 0;
  localparam int unsigned RR_ADDR_ADDR_WIDTH = 16;
  localparam logic [31:0] RR_ADDR_ADDR_RESET = 32'h00000000;

  // RR_WDATA
  localparam logic [11:0] RR_WDATA_OFFSET = 12'h0C4;
  localparam int unsigned RR_WDATA_DATA_LSB = 0;
  localparam int unsigned RR_WDATA_DATA_WIDTH = 32;
  localparam logic [31:0] RR_WDATA_DATA_RESET = 32'h00000000;

  // RR_CMD
  localparam logic [11:0] RR_CMD_OFFSET = 12'h0C8;
  localparam int unsigned RR_CMD_READ_LSB = 0;
  localparam int unsigned RR_CMD_READ_WIDTH = 1;
  localparam logic [31:0] RR_CMD_READ_RESET = 32'h00000000;
  localparam int unsigned RR_CMD_WRITE_LSB = 1;
  localparam int unsigned RR_CMD_WRITE_WIDTH = 1;
  localparam logic [31:0] RR_CMD_WRITE_RESET = 32'h00000000;

  // RR_STATUS
  localparam logic [11:0] RR_STATUS_OFFSET = 12'h0CC;
  localparam int unsigned RR_STATUS_BUSY_LSB = 0;
  localparam int unsigned RR_STATUS_BUSY_WIDTH = 1;
  localparam logic [31:0] RR_STATUS_BUSY_RESET = 32'h00000000;
  localparam int unsigned RR_STATUS_DONE_LSB = 1;
  localparam int unsigned RR_STATUS_DONE_WIDTH = 1;
  localparam logic [31:0] RR_STATUS_DONE_RESET = 32'h00000000;
  localparam int unsigned RR_STATUS_ERR_LSB = 2;
  localparam int unsigned RR_STATUS_ERR_WIDTH = 1;
  localparam logic [31:0] RR_STATUS_ERR_RESET = 32'h00000000;
  localparam int unsigned RR_STATUS_CMD_ERR_LSB = 3;
  localparam int unsigned RR_STATUS_CMD_ERR_WIDTH = 1;
  localparam logic [31:0] RR_STATUS_CMD_ERR_RESET = 32'h00000000;

  // RR_RDATA
  localparam logic [11:0] RR_RDATA_OFFSET = 12'h0D0;
  localparam int unsigned RR_RDATA_DATA_LSB = 0;
  localparam int unsigned RR_RDATA_DATA_WIDTH = 32;
  localparam logic [31:0] RR_RDATA_DATA_RESET = 32'h00000000;
endpackage
