// Danube-D2D register map (registers section of the specification): the one source of the
// register offsets, fields, access types and reset values. sw/dnb_regs.h and
// rtl/regs/dnb_regs_<config>.xml are generated from it with PeakRDL (make regs; the Makefile
// holds the commands); rtl/regs/dnb_regs_file.sv implements it by hand and the regs_map test
// checks that implementation against the IP-XACT descriptions.
// Parameters: the configuration's capabilities (reset values of CAP0, CAP1 and CTRL.RATE_CAP).
// Access types: RO (sw = r), RW (sw = rw), W1C (woclr), W1P (singlepulse: reads zero).

addrmap dnb_regs #(
    longint unsigned CFG_NUM_MODULES = 2,
    longint unsigned CFG_LANES = 64,
    longint unsigned CFG_SPARES = 4,
    longint unsigned CFG_MAX_RATE = 2,
    longint unsigned CFG_FORMATS = 7,
    longint unsigned CFG_LANE_WORD_BITS = 16,
    longint unsigned CFG_RETRY_DEPTH = 64,
    longint unsigned CFG_OUTSTANDING = 64,
    longint unsigned CFG_CREDIT_SLOTS = 512,
    longint unsigned CFG_DESKEW_LOG2 = 4
) {
  name = "Danube-D2D link controller registers";
  desc = "APB4 register window, 32-bit registers at 4-byte offsets.";
  default regwidth = 32;
  default accesswidth = 32;
  default sw = r;
  default hw = w;

  reg ro32_r {
    field { sw = r; hw = w; } VALUE[31:0] = 0;
  };

  reg {
    desc = "Block identification, ASCII \"DNB1\".";
    field { sw = r; hw = na; } VALUE[31:0] = 0x444E4231;
  } ID @ 0x000;

  reg {
    desc = "Capabilities of the configuration.";
    field { sw = r; hw = na; } MODULES[2:0] = CFG_NUM_MODULES;
    field { sw = r; hw = na; } LANES[9:3] = CFG_LANES;
    field { sw = r; hw = na; } SPARES[13:10] = CFG_SPARES;
    field { sw = r; hw = na; } MAX_RATE[15:14] = CFG_MAX_RATE;
    field { sw = r; hw = na; desc = "Bit 0 Raw, 1 68-byte, 2 256-byte."; }
        FORMATS[18:16] = CFG_FORMATS;
    field { sw = r; hw = na; } LANE_WORD_BITS[24:19] = CFG_LANE_WORD_BITS;
  } CAP0 @ 0x004;

  reg {
    desc = "Capabilities of the configuration: buffer depths.";
    field { sw = r; hw = na; } RETRY_DEPTH[7:0] = CFG_RETRY_DEPTH;
    field { sw = r; hw = na; } OUTSTANDING[15:8] = CFG_OUTSTANDING;
    field { sw = r; hw = na; } CREDIT_SLOTS[27:16] = CFG_CREDIT_SLOTS;
    field { sw = r; hw = na; } DESKEW_LOG2[31:28] = CFG_DESKEW_LOG2;
  } CAP1 @ 0x008;

  reg {
    desc = "Link control.";
    field { sw = rw; hw = r; desc = "Train after reset."; } LINK_EN[0:0] = 1;
    field { sw = rw; hw = r; desc = "Fill idle cycles with idle flits."; } IDLE_FILL[1:1] = 0;
    field { sw = rw; hw = r; desc = "Highest rate index offered."; } RATE_CAP[3:2] = CFG_MAX_RATE;
    field { sw = rw; hw = r; desc = "Offer half width only."; } HALF_WIDTH_CAP[4:4] = 0;
    field { sw = rw; hw = r; desc = "Formats offered: bit 0 Raw, 1 68-byte, 2 256-byte."; }
        FMT_MASK[7:5] = 7;
    field {
      sw = rw; hw = r;
      desc = "Refuse power-management entry: local requests (ERR_PM_NAK) and the partner's
              (LM_PM_NAK). 0: PM allowed.";
    } PM_DENY[8:8] = 0;
  } CTRL @ 0x010;

  reg {
    desc = "Commands: write one for a one-cycle pulse; reads zero.";
    field { sw = w; hw = r; singlepulse; } RETRAIN[0:0] = 0;
    field { sw = w; hw = r; singlepulse; } PM_L1[1:1] = 0;
    field { sw = w; hw = r; singlepulse; } PM_L2[2:2] = 0;
    field { sw = w; hw = r; singlepulse; } PM_EXIT[3:3] = 0;
  } CMD @ 0x014;

  reg {
    desc = "Arbitration weights of the flit packer.";
    field { sw = rw; hw = r; } REQ[3:0] = 3;
    field { sw = rw; hw = r; } RSP[7:4] = 3;
    field { sw = rw; hw = r; } STREAM[11:8] = 3;
    field { sw = rw; hw = r; } CREDIT[15:12] = 0;
  } ARB @ 0x018;

  reg {
    desc = "Flit timers.";
    field { sw = rw; hw = r; } PARTIAL_FLIT_TIMEOUT[7:0] = 0;
    field { sw = rw; hw = r; } ACK_THRESHOLD[15:8] = 8;
  } FLIT_TMR @ 0x01C;

  reg {
    desc = "Ack and credit-return timers.";
    field { sw = rw; hw = r; } ACK_TIMEOUT[15:0] = 64;
    field { sw = rw; hw = r; } CREDIT_TIMEOUT[31:16] = 64;
  } ACK_TMR @ 0x020;

  reg {
    desc = "Replay timer and escalation.";
    field { sw = rw; hw = r; } REPLAY_TIMEOUT[15:0] = 2048;
    field { sw = rw; hw = r; } REPLAY_MAX[19:16] = 4;
  } REPLAY @ 0x024;

  reg {
    desc = "Training substate timeout.";
    field { sw = rw; hw = r; } TRAIN_TIMEOUT[23:0] = 200000;
  } TRAIN_TMO @ 0x028;

  reg {
    desc = "PLL relock wait after a rate change.";
    field { sw = rw; hw = r; } RELOCK_TIME[23:0] = 1000;
  } RELOCK @ 0x02C;

  reg {
    desc = "Training pattern compare.";
    field { sw = rw; hw = r; } PATTERN_WORDS[15:0] = 256;
    field { sw = rw; hw = r; } PATTERN_ERR_MAX[23:16] = 0;
  } PATTERN @ 0x030;

  reg {
    desc = "Sideband timeout (remote register access, send and wait).";
    field { sw = rw; hw = r; } SB_TIMEOUT[15:0] = 4096;
  } SB_TMO @ 0x034;

  reg {
    desc = "Training message resend period: while the partner's response of an exchange
            substate is missing, the LTSM sends its request again RESEND_PERIOD link cycles
            after the last one (plus two cycles of registered decision); 0 sends no repeat.";
    field { sw = rw; hw = r; } RESEND_PERIOD[15:0] = 1024;
  } TRAIN_RESEND @ 0x03C;

  reg {
    desc = "Equalization presets.";
    field { sw = rw; hw = r; } TX_EQ_PRESET[3:0] = 0;
    field { sw = rw; hw = r; } RX_EQ_PRESET[7:4] = 0;
  } EQ @ 0x038;

  reg {
    desc = "Link status.";
    field { sw = r; hw = w; } LTSM_STATE[4:0] = 0;
    field { sw = r; hw = w; } LSM_STATE[7:5] = 0;
    field { sw = r; hw = w; } RATE[9:8] = 0;
    field { sw = r; hw = w; } HALF_WIDTH[10:10] = 0;
    field { sw = r; hw = w; } FORMAT[12:11] = 0;
    field { sw = r; hw = w; } LINK_UP[13:13] = 0;
    field { sw = r; hw = w; desc = "Transmitter drives the lanes reversed, per module."; }
        REVERSED[17:14] = 0;
    field { sw = r; hw = w; } RETRY_USED[25:18] = 0;
  } STATUS @ 0x040;

  reg {
    desc = "AXI requests outstanding on the subordinate port.";
    field { sw = r; hw = w; } WRITES[7:0] = 0;
    field { sw = r; hw = w; } READS[15:8] = 0;
  } OUTSTANDING @ 0x044;

  reg {
    desc = "Failed-lane mask word of the receive direction, selected by LANE_FAIL_SEL.";
    field { sw = r; hw = w; } MASK[31:0] = 0;
  } LANE_FAIL @ 0x048;

  reg {
    desc = "Selects the module and 32-bit word that LANE_FAIL shows.";
    field { sw = rw; hw = r; } WORD[1:0] = 0;
    field { sw = rw; hw = r; } MODULE[3:2] = 0;
  } LANE_FAIL_SEL @ 0x04C;

  reg {
    desc = "Physical lane whose error counter LANE_ERR shows.";
    field { sw = rw; hw = r; } LANE[7:0] = 0;
  } LANE_SEL @ 0x050;

  reg {
    desc = "Error counter of the selected lane (saturating): last training compare, then
            valid framing errors of its module in data mode.";
    field { sw = r; hw = w; } COUNT[15:0] = 0;
  } LANE_ERR @ 0x054;

  // Interrupt bits: one per error code (err_code_e), then the events.
  reg int_bits_r #(boolean W1C = false) {
    default sw = rw;
    default hw = r;
    default woclr = W1C;
    default hwset = W1C;
    field { desc = "Received flit failed CRC."; } CRC[1:1] = 0;
    field { desc = "Unexpected sequence number."; } SEQ[2:2] = 0;
    field { desc = "Replays reached REPLAY_MAX."; } REPLAY_ESC[3:3] = 0;
    field { desc = "Link left ACTIVE."; } LINK_DOWN_ERR[4:4] = 0;
    field { desc = "Training substate timed out."; } TRAIN_TIMEOUT[5:5] = 0;
    field { desc = "No usable width or rate left."; } TRAIN_FAIL[6:6] = 0;
    field { desc = "Sideband packet error."; } SB_PACKET[7:7] = 0;
    field { desc = "Sideband message for an earlier state."; } SB_STALE[8:8] = 0;
    field { desc = "Remote register access timed out."; } SB_TIMEOUT[9:9] = 0;
    field { desc = "Partner parameters incompatible."; } PARAM_MISMATCH[10:10] = 0;
    field { desc = "Reserved slot type, stack or protocol ID."; } PROTO[11:11] = 0;
    field { desc = "Partner refused a power-management request."; } PM_NAK[12:12] = 0;
    field { desc = "AXI requests completed with SLVERR on link loss."; } AXI_LINKLOSS[13:13] = 0;
    field {
      desc = "Receiver lost deskew, clock lock or valid framing in data mode.";
    } PHY_LINK[14:14] = 0;
    field { desc = "Link came up."; } LINK_UP[16:16] = 0;
    field { desc = "Link went down."; } LINK_DOWN[17:17] = 0;
    field { desc = "Remote register access done."; } RR_DONE[18:18] = 0;
  };

  int_bits_r #(.W1C(true)) INT_STATUS @ 0x060;
  INT_STATUS->desc = "Interrupt status, write one to clear.";

  int_bits_r #(.W1C(false)) INT_ENABLE @ 0x064;
  INT_ENABLE->desc = "Interrupt enables.";

  reg {
    desc = "First error since ERR_CLR.";
    field { sw = r; hw = w; } CODE[3:0] = 0;
    field { sw = r; hw = w; } LTSM_STATE[8:4] = 0;
    field { sw = r; hw = w; } LSM_STATE[11:9] = 0;
    field { sw = r; hw = w; } VALID[15:15] = 0;
    field { sw = r; hw = w; } STAMP[31:16] = 0;
  } ERR_FIRST @ 0x068;

  reg {
    desc = "Write one to clear ERR_FIRST.";
    field { sw = w; hw = r; singlepulse; } CLEAR[0:0] = 0;
  } ERR_CLR @ 0x06C;

  ro32_r CNT_FLIT_TX @ 0x080;
  ro32_r CNT_FLIT_RX @ 0x084;
  ro32_r CNT_CRC_ERR @ 0x088;
  ro32_r CNT_REPLAY @ 0x08C;
  ro32_r CNT_RETRAIN @ 0x090;
  ro32_r CNT_SB_ERR @ 0x094;
  ro32_r CNT_PROTO_DROP @ 0x098;
  ro32_r CNT_SEQ_ERR @ 0x09C;

  reg {
    desc = "Write one to clear every counter.";
    field { sw = w; hw = r; singlepulse; } CLEAR[0:0] = 0;
  } CNT_CLR @ 0x0A0;

  reg {
    desc = "Remote register offset.";
    field { sw = rw; hw = r; } ADDR[15:0] = 0;
  } RR_ADDR @ 0x0C0;

  reg {
    desc = "Remote write data.";
    field { sw = rw; hw = r; } DATA[31:0] = 0;
  } RR_WDATA @ 0x0C4;

  reg {
    desc = "Starts a remote access; PSLVERR and nothing started while RR_STATUS.BUSY.";
    field { sw = w; hw = r; singlepulse; } READ[0:0] = 0;
    field { sw = w; hw = r; singlepulse; } WRITE[1:1] = 0;
  } RR_CMD @ 0x0C8;

  reg {
    desc = "Remote access status.";
    field { sw = r; hw = w; } BUSY[0:0] = 0;
    field { sw = r; hw = w; } DONE[1:1] = 0;
    field { sw = r; hw = w; desc = "Timeout (send or wait) or partner error."; } ERR[2:2] = 0;
    field { sw = r; hw = w; desc = "RR_CMD written while BUSY (refused)."; } CMD_ERR[3:3] = 0;
  } RR_STATUS @ 0x0CC;

  reg {
    desc = "Remote read data.";
    field { sw = r; hw = w; } DATA[31:0] = 0;
  } RR_RDATA @ 0x0D0;
};
