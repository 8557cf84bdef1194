// dnb_phy_deskew: receive deskew FIFOs, one per physical lane and per valid lane of every module,
// with write-side marker detection, lock-step alignment across modules, mapping out of lanes
// that do not align, and the link health monitor (logical PHY, receive).
//
// PASS (after reset): each module's FIFOs are written with rx_word_valid_i[m] and read together
//   whenever they hold a word, unaligned. SEARCH (deskew_start_i empties every FIFO): each lane
//   in use drops its words up to and including its marker (an all-ones word after a word that
//   is not all ones) and stores every later one; all FIFOs in use are read in lock-step
//   whenever every one holds a word. Deadline: TmoWords words of module 0 after the first
//   marker, data lanes in use without a marker are mapped out (err_mask_o, FIFO emptied); a data
//   lane that overflows before alignment is mapped out too. ALIGNED (deskew_done_o): every lane
//   still in use saw its marker, every valid lane among them. FAIL (deskew_fail_o): a valid lane
//   missed the deadline or overflowed, or in data mode the health monitor saw deskew, lock or
//   valid framing loss (health_evt_o, one pulse); FIFOs are emptied and run as PASS. mb_off_i
//   (mainband off) takes every state back to PASS.
// Lanes in use: the lanes the receive map uses (used_i) not mapped out, and every valid lane
//   (from link lane PL-1 with vld_spare_i[m]). Narrow mode (narrow_i, log2 of this die's word
//   width over the partner's): the marker is one partner word of all-ones bytes after a byte
//   that is not all ones, and each lane's later words are realigned to the byte after it (a
//   WB:1 byte select); framing checks per byte.
// Latency: a word written in cycle t is on head_*_o with rd_o in t+1 at zero skew; head_*_o is
//   combinational from the FIFO arrays; rd_o from a register per module. Reset: synchronous.
module dnb_phy_deskew #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned M = CFG.NUM_MODULES,
    localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned W = CFG.LANE_WORD_BITS
) (
    // Clock and reset
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Front end receive
    input  logic [M-1:0]                 rx_word_valid_i,
    input  logic [M-1:0][ PL-1:0][W-1:0] rx_lane_i,
    input  logic [M-1:0][  W-1:0]        rx_vld_lane_i,
    // Valid repair: module m's valid words come on link lane PL-1
    input  logic [M-1:0]                 vld_spare_i,
    // Narrow mode: log2 of this die's lane word width over the partner's (logical PHY, mixed
    // lane word widths; 0: the partner's words are not narrower)
    input  logic [  1:0]                 narrow_i,
    // Modules the link uses (the modules both dies have); the others take no part
    input  logic [M-1:0]                 mod_act_i,
    // Control (LTSM)
    input  logic                         deskew_start_i,
    input  logic [M-1:0][ PL-1:0]        used_i,
    input  logic [M-1:0][ PL-1:0]        used_next_i,
    // Health monitor: receiver in data mode, every forwarded clock and the PLL locked (as the
    // monitor is to see them: dnb_phy holds a loss during an L1/L2 entry exchange)
    input  logic                         data_mode_i,
    input  logic                         lock_ok_i,
    // Mainband off (LTSM outside training and data): back to PASS
    input  logic                         mb_off_i,
    // FIFO heads, read strobes and status
    output logic [M-1:0][ PL-1:0][W-1:0] head_lane_o,
    output logic [M-1:0][  W-1:0]        head_vld_o,
    output logic [M-1:0]                 head_data_o,
    output logic [M-1:0][W/8-1:0]        head_bdata_o,
    output logic [M-1:0]                 rd_o,
    output logic                         aligned_o,
    output logic                         deskew_done_o,
    output logic                         deskew_fail_o,
    // Data lanes mapped out since deskew_start_i; link health event
    output logic [M-1:0][ PL-1:0]        err_mask_o,
    output logic                         health_evt_o
);

  localparam int unsigned Depth = CFG.DESKEW_DEPTH;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  // Deadline: the earliest lane's FIFO holds TmoWords + 2 words when the first lock-step read
  // can happen (marker seen, count, decision: three registered steps), at most Depth - 1.
  localparam int unsigned TmoBits = $clog2(Depth + 1);
  localparam logic [TmoBits-1:0] TmoWords = TmoBits'(Depth - 3);
  // Lock-step reads in a row with a valid word neither all zeros nor all ones: framing lost.
  localparam int unsigned VldErrRun = 8;
  localparam int unsigned RunBits = $clog2(VldErrRun + 1);
  localparam logic [W-1:0] SyncVld = W'(dnb_pkg::vld_sync_word(W));
  localparam int unsigned VldOnesBits = $clog2(W + 1);
  localparam int unsigned NLanes = M * (PL + 1);
  localparam int unsigned WB = W / 8;

  if (!(WB inside {1, 2, 4})) begin : g_chk_w
    $error("dnb_phy_deskew: LANE_WORD_BITS must be 8, 16 or 32");
  end

  logic narrow;
  assign narrow = (narrow_i != '0);

  typedef enum logic [2:0] {
    DS_PASS    = 3'd0,
    DS_SEARCH  = 3'd1,
    DS_ALIGNED = 3'd3,
    DS_FAIL    = 3'd4
  } ds_state_e;

  ds_state_e state_q;
  ds_state_e state_next;

  // Per-lane signals, lane index m*(PL+1) + p, with p = PL the module's valid lane.
  logic [NLanes-1:0] in_use;
  logic [NLanes-1:0] used;
  logic [NLanes-1:0] used_nx;
  logic [NLanes-1:0] is_vld;
  logic [NLanes-1:0] err_q;  // data lane mapped out
  logic [NLanes-1:0] map_out;  // mapped out in this cycle
  logic [NLanes-1:0] prev_ones_q;  // the lane's last written word was all ones
  logic [NLanes-1:0] wr_en;  // a word arrives and the lane takes part in this state
  logic [NLanes-1:0] push;  // wr_en and the FIFO has room
  logic [NLanes-1:0] drop;  // wr_en at a full FIFO: lost, deskew fails
  logic [NLanes-1:0] marker_in;
  logic [NLanes-1:0] seen_q;
  logic [NLanes-1:0] flush;
  logic [NLanes-1:0] pop;
  logic [NLanes-1:0] in_ready;
  logic [NLanes-1:0] out_valid;
  logic all_seen_q;
  logic any_seen_q;
  logic rd_all;
  logic flush_q;
  logic tmo;
  logic tmo_done_q;
  logic [TmoBits-1:0] tmo_q;
  logic vld_fail;
  logic health;
  logic health_evt_q;
  logic [M-1:0] frm_bad;
  logic frm_bad_q;
  logic rd_q;
  logic [RunBits-1:0] frm_run_q;
  logic outside_pass;
  logic to_pass;
  logic [M-1:0][W-1:0] vld_in;  // the valid words: valid lane, or link lane PL-1 (valid repair)
  logic [NLanes-1:0][CountBits-1:0] lane_count;

  assign outside_pass = (state_q == DS_SEARCH) || (state_q == DS_ALIGNED);
  // Back to PASS with the mainband off, from every state: every FIFO is emptied in the same
  // cycle, so PASS starts with equal counts. Every training from RESET passes through states
  // with the mainband off (RESET, SBINIT, MB_PARAM), so its lane ID compares read every lane
  // unaligned, the spares an earlier lane map left unused included.
  assign to_pass = mb_off_i && (state_q != DS_PASS) && !deskew_start_i;

  // Lock-step read: every FIFO in use holds a word. A lane that has not seen its marker is
  // empty, so no read happens before every lane is past its marker. The condition is computed
  // a cycle ahead, from each FIFO's next occupancy and the next lanes in use, and registered
  // per module, so the read strobe that reaches every lane of a module comes from a flop.
  logic [NLanes-1:0] hold_next;  // the FIFO holds a word in the next cycle
  logic [NLanes-1:0] in_use_next;
  logic              rd_next;
  logic [     M-1:0] rd_all_q;

  assign rd_next = ((state_next == DS_SEARCH) || (state_next == DS_ALIGNED))
                   && (&(hold_next | ~in_use_next));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_all_q <= '0;
    end else begin
      rd_all_q <= {M{rd_next}};
    end
  end

  assign rd_all = rd_all_q[0];

  for (genvar m = 0; m < M; m++) begin : g_mod
    assign vld_in[m] = vld_spare_i[m] ? rx_lane_i[m][PL-1] : rx_vld_lane_i[m];

    for (genvar p = 0; p <= PL; p++) begin : g_lane
      localparam int unsigned N = m * (PL + 1) + p;
      // The valid lane stores its word's data flag and one data flag per byte with it.
      localparam int unsigned Width = (p == PL) ? W + 1 + WB : W;
      logic [    W-1:0] raw;  // the word as received
      logic [    W-1:0] word;  // the word realigned to the marker (narrow mode)
      logic             mk_any;  // narrow mode: marker in some byte
      logic             last_ones;  // the word's last byte (narrow mode) or the word all ones
      logic [Width-1:0] in_data;
      logic [Width-1:0] out_data;

      if (p == PL) begin : g_vld
        // Majority of the bits, of the word and of each byte: a data word (all ones) survives
        // a few bit errors.
        logic [VldOnesBits-1:0] ones;
        logic [WB-1:0] bflag;
        always_comb begin
          ones = '0;
          for (int unsigned b = 0; b < W; b++) begin
            ones = ones + VldOnesBits'(word[b]);
          end
        end
        for (genvar j = 0; j < WB; j++) begin : g_bflag
          logic [3:0] bones;
          always_comb begin
            bones = '0;
            for (int unsigned b = 0; b < 8; b++) begin
              bones = bones + 4'(word[8*j+b]);
            end
          end
          assign bflag[j] = (bones > 4'd4);
        end
        assign raw             = vld_in[m];
        assign used[N]         = mod_act_i[m];
        assign used_nx[N]      = mod_act_i[m];
        assign is_vld[N]       = 1'b1;
        assign in_data         = {bflag, (32'(ones) > W / 2), word};
        assign head_vld_o[m]   = out_data[W-1:0];
        assign head_data_o[m]  = out_data[W];
        assign head_bdata_o[m] = out_data[W+1+:WB];
      end else begin : g_data
        assign raw               = rx_lane_i[m][p];
        assign used[N]           = used_i[m][p];
        assign used_nx[N]        = used_next_i[m][p];
        assign is_vld[N]         = 1'b0;
        assign in_data           = word;
        assign head_lane_o[m][p] = out_data;
        assign err_mask_o[m][p]  = err_q[N];
      end

      // Narrow mode: the partner's 8-bit words arrive two to a word here, at a byte phase the
      // front end does not know. The marker's byte fixes each lane's phase; with the marker in
      // the first byte, every later word written is {this word's first byte, the last word's
      // second byte}. The select is a register set with the marker, before any word is stored.
      if (WB == 2) begin : g_realign
        logic [7:0] hold_q;
        logic       phase_q;
        logic       mk_lo;  // narrow mode: marker in the first byte
        always_ff @(posedge clk_i) begin
          if (rx_word_valid_i[m]) begin
            hold_q <= raw[15:8];
          end
        end
        always_ff @(posedge clk_i) begin
          if (!rst_ni || deskew_start_i) begin
            phase_q <= 1'b0;
          end else if ((state_q == DS_SEARCH) && rx_word_valid_i[m] && in_use[N] && !seen_q[N]
                       && marker_in[N]) begin
            phase_q <= narrow && mk_lo;
          end
        end
        assign word      = phase_q ? {raw[7:0], hold_q} : raw;
        assign mk_lo     = (&raw[7:0]) && !prev_ones_q[N];
        assign mk_any    = mk_lo || ((&raw[15:8]) && !(&raw[7:0]));
        assign last_ones = narrow ? (&raw[15:8]) : (&raw);
      end else if (WB == 4) begin : g_realign4
        // Partner words of PB = 4 >> narrow_i bytes (2 or 1) land on multiples of PB bytes.
        // The marker is the first partner word of all-ones bytes at byte j (j a multiple of
        // PB) whose previous byte is not all ones; the lane's data starts at byte j + PB
        // (at most 4: the partner word ends within this word), so with phase p = (j + PB) mod 4
        // every later word written is {this word's bytes 0 .. p-1, the last word's bytes p ..
        // 3}. The select is a register set with the marker, before any word is stored.
        logic [23:0] hold_q;  // the last word's bytes 1 .. 3
        logic [ 1:0] phase_q;
        logic [ 3:0] byte_ones;
        logic [ 3:0] mk_at;  // a marker starts at byte j
        logic [ 1:0] mk_phase;
        always_ff @(posedge clk_i) begin
          if (rx_word_valid_i[m]) begin
            hold_q <= raw[31:8];
          end
        end
        for (genvar j = 0; j < 4; j++) begin : g_byte
          assign byte_ones[j] = &raw[8*j+:8];
        end
        always_comb begin
          mk_at[0] = byte_ones[0] && !prev_ones_q[N];
          mk_at[1] = byte_ones[1] && !byte_ones[0];
          mk_at[2] = byte_ones[2] && !byte_ones[1];
          mk_at[3] = byte_ones[3] && !byte_ones[2];
          if (narrow_i == 2'd1) begin
            // 16-bit partner words: both bytes of the word ones, at bytes 0 and 2 only.
            mk_at[0] = mk_at[0] && byte_ones[1];
            mk_at[2] = mk_at[2] && byte_ones[3];
            mk_at[1] = 1'b0;
            mk_at[3] = 1'b0;
          end
        end
        // Phase of the first marker byte: (j + PB) mod 4.
        always_comb begin
          if (narrow_i == 2'd1) begin
            mk_phase = mk_at[0] ? 2'd2 : 2'd0;
          end else if (mk_at[0]) begin
            mk_phase = 2'd1;
          end else if (mk_at[1]) begin
            mk_phase = 2'd2;
          end else if (mk_at[2]) begin
            mk_phase = 2'd3;
          end else begin
            mk_phase = 2'd0;
          end
        end
        always_ff @(posedge clk_i) begin
          if (!rst_ni || deskew_start_i) begin
            phase_q <= 2'd0;
          end else if ((state_q == DS_SEARCH) && rx_word_valid_i[m] && in_use[N] && !seen_q[N]
                       && marker_in[N]) begin
            phase_q <= narrow ? mk_phase : 2'd0;
          end
        end
        always_comb begin
          unique case (phase_q)
            2'd1:    word = {raw[7:0], hold_q};
            2'd2:    word = {raw[15:0], hold_q[23:8]};
            2'd3:    word = {raw[23:0], hold_q[23:16]};
            default: word = raw;
          endcase
        end
        assign mk_any    = |mk_at;
        assign last_ones = narrow ? byte_ones[3] : (&raw);
      end else begin : g_no_realign
        assign word      = raw;
        assign mk_any    = 1'b0;
        assign last_ones = &raw;
      end

      assign in_use[N] = used[N] && !err_q[N];
      // A deskew start clears the mapped-out lanes for the next cycle.
      assign in_use_next[N] = used_nx[N] && (deskew_start_i || (!err_q[N] && !map_out[N]));
      // Next occupancy non-zero: two or more words, one not read now, or one written now; a
      // flush empties the FIFO, a word written in the same cycle included.
      assign hold_next[N] = !flush[N] && ((32'(lane_count[N]) > 1) || push[N]
                                          || ((lane_count[N] != '0) && !pop[N]));
      // A marker follows a word (narrow mode: a byte) that is not all ones: a lane stuck at
      // ones never shows one.
      assign marker_in[N] = narrow ? mk_any : ((&raw) && !prev_ones_q[N]);
      // Mapped out: a data lane in use without its marker at the deadline, or overflowing
      // outside data mode (in data mode an overflow is a health event instead).
      assign map_out[N]   = !is_vld[N] && in_use[N]
                            && ((tmo && !seen_q[N]) || (drop[N] && !data_mode_i));

      always_ff @(posedge clk_i) begin
        if (!rst_ni || deskew_start_i) begin
          err_q[N] <= 1'b0;
        end else if (map_out[N]) begin
          err_q[N] <= 1'b1;
        end
      end

      always_ff @(posedge clk_i) begin
        if (!rst_ni || deskew_start_i) begin
          prev_ones_q[N] <= 1'b1;
        end else if (rx_word_valid_i[m]) begin
          prev_ones_q[N] <= last_ones;
        end
      end

      always_comb begin
        wr_en[N] = 1'b0;
        case (state_q)
          DS_PASS, DS_FAIL: wr_en[N] = rx_word_valid_i[m];
          DS_SEARCH:        wr_en[N] = rx_word_valid_i[m] && in_use[N] && seen_q[N];
          DS_ALIGNED:       wr_en[N] = rx_word_valid_i[m] && in_use[N];
          default:          wr_en[N] = 1'b0;
        endcase
      end

      assign push[N]  = wr_en[N] && in_ready[N];
      // A full FIFO (in_ready low) never sees a push; the word is counted as dropped instead.
      assign drop[N]  = wr_en[N] && (32'(lane_count[N]) == Depth) && outside_pass;
      assign flush[N] = deskew_start_i || flush_q || to_pass || (outside_pass && !in_use[N]);

      always_comb begin
        pop[N] = 1'b0;
        case (state_q)
          DS_PASS, DS_FAIL:      pop[N] = rd_o[m];
          DS_SEARCH, DS_ALIGNED: pop[N] = rd_all_q[m] && in_use[N];
          default:               pop[N] = 1'b0;
        endcase
      end

      always_ff @(posedge clk_i) begin
        if (!rst_ni || deskew_start_i) begin
          seen_q[N] <= 1'b0;
        end else if ((state_q == DS_SEARCH) && rx_word_valid_i[m] && in_use[N]
                     && marker_in[N]) begin
          seen_q[N] <= 1'b1;
        end
      end

      dnb_sync_fifo #(
          .WIDTH       (Width),
          .DEPTH       (Depth),
          .FALL_THROUGH(1'b0)
      ) u_fifo (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (flush[N]),
          .in_valid_i (push[N]),
          .in_ready_o (in_ready[N]),
          .in_data_i  (in_data),
          .out_valid_o(out_valid[N]),
          .out_ready_i(pop[N]),
          .out_data_o (out_data),
          .count_o    (lane_count[N])
      );

    end

    // Read strobe per module: in PASS the module's FIFOs hold equal counts, so the valid lane's
    // FIFO speaks for all of them; aligned, one strobe for every module.
    always_comb begin
      rd_o[m] = 1'b0;
      case (state_q)
        DS_PASS, DS_FAIL:      rd_o[m] = out_valid[m*(PL+1)+PL];
        DS_SEARCH, DS_ALIGNED: rd_o[m] = rd_all_q[m];
        default:               rd_o[m] = 1'b0;
      endcase
    end
  end

  // Marker bookkeeping, registered: the reduction over every lane sits alone in its stage.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || deskew_start_i) begin
      all_seen_q <= 1'b0;
      any_seen_q <= 1'b0;
    end else begin
      all_seen_q <= (state_q == DS_SEARCH) && (&(seen_q | ~in_use));
      any_seen_q <= (state_q == DS_SEARCH) && (|seen_q);
    end
  end

  // A start clears the count in its own cycle: the marker flags it clears are gone in the next,
  // so a count left running would end a search restarted close to its deadline at once.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || deskew_start_i || (state_q != DS_SEARCH) || !any_seen_q) begin
      tmo_q <= '0;
    end else if (rx_word_valid_i[0] && (tmo_q != TmoWords)) begin
      tmo_q <= tmo_q + 1'b1;
    end
  end

  // The deadline acts once: a lane whose marker comes later would be out of step.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || deskew_start_i) begin
      tmo_done_q <= 1'b0;
    end else if (tmo) begin
      tmo_done_q <= 1'b1;
    end
  end

  assign tmo = (state_q == DS_SEARCH) && (tmo_q == TmoWords) && !all_seen_q && !tmo_done_q;

  // A valid lane is not mapped out: without it the module has no data flag.
  always_comb begin
    vld_fail = 1'b0;
    for (int unsigned m = 0; m < M; m++) begin
      if (in_use[m*(PL+1)+PL] && ((tmo && !seen_q[m*(PL+1)+PL]) || drop[m*(PL+1)+PL])) begin
        vld_fail = 1'b1;
      end
    end
  end

  // Health monitor (ALIGNED in data mode). Framing: a valid word neither all zeros nor all ones
  // in a lock-step read, registered, then counted in a run of reads.
  // Narrow mode: per byte (all zeros, all ones or the sync byte), since a word holds bytes of
  // two of the partner's words.
  for (genvar m = 0; m < M; m++) begin : g_frm
    logic [WB-1:0] byte_bad;
    for (genvar j = 0; j < WB; j++) begin : g_byte
      logic [7:0] vb;
      assign vb          = head_vld_o[m][8*j+:8];
      assign byte_bad[j] = (|vb) && !(&vb) && (vb != dnb_pkg::SCR_SYNC_BYTE);
    end
    assign frm_bad[m] = mod_act_i[m] && (narrow ? (|byte_bad)
                                                  : ((|head_vld_o[m]) && !(&head_vld_o[m])
                                                     && (head_vld_o[m] != SyncVld)));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frm_bad_q <= 1'b0;
      rd_q      <= 1'b0;
    end else begin
      frm_bad_q <= rd_all && (|frm_bad);
      rd_q      <= rd_all;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_q != DS_ALIGNED)) begin
      frm_run_q <= '0;
    end else if (frm_bad_q && (32'(frm_run_q) != VldErrRun)) begin
      frm_run_q <= frm_run_q + 1'b1;
    end else if (rd_q && !frm_bad_q) begin
      frm_run_q <= '0;
    end
  end

  assign health = (state_q == DS_ALIGNED) && data_mode_i
                  && ((|(drop & in_use)) || !lock_ok_i || (32'(frm_run_q) == VldErrRun));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      health_evt_q <= 1'b0;
    end else begin
      health_evt_q <= health && !deskew_start_i;
    end
  end

  assign health_evt_o = health_evt_q;

  // State register: reset and load only.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= DS_PASS;
    end else begin
      state_q <= state_next;
    end
  end

  // Next state. With the mainband off every state goes back to PASS. Otherwise, until the
  // next deskew_start, which a training from RESET reaches only after its lane ID compares, a
  // SEARCH whose markers never come (the partner restarted during MT_DESKEW) would stop every
  // read of those compares, an ALIGNED deskew would keep the FIFOs of the lanes the old map
  // did not use empty (their lanes would fail), and a FAIL would stay reported.
  always_comb begin
    state_next = state_q;
    if (deskew_start_i) begin
      state_next = DS_SEARCH;
    end else if (to_pass) begin
      state_next = DS_PASS;
    end else begin
      case (state_q)
        DS_SEARCH:
        if (vld_fail) state_next = DS_FAIL;
        else if (all_seen_q && !tmo) state_next = DS_ALIGNED;
        DS_ALIGNED: if (health || (|(drop & in_use & is_vld))) state_next = DS_FAIL;
        default: state_next = state_q;
      endcase
    end
  end

  // The cycle after entering FAIL empties every FIFO, so PASS starts with equal counts.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= (state_next == DS_FAIL) && (state_q != DS_FAIL);
    end
  end

  assign aligned_o     = (state_q == DS_ALIGNED);
  assign deskew_done_o = (state_q == DS_ALIGNED);
  assign deskew_fail_o = (state_q == DS_FAIL);

endmodule
