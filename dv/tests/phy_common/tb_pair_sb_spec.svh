// Training message tables of the specification, retyped for the sideband tests (not taken
// from the design's packages): the substate index of each training state (link training
// section: the training order is the encoding order, SBINIT .. LINKINIT, then ACTIVE ..
// TRAINERROR), the training opcodes and class (formats section, sideband message set:
// {substate index, 0} request, {substate index, 1} response, class SBC_TRAIN = 0), the packet
// header layout and its CRC-8 check (formats section, sideband packets), and the sideband
// timing figures (sideband section, link training section). check_names() compares the index
// table with the design's state names, so a difference shows as a failure, not as a silent
// mismatch of the hit packets.
class tb_pair_sb_spec;
  // Substate indices, in the order of the link training section's tables.
  localparam int unsigned ST_RESET = 0;
  localparam int unsigned ST_SBINIT = 1;
  localparam int unsigned ST_MB_PARAM = 2;
  localparam int unsigned ST_MB_CAL = 3;
  localparam int unsigned ST_MB_REPAIRCLK = 4;
  localparam int unsigned ST_MB_REPAIRVAL = 5;
  localparam int unsigned ST_MB_REVERSAL = 6;
  localparam int unsigned ST_MB_REPAIRMB = 7;
  localparam int unsigned ST_MT_SPEEDIDLE = 8;
  localparam int unsigned ST_MT_DESKEW = 9;
  localparam int unsigned ST_MT_DATATRAIN = 10;
  localparam int unsigned ST_MT_LINKSPEED = 11;
  localparam int unsigned ST_MT_REPAIR = 12;
  localparam int unsigned ST_LINKINIT = 13;
  localparam int unsigned ST_ACTIVE = 14;
  localparam int unsigned ST_RETRAIN = 15;
  localparam int unsigned ST_L1 = 16;
  localparam int unsigned ST_L2 = 17;
  localparam int unsigned ST_TRAINERROR = 18;
  localparam int unsigned NUM_ST = 19;
  // Header fields (formats section, sideband packets).
  localparam logic [1:0] SBC_TRAIN = 2'd0;
  // Timing (link training section, lost and corrupted messages; registers section,
  // TRAIN_RESEND; sideband section, latency): the request is sent again R + 2 link cycles after
  // the last one while the partner's response is missing, R the resend period (RESEND_CYCLES
  // after reset); one request/response exchange takes about EXCHANGE_CYCLES link cycles with
  // the test bench's sideband delay of 4 sideband cycles; one lost or corrupted request or
  // response costs at most the resend period plus one exchange, R + LOSS_EXTRA link cycles
  // ("1,200 at the reset value", LOSS_CYCLES); a partner restart during training at most one
  // resend period and two SBINIT exchanges more than a training.
  localparam int unsigned RESEND_CYCLES = 1024;
  localparam int unsigned EXCHANGE_CYCLES = 150;
  localparam int unsigned LOSS_EXTRA = 176;
  localparam int unsigned LOSS_CYCLES = RESEND_CYCLES + LOSS_EXTRA;
  localparam int unsigned RESTART_CYCLES = RESEND_CYCLES + 2 * EXCHANGE_CYCLES;
  // Training receive queue depth (sideband section, structure).
  localparam int unsigned RX_QUEUE_DEPTH = 4;

  static function string st_name(int unsigned s);
    string n[NUM_ST] = '{
        "RESET",
        "SBINIT",
        "MB_PARAM",
        "MB_CAL",
        "MB_REPAIRCLK",
        "MB_REPAIRVAL",
        "MB_REVERSAL",
        "MB_REPAIRMB",
        "MT_SPEEDIDLE",
        "MT_DESKEW",
        "MT_DATATRAIN",
        "MT_LINKSPEED",
        "MT_REPAIR",
        "LINKINIT",
        "ACTIVE",
        "RETRAIN",
        "L1",
        "L2",
        "TRAINERROR"
    };
    return (s < NUM_ST) ? n[s] : "?";
  endfunction

  // a if c, else b (a string select: the ?: operator pads string literals to one width).
  static function string sel(bit c, string a, string b);
    if (c) return a;
    return b;
  endfunction

  // Name of die d of the pair.
  static function string die_name(int d);
    return sel(d == 0, "A", "B");
  endfunction

  // Index of a state by its name, or -1.
  static function int st_by_name(string name);
    for (int unsigned s = 0; s < NUM_ST; s++) if (st_name(s) == name) return int'(s);
    return -1;
  endfunction

  // Training opcode of substate s: request (rsp 0) or response (rsp 1).
  static function logic [7:0] opcode(int unsigned s, bit rsp);
    return {2'b00, 5'(s), rsp};
  endfunction

  // CRC-8, polynomial 0x07, initial zero, MSB first, over n bytes of b (byte 0 first).
  static function logic [7:0] crc8(logic [7:0] b[], int unsigned n);
    logic [7:0] c = 8'h00;
    for (int unsigned i = 0; i < n; i++) begin
      c = c ^ b[i];
      for (int k = 0; k < 8; k++) c = c[7] ? ((c << 1) ^ 8'h07) : (c << 1);
    end
    return c;
  endfunction

  // A training packet without data: opcode, class SBC_TRAIN, has_data 0, tag 0, info; the
  // check byte over header bits [55:0].
  static function dnb_fe_pkg::dnb_fe_sb_packet_t train_packet(logic [7:0] op, logic [31:0] info);
    dnb_fe_pkg::dnb_fe_sb_packet_t p;
    logic [63:0] h = '0;
    logic [7:0] b[] = new[7];
    h[7:0] = op;
    h[9:8] = SBC_TRAIN;
    h[10] = 1'b0;
    h[15:11] = 5'd0;
    h[47:16] = info;
    for (int i = 0; i < 7; i++) b[i] = h[8*i+:8];
    h[63:56] = crc8(b, 7);
    p.words[0] = h[31:0];
    p.words[1] = h[63:32];
    p.words[2] = '0;
    p.words[3] = '0;
    p.n_words = 2;
    p.dropped = 1'b0;
    p.t = 0;
    return p;
  endfunction

  // Number of table entries whose name differs from the design's state name of that index
  // (each is reported through rpt).
  static function int unsigned check_names(dnb_dv_pkg::dnb_dv_report rpt);
    int unsigned bad = 0;
    for (int unsigned s = 0; s < NUM_ST; s++) begin
      dnb_pkg::ltsm_state_e v = dnb_pkg::ltsm_state_e'(s);
      string d = v.name();
      if (d != {"LT_", st_name(s)}) begin
        rpt.error($sformatf("substate index %0d: specification %s, design %s", s, st_name(s), d));
        bad++;
      end
    end
    return bad;
  endfunction
endclass
