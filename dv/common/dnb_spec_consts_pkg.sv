// dnb_spec_consts_pkg: expected constants of the test benches, retyped from the specification's
// tables (formats section: flit formats, flit headers, CTRL slot, CRC, sideband packets and
// message set; link training section: states; registers section: CTRL fields and reset
// values). Test benches compare the design against these values; they never come from the
// design's own packages, so a wrong constant in the RTL shows as a mismatch.
package dnb_spec_consts_pkg;
  // Formats section, flit formats: format codes (STATUS.FORMAT, LM_PARAM_RSP info[1:0]) and
  // format mask bits (CTRL.FMT_MASK, CAP0 formats, LM_PARAM_REQ info[2:0]).
  localparam logic [1:0] SPEC_FMT_RAW = 2'd0;
  localparam logic [1:0] SPEC_FMT_68 = 2'd1;
  localparam logic [1:0] SPEC_FMT_256 = 2'd2;
  localparam logic [2:0] SPEC_FMT_MASK_RAW = 3'b001;
  localparam logic [2:0] SPEC_FMT_MASK_68 = 3'b010;
  localparam logic [2:0] SPEC_FMT_MASK_256 = 3'b100;

  // Formats section, flit headers: kind codes, ack kinds, slot types, PDS granule.
  localparam logic [1:0] SPEC_FK_IDLE = 2'd0;
  localparam logic [1:0] SPEC_FK_DATA = 2'd1;
  localparam logic [1:0] SPEC_FK_CTRL = 2'd2;
  localparam logic [1:0] SPEC_FK_PDS = 2'd3;
  localparam logic [1:0] SPEC_ACK_NONE = 2'd0;
  localparam logic [1:0] SPEC_ACK_ACK = 2'd1;
  localparam logic [1:0] SPEC_ACK_NAK = 2'd2;
  localparam logic [2:0] SPEC_ST_EMPTY = 3'd0;
  localparam logic [2:0] SPEC_ST_RSVD = 3'd7;
  localparam logic [31:0] SPEC_PDS_GRANULE = 32'h0000_0003;

  // Header bit positions (flit bits): kind [1:0], stack_id [2], proto_id [3]; H256 seq
  // [11:4], ack_kind [13:12], ack_seq [21:14], slot map from bit 36 (3 bits per slot);
  // H68 slot map from bit 4.
  localparam int unsigned SPEC_HDR_KIND_LSB = 0;
  localparam int unsigned SPEC_HDR_STACK_BIT = 2;
  localparam int unsigned SPEC_HDR_PROTO_BIT = 3;
  localparam int unsigned SPEC_H256_SEQ_LSB = 4;
  localparam int unsigned SPEC_H256_ACK_KIND_LSB = 12;
  localparam int unsigned SPEC_H256_ACK_SEQ_LSB = 14;
  localparam int unsigned SPEC_H256_MAP_LSB = 36;
  localparam int unsigned SPEC_H256_SLOTS = 15;
  localparam int unsigned SPEC_H68_MAP_LSB = 4;
  localparam int unsigned SPEC_H68_SLOTS = 4;
  // Bit of slot 0 in the flit: after the 12-byte (256B) or 2-byte (68B) header.
  localparam int unsigned SPEC_H256_SLOT0_BIT = 96;
  localparam int unsigned SPEC_H68_SLOT0_BIT = 16;

  // CTRL flit slot 0 (bits of the slot): ack valid, nak, replay start, ack or nak sequence
  // number, replay start sequence number.
  localparam int unsigned SPEC_CTRL_ACK_BIT = 0;
  localparam int unsigned SPEC_CTRL_NAK_BIT = 1;
  localparam int unsigned SPEC_CTRL_REPLAY_BIT = 2;
  localparam int unsigned SPEC_CTRL_ACK_SEQ_LSB = 8;
  localparam int unsigned SPEC_CTRL_REPLAY_SEQ_LSB = 16;

  // CRC section: polynomials and the first CRC byte (the covered bytes before it).
  localparam logic [15:0] SPEC_CRC16_POLY = 16'h1021;
  localparam logic [31:0] SPEC_CRC32_POLY = 32'h1EDC_6F41;
  localparam int unsigned SPEC_CRC68_BYTE = 66;
  localparam int unsigned SPEC_CRC256_BYTE = 252;

  // Sideband packets: classes and the CRC-8 of the check byte.
  localparam logic [1:0] SPEC_SBC_TRAIN = 2'd0;
  localparam logic [1:0] SPEC_SBC_LINK = 2'd1;
  localparam logic [1:0] SPEC_SBC_REG = 2'd2;
  localparam logic [7:0] SPEC_SB_CRC8_POLY = 8'h07;

  // Sideband message set: link management (SBC_LINK) and register access (SBC_REG) opcodes.
  localparam logic [7:0] SPEC_LM_PARAM_REQ = 8'h01;
  localparam logic [7:0] SPEC_LM_PARAM_RSP = 8'h02;
  localparam logic [7:0] SPEC_LM_ACTIVE_REQ = 8'h03;
  localparam logic [7:0] SPEC_LM_ACTIVE_RSP = 8'h04;
  localparam logic [7:0] SPEC_LM_PM_REQ = 8'h05;
  localparam logic [7:0] SPEC_LM_PM_ACK = 8'h06;
  localparam logic [7:0] SPEC_LM_PM_NAK = 8'h07;
  localparam logic [7:0] SPEC_LM_LINKERROR = 8'h08;
  localparam logic [7:0] SPEC_RR_RD_REQ = 8'h01;
  localparam logic [7:0] SPEC_RR_WR_REQ = 8'h02;
  localparam logic [7:0] SPEC_RR_RD_CPL = 8'h03;
  localparam logic [7:0] SPEC_RR_WR_CPL = 8'h04;

  // Formats section, protocol messages in slots: msg codes of header slots.
  localparam logic [3:0] SPEC_MSG_AW = 4'd1;
  localparam logic [3:0] SPEC_MSG_AR = 4'd2;
  localparam logic [3:0] SPEC_MSG_WS = 4'd3;
  localparam logic [3:0] SPEC_MSG_B = 4'd4;
  localparam logic [3:0] SPEC_MSG_R = 4'd5;
  localparam logic [3:0] SPEC_MSG_SH = 4'd6;

  // Link training section, states: the state codes (STATUS.LTSM, the substate index of the
  // training messages, whose request opcode is {code, 0} and response {code, 1}).
  localparam logic [4:0] SPEC_LT_RESET = 5'd0;
  localparam logic [4:0] SPEC_LT_SBINIT = 5'd1;
  localparam logic [4:0] SPEC_LT_MB_PARAM = 5'd2;
  localparam logic [4:0] SPEC_LT_MB_CAL = 5'd3;
  localparam logic [4:0] SPEC_LT_MB_REPAIRCLK = 5'd4;
  localparam logic [4:0] SPEC_LT_MB_REPAIRVAL = 5'd5;
  localparam logic [4:0] SPEC_LT_MB_REVERSAL = 5'd6;
  localparam logic [4:0] SPEC_LT_MB_REPAIRMB = 5'd7;
  localparam logic [4:0] SPEC_LT_MT_SPEEDIDLE = 5'd8;
  localparam logic [4:0] SPEC_LT_MT_DESKEW = 5'd9;
  localparam logic [4:0] SPEC_LT_MT_DATATRAIN = 5'd10;
  localparam logic [4:0] SPEC_LT_MT_LINKSPEED = 5'd11;
  localparam logic [4:0] SPEC_LT_MT_REPAIR = 5'd12;
  localparam logic [4:0] SPEC_LT_LINKINIT = 5'd13;
  localparam logic [4:0] SPEC_LT_ACTIVE = 5'd14;
  localparam logic [4:0] SPEC_LT_RETRAIN = 5'd15;
  localparam logic [4:0] SPEC_LT_L1 = 5'd16;
  localparam logic [4:0] SPEC_LT_L2 = 5'd17;
  localparam logic [4:0] SPEC_LT_TRAINERROR = 5'd18;

  // Training message opcodes: request and response of a substate.
  function automatic logic [7:0] spec_train_req(logic [4:0] state);
    return {2'b00, state, 1'b0};
  endfunction
  function automatic logic [7:0] spec_train_rsp(logic [4:0] state);
    return {2'b00, state, 1'b1};
  endfunction

  // Registers section: CTRL fields and the reset values tests rely on.
  localparam int unsigned SPEC_CTRL_LINK_EN_BIT = 0;
  localparam int unsigned SPEC_CTRL_RATE_CAP_LSB = 2;
  localparam int unsigned SPEC_CTRL_FMT_MASK_LSB = 5;
  localparam logic [2:0] SPEC_CTRL_FMT_MASK_RESET = 3'd7;
  localparam logic [31:0] SPEC_ID_RESET = 32'h444E_4231;
  localparam logic [23:0] SPEC_RELOCK_TIME_RESET = 24'd1000;
  localparam logic [23:0] SPEC_TRAIN_TIMEOUT_RESET = 24'd200000;
  localparam logic [15:0] SPEC_REPLAY_TIMEOUT_RESET = 16'd2048;
  localparam logic [3:0] SPEC_REPLAY_MAX_RESET = 4'd4;
endpackage
