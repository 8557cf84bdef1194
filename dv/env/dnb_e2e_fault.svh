// dnb_e2e_fault: one fault of the top-level fault campaign, drawn from the catalog of every
// fault the device models inject (part of dnb_env_pkg; the test plan's fault campaign lists
// it). pick() draws the kind and its parameters with $urandom; str() names them for the log;
// apply() sets the fault in the models' configuration objects, remove() takes a transient
// fault away (a permanent fault, duration 0, stays). Channel c: 0 = A to B, 1 = B to A.
// Catalog: SKEW (one lane, 1 .. DESKEW_DEPTH + 2 words: past the tolerated DESKEW_DEPTH - 2
// the lane fails the deskew and is repaired), BIT_ERRORS (one lane or a module, transient),
// STUCK_LANE (ones), DEAD_LANE (zeros), STUCK_BIT, CROSSED (two data lanes; these permanent),
// CLOCK_LOSS (a forwarded clock), VALID_LOSS (permanent or transient), PLL_UNLOCK,
// RELOCK_DELAY (1,000 .. 10,000 cycles, met by a bring-up that changes the rate), CUT (every
// forwarded clock and the sideband both ways), PARTNER_RESET (one die alone; the test's own),
// SB_DROP, SB_CORRUPT, SB_DELAY, SB_REPEAT (the first message of one class and opcode sent
// by die c after the fault time: dropped, one bit of word 0 flipped, held back hold sideband
// cycles, or delivered twice).
// Timing: the fault starts delay cycles into the phase's traffic. Its operation (trigger: a
// retrain, a bring-up through L2 and PM exit, or a remote register access) comes with every
// sideband fault (one that sends the message), RELOCK_DELAY, and a quarter of the others,
// which then start when die at_die's LTSM first reaches at_state (the link training
// section's encoding) during it.
class dnb_e2e_fault;
  typedef enum int {
    SKEW,
    BIT_ERRORS,
    STUCK_LANE,
    DEAD_LANE,
    STUCK_BIT,
    CROSSED,
    CLOCK_LOSS,
    VALID_LOSS,
    PLL_UNLOCK,
    RELOCK_DELAY,
    CUT,
    PARTNER_RESET,
    SB_DROP,
    SB_CORRUPT,
    SB_DELAY,
    SB_REPEAT,
    NUM_KINDS
  } kind_e;
  typedef enum int {
    TRIG_NONE,
    TRIG_RETRAIN,
    TRIG_BRINGUP,
    TRIG_REMOTE
  } trig_e;

  // Training substate encodings (link training section) and sideband classes and opcodes
  // (formats section, sideband message set), retyped from the specification.
  localparam int unsigned ST_SBINIT = 1;
  localparam int unsigned ST_MT_SPEEDIDLE = 8;
  localparam int unsigned ST_MT_LINKSPEED = 11;
  localparam int unsigned ST_LINKINIT = 13;
  localparam int unsigned ST_RETRAIN = 15;
  localparam int unsigned ST_L2 = 17;
  localparam bit [1:0] SBC_TRAIN = 2'd0;
  localparam bit [1:0] SBC_LINK = 2'd1;
  localparam bit [1:0] SBC_REG = 2'd2;
  localparam bit [7:0] LM_PARAM_REQ = 8'h01;
  localparam bit [7:0] LM_PM_REQ = 8'h05;
  localparam bit [7:0] LM_PM_ACK = 8'h06;
  localparam bit [7:0] RR_RD_REQ = 8'h01;
  localparam bit [7:0] RR_WR_REQ = 8'h02;
  localparam bit [7:0] RR_WR_CPL = 8'h04;

  kind_e kind;
  trig_e trigger;
  int unsigned chan;  // channel (lane faults) or die (PLL, partner reset, sideband sender)
  int unsigned module_i;
  int unsigned lane;
  int unsigned lane_b;  // the other lane of CROSSED
  int unsigned bit_i;  // STUCK_BIT bit, SB_CORRUPT bit of word 0
  bit val;  // stuck value
  bit all_lanes;  // BIT_ERRORS on every lane of the module
  real ber;
  int unsigned words;  // SKEW
  int unsigned relock;  // RELOCK_DELAY cycles
  int unsigned duration;  // link cycles a transient fault lasts; 0: permanent
  int unsigned hold;  // SB_DELAY sideband cycles
  bit [1:0] sb_class;
  bit [7:0] sb_opcode;
  int unsigned delay;  // link cycles into the phase's traffic
  int at_state;  // LTSM state at which the fault starts (-1: at the delay)
  int unsigned at_die;
  int unsigned rr_die;  // die that makes the remote access (TRIG_REMOTE)
  bit rr_write;
  int unsigned trig_die;  // die that requests the retrain or L2

  // Configuration of the pair.
  int unsigned num_modules;
  int unsigned lanes;
  int unsigned phy_lanes;
  int unsigned word_bits;
  int unsigned deskew_depth;

  function new(int unsigned modules_i, int unsigned lanes_i, int unsigned phy_lanes_i,
               int unsigned word_bits_i, int unsigned deskew_i);
    num_modules = modules_i;
    lanes = lanes_i;
    phy_lanes = phy_lanes_i;
    word_bits = word_bits_i;
    deskew_depth = deskew_i;
    kind = SKEW;
    trigger = TRIG_NONE;
    at_state = -1;
    duration = 0;
  endfunction

  static function int unsigned pick_range(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  // A transient duration: 100 .. 40,000 link cycles, log-uniform.
  static function int unsigned pick_duration(int unsigned lo, int unsigned hi);
    int unsigned e = pick_range(0, 3);
    int unsigned top = lo * (10 ** (e + 1));
    if (top > hi) top = hi;
    return pick_range(lo, top);
  endfunction

  // A training substate a retrain passes (RETRAIN, MT_SPEEDIDLE .. MT_LINKSPEED, LINKINIT),
  // or with full a full bring-up passes (SBINIT .. MT_LINKSPEED, LINKINIT).
  static function int unsigned pick_state(bit full);
    int unsigned s;
    if (full) s = pick_range(ST_SBINIT, ST_MT_LINKSPEED + 1);
    else s = pick_range(ST_MT_SPEEDIDLE, ST_MT_LINKSPEED + 2);
    if (s == ST_MT_LINKSPEED + 1) s = full ? ST_LINKINIT : ST_RETRAIN;
    else if (s == ST_MT_LINKSPEED + 2) s = ST_LINKINIT;
    return s;
  endfunction

  // A sideband message the trigger's operation sends.
  function void pick_message();
    bit rsp = 1'(pick_range(0, 1));
    case (trigger)
      TRIG_RETRAIN: begin
        sb_class  = SBC_TRAIN;
        sb_opcode = {2'b00, 5'(pick_state(0)), rsp};
      end
      TRIG_BRINGUP: begin
        if (pick_range(0, 3) == 0) begin
          // Link management: the PM handshake or the parameter and active exchanges.
          sb_class  = SBC_LINK;
          sb_opcode = 8'(pick_range(LM_PARAM_REQ, LM_PM_ACK));
        end else if (pick_range(0, 5) == 0) begin
          sb_class  = SBC_TRAIN;
          sb_opcode = {2'b00, 5'(ST_L2), rsp};
        end else begin
          sb_class  = SBC_TRAIN;
          sb_opcode = {2'b00, 5'(pick_state(1)), rsp};
        end
      end
      default: begin
        sb_class  = SBC_REG;
        sb_opcode = 8'(pick_range(RR_RD_REQ, RR_WR_CPL));
        rr_write  = sb_opcode == RR_WR_REQ || sb_opcode == RR_WR_CPL;
      end
    endcase
  endfunction

  // Draw one fault. max_delay: the latest start, in link cycles into the phase's traffic.
  function void pick(int unsigned max_delay);
    kind = kind_e'(pick_range(0, NUM_KINDS - 1));
    trigger = TRIG_NONE;
    at_state = -1;
    duration = 0;
    chan = pick_range(0, 1);
    module_i = pick_range(0, num_modules - 1);
    lane = pick_range(0, phy_lanes - 1);
    lane_b = pick_range(0, lanes - 2);
    bit_i = pick_range(0, word_bits - 1);
    val = 1'(pick_range(0, 1));
    all_lanes = 0;
    ber = 0.0;
    words = 0;
    relock = 0;
    hold = 0;
    sb_class = 0;
    sb_opcode = 0;
    delay = pick_range(0, max_delay);
    at_die = pick_range(0, 1);
    rr_die = pick_range(0, 1);
    rr_write = 0;
    trig_die = pick_range(0, 1);
    case (kind)
      SKEW: words = pick_range(1, deskew_depth + 2);
      BIT_ERRORS: begin
        all_lanes = pick_range(0, 3) == 0;
        case (pick_range(
            0, 3
        ))
          0: ber = 1.0e-5;
          1: ber = 1.0e-4;
          2: ber = 1.0e-3;
          default: ber = 1.0e-2;
        endcase
        duration = pick_duration(200, 20000);
      end
      CROSSED: begin
        lane = pick_range(0, lanes - 1);
        if (lane_b >= lane) lane_b++;
      end
      CLOCK_LOSS, PLL_UNLOCK, CUT: duration = pick_duration(100, 40000);
      VALID_LOSS: if (pick_range(0, 1) != 0) duration = pick_duration(100, 40000);
      PARTNER_RESET: duration = pick_duration(100, 5000);
      RELOCK_DELAY: begin
        relock  = pick_range(1000, 10000);
        trigger = TRIG_BRINGUP;
      end
      SB_DROP, SB_CORRUPT, SB_DELAY, SB_REPEAT: begin
        case (pick_range(
            0, 2
        ))
          0: trigger = TRIG_RETRAIN;
          1: trigger = TRIG_BRINGUP;
          default: trigger = TRIG_REMOTE;
        endcase
        pick_message();
        // Requests from the accessing die, completions from its partner; the PM request, the
        // L2 and RETRAIN requests from the requesting die, their answers from its partner.
        if (trigger == TRIG_REMOTE) begin
          chan = (sb_opcode == RR_RD_REQ || sb_opcode == RR_WR_REQ) ? rr_die : 1 - rr_die;
        end else if (sb_class == SBC_LINK && sb_opcode inside {LM_PM_REQ, LM_PM_ACK}) begin
          chan = (sb_opcode == LM_PM_REQ) ? trig_die : 1 - trig_die;
        end else if (sb_class == SBC_TRAIN && 32'(sb_opcode[5:1]) inside {ST_L2, ST_RETRAIN}) begin
          chan = sb_opcode[0] ? 1 - trig_die : trig_die;
        end
        bit_i = pick_range(0, 31);
        if (kind == SB_DELAY) hold = pick_duration(10, 3000);
      end
      default: ;
    endcase
    // A quarter of the other faults strike during a retrain or a bring-up, in a substate.
    if (trigger == TRIG_NONE && kind != SKEW && pick_range(0, 3) == 0) begin
      trigger  = (pick_range(0, 1) != 0) ? TRIG_RETRAIN : TRIG_BRINGUP;
      at_state = int'(pick_state(trigger == TRIG_BRINGUP));
    end
  endfunction

  function bit is_sideband();
    return kind inside {SB_DROP, SB_CORRUPT, SB_DELAY, SB_REPEAT};
  endfunction

  function string str();
    string s = $sformatf("%s", kind.name());
    case (kind)
      SKEW:
      s = {
        s, $sformatf(" channel %0d module %0d lane %0d skew %0d words", chan, module_i, lane, words)
      };
      BIT_ERRORS: begin
        s = {
          s,
          $sformatf(
              " channel %0d module %0d %s rate %g",
              chan,
              module_i,
              all_lanes ? "every lane" : $sformatf(
                  "lane %0d", lane
              ),
              ber
          )
        };
      end
      STUCK_LANE, DEAD_LANE:
      s = {s, $sformatf(" channel %0d module %0d lane %0d", chan, module_i, lane)};
      STUCK_BIT:
      s = {
        s,
        $sformatf(
            " channel %0d module %0d lane %0d bit %0d at %0b", chan, module_i, lane, bit_i, val
        )
      };
      CROSSED:
      s = {s, $sformatf(" channel %0d module %0d lanes %0d and %0d", chan, module_i, lane, lane_b)};
      CLOCK_LOSS: s = {s, $sformatf(" channel %0d module %0d", chan, module_i)};
      VALID_LOSS: s = {s, $sformatf(" channel %0d module %0d stuck at %0b", chan, module_i, val)};
      PLL_UNLOCK, PARTNER_RESET: s = {s, $sformatf(" die %s", chan == 0 ? "A" : "B")};
      RELOCK_DELAY: s = {s, $sformatf(" die %s relock %0d cycles", chan == 0 ? "A" : "B", relock)};
      SB_DROP, SB_CORRUPT, SB_DELAY, SB_REPEAT: begin
        s = {
          s,
          $sformatf(
              " sent by die %s class %0d opcode 0x%02h", chan == 0 ? "A" : "B", sb_class, sb_opcode
          )
        };
        if (kind == SB_CORRUPT) s = {s, $sformatf(" bit %0d", bit_i)};
        if (kind == SB_DELAY) s = {s, $sformatf(" held %0d sideband cycles", hold)};
      end
      default: ;
    endcase
    if (!is_sideband() && kind != RELOCK_DELAY) begin
      s = {s, duration == 0 ? " permanent" : $sformatf(" for %0d cycles", duration)};
    end
    case (trigger)
      TRIG_RETRAIN: s = {s, $sformatf(", with a retrain by die %s", trig_die == 0 ? "A" : "B")};
      TRIG_BRINGUP:
      s = {s, $sformatf(", with a bring-up (L2) by die %s", trig_die == 0 ? "A" : "B")};
      TRIG_REMOTE:
      s = {
        s,
        $sformatf(
            ", with a remote %s by die %s", rr_write ? "write" : "read", rr_die == 0 ? "A" : "B"
        )
      };
      default: ;
    endcase
    if (at_state >= 0)
      s = {s, $sformatf(", in LTSM state %0d of die %s", at_state, at_die == 0 ? "A" : "B")};
    return {s, $sformatf(", %0d cycles into the traffic", delay)};
  endfunction

  // Sets the fault (lane, PLL and sideband faults; PARTNER_RESET is the test's own).
  function void apply(dnb_fe_pkg::dnb_fe_lane_cfg lane_cfg[2],
                      dnb_fe_pkg::dnb_fe_pll_cfg pll_cfg[2], dnb_fe_pkg::dnb_fe_sb_cfg sb_cfg[2]);
    case (kind)
      SKEW: lane_cfg[chan].set_skew(module_i, lane, words);
      BIT_ERRORS: lane_cfg[chan].set_errors(ber, module_i, all_lanes ? -1 : int'(lane));
      STUCK_LANE: lane_cfg[chan].set_stuck(module_i, lane, 1'b1);
      DEAD_LANE: lane_cfg[chan].set_stuck(module_i, lane, 1'b0);
      STUCK_BIT: lane_cfg[chan].set_stuck_bit(module_i, lane, bit_i, val);
      CROSSED: lane_cfg[chan].cross_lanes(module_i, lane, lane_b);
      CLOCK_LOSS: lane_cfg[chan].clk_fail[module_i] = 1'b1;
      VALID_LOSS: lane_cfg[chan].set_vld_stuck(module_i, val);
      PLL_UNLOCK: pll_cfg[chan].force_unlock = 1'b1;
      RELOCK_DELAY: pll_cfg[chan].relock_cycles = relock;
      CUT: begin
        for (int c = 0; c < 2; c++) begin
          for (int m = 0; m < num_modules; m++) lane_cfg[c].clk_fail[m] = 1'b1;
          sb_cfg[c].drop_packets = 32'h7FFF_FFFF;
        end
      end
      SB_DROP, SB_CORRUPT, SB_DELAY, SB_REPEAT: begin
        sb_cfg[chan].match = 1'b1;
        sb_cfg[chan].match_class = sb_class;
        sb_cfg[chan].match_opcode = sb_opcode;
        sb_cfg[chan].corrupt_bit = bit_i;
        sb_cfg[chan].hold_cycles = hold;
        case (kind)
          SB_DROP: sb_cfg[chan].drop_packets = 1;
          SB_CORRUPT: sb_cfg[chan].corrupt_packets = 1;
          SB_DELAY: sb_cfg[chan].hold_packets = 1;
          default: sb_cfg[chan].repeat_packets = 1;
        endcase
      end
      default: ;
    endcase
  endfunction

  // Whether the sideband fault has hit its message.
  function bit sb_hit(dnb_fe_pkg::dnb_fe_sb_cfg sb_cfg[2]);
    return sb_cfg[chan].drop_packets == 0 && sb_cfg[chan].corrupt_packets == 0 &&
        sb_cfg[chan].hold_packets == 0 && sb_cfg[chan].repeat_packets == 0;
  endfunction

  // Takes a transient fault away (and a sideband fault's match, once it has hit or at the end
  // of the phase).
  function void remove(dnb_fe_pkg::dnb_fe_lane_cfg lane_cfg[2],
                       dnb_fe_pkg::dnb_fe_pll_cfg pll_cfg[2], dnb_fe_pkg::dnb_fe_sb_cfg sb_cfg[2]);
    case (kind)
      BIT_ERRORS: lane_cfg[chan].set_errors(0.0, module_i, all_lanes ? -1 : int'(lane));
      CLOCK_LOSS: lane_cfg[chan].clk_fail[module_i] = 1'b0;
      VALID_LOSS: lane_cfg[chan].set_vld_stuck(module_i, val, 1'b0);
      PLL_UNLOCK: pll_cfg[chan].force_unlock = 1'b0;
      CUT: begin
        for (int c = 0; c < 2; c++) begin
          for (int m = 0; m < num_modules; m++) lane_cfg[c].clk_fail[m] = 1'b0;
          sb_cfg[c].drop_packets = 0;
        end
      end
      SB_DROP, SB_CORRUPT, SB_DELAY, SB_REPEAT: begin
        sb_cfg[chan].drop_packets = 0;
        sb_cfg[chan].corrupt_packets = 0;
        sb_cfg[chan].hold_packets = 0;
        sb_cfg[chan].repeat_packets = 0;
        sb_cfg[chan].match = 1'b0;
      end
      default: ;
    endcase
  endfunction
endclass
