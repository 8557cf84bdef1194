// dnb_phy_pattern_cmp: receive pattern compare on link lanes (logical PHY section, receive), with
// per-lane saturating 16-bit error counters, reversal detect and the lane counter readout.
//
// Function: cmp_start_i clears the counters and reseeds the compare LFSRs. Each word read from
//   the deskew FIFOs (rd_i[m]) is compared per lane while rx_pat_i is PAT_VALID, PAT_LANE_ID or
//   PAT_LFSR (PAT_LFSR: only words whose valid lane is a data word, each advancing the lane's
//   LFSR, seed of lane m*PHY_LANES + k). Expected: PAT_VALID data lanes zero, valid lane
//   PAT_VALID; PAT_LANE_ID own ID and, in a second counter, the reversed ID (of lane
//   PHY_LANES-1-k); PAT_LFSR the LFSR word, valid lane all ones. A counter counts mismatching
//   words; for PAT_VALID and PAT_LANE_ID it restarts from zero at the lane's first match, so
//   words from before the partner's pattern are not counted for a good lane.
//   cmp_words_o counts module 0's compared words once every module in use has started
//   (PAT_VALID its valid lane matched; PAT_LANE_ID over a quarter of its lanes matched one
//   order; PAT_LFSR a data word came). cmp_err_mask_o: own counter above err_max_i;
//   rev_err_mask_o: both above; rev_detect_o[m]: more lanes match the reversed ID with no error
//   than their own ID; vld_ok_o[m]: valid lane started with at most err_max_i errors.
// Latency: word to counter 3 cycles, masks one more, rev_detect_o four more; cmp_words_o is
//   delayed to match. LANE_ERR counters: the lane's count over a compare's first pat_words_i
//   words (PAT_LFSR: lanes in used_i), then +1 per frm_err_i of its module (saturating);
//   lane_err_o: lane_sel_i's (m*PHY_LANES + k, others zero), three registers after. Reset: sync.
module dnb_phy_pattern_cmp #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned M = CFG.NUM_MODULES,
    localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned W = CFG.LANE_WORD_BITS
) (
    // Clock and reset
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Words from the deskew FIFOs
    input  logic              [M-1:0]                rd_i,
    input  logic              [M-1:0][PL-1:0][W-1:0] lane_i,
    input  logic              [M-1:0][ W-1:0]        vld_i,
    input  logic              [M-1:0]                data_i,
    // Control (LTSM and registers)
    input  dnb_pkg::phy_pat_e                        rx_pat_i,
    // Modules the link uses: the others never start and do not hold up cmp_words_o
    input  logic              [M-1:0]                mod_act_i,
    input  logic                                     cmp_start_i,
    input  logic              [  7:0]                err_max_i,
    input  logic              [  7:0]                lane_sel_i,
    input  logic              [ 15:0]                pat_words_i,
    // Lanes the unmap uses (PAT_LFSR verdicts) and valid framing errors in data mode per module
    input  logic              [M-1:0][PL-1:0]        used_i,
    input  logic              [M-1:0]                frm_err_i,
    // Results
    output logic              [ 15:0]                cmp_words_o,
    output logic              [M-1:0][PL-1:0]        cmp_err_mask_o,
    output logic              [M-1:0]                vld_ok_o,
    output logic              [M-1:0]                rev_detect_o,
    output logic              [M-1:0][PL-1:0]        rev_err_mask_o,
    output logic              [ 15:0]                lane_err_o
);
  import dnb_pkg::*;

  localparam int unsigned CntBits = $clog2(PL + 1);
  // A module may keep as few as LANES/2 good lanes (half width), more than PHY_LANES/4.
  localparam logic [CntBits-1:0] Quarter = CntBits'(PL / 4);
  localparam logic [W-1:0] ValidWord = {(W / 8) {8'h0F}};
  localparam int unsigned WordsDelay = 4;
  // Error counters, the compared-word count and the LANE_ERR readout: 16 bits, saturating
  // (the widths of cmp_words_o and lane_err_o).
  localparam int unsigned ErrCntBits = 16;
  localparam logic [ErrCntBits-1:0] ErrCntMax = '1;
  // Readout: lanes per first-step group, and the lane select bits that pick within a group.
  localparam int unsigned GroupLanes = 16;
  localparam int unsigned GroupSelBits = $clog2(GroupLanes);
  localparam int unsigned SelBits = 8;  // width of lane_sel_i

  if (M * PL > 256) begin : g_chk_sel
    $error("dnb_phy_pattern_cmp: lane_sel_i (8 bits) cannot address NUM_MODULES*PHY_LANES");
  end

  function automatic logic [ErrCntBits-1:0] sat_inc(logic [ErrCntBits-1:0] c);
    return (c == ErrCntMax) ? c : c + 1'b1;
  endfunction

  logic pat_valid;
  logic pat_id;
  logic pat_lfsr;
  assign pat_valid = (rx_pat_i == PAT_VALID);
  assign pat_id    = (rx_pat_i == PAT_LANE_ID);
  assign pat_lfsr  = (rx_pat_i == PAT_LFSR);

  // Stage 0: input register -------------------------------------------------------------------
  logic [M-1:0][PL-1:0][W-1:0] in_q;
  logic [M-1:0][ W-1:0]        vin_q;
  logic [M-1:0]                str0_q;
  logic [M-1:0]                str1_q;

  for (genvar m = 0; m < M; m++) begin : g_in
    always_ff @(posedge clk_i) begin
      if (rd_i[m]) begin
        in_q[m]  <= lane_i[m];
        vin_q[m] <= vld_i[m];
      end
    end
    always_ff @(posedge clk_i) begin
      if (!rst_ni || cmp_start_i) begin
        str0_q[m] <= 1'b0;
        str1_q[m] <= 1'b0;
      end else begin
        str0_q[m] <= rd_i[m] && (pat_valid || pat_id || (pat_lfsr && data_i[m]));
        str1_q[m] <= str0_q[m];
      end
    end
  end

  // Stage 1: compare; stage 2: counters ------------------------------------------------------
  logic [M-1:0][        PL-1:0][ErrCntBits-1:0] cnt_own_q;
  logic [M-1:0][        PL-1:0][ErrCntBits-1:0] cnt_rev_q;
  logic [M-1:0][        PL-1:0]                 start_own_q;
  logic [M-1:0][        PL-1:0]                 start_rev_q;
  logic [M-1:0][ErrCntBits-1:0]                 cnt_vld_q;
  logic [M-1:0]                                 start_vld_q;
  logic [M-1:0]                                 seen_q;

  for (genvar m = 0; m < M; m++) begin : g_cmp_m
    for (genvar k = 0; k < PL; k++) begin : g_cmp_k
      // Lane IDs: 8'h80 | lane, never zero nor all ones (formats section).
      localparam logic [7:0] OwnId = 8'h80 | 8'(k);
      localparam logic [7:0] RevId = 8'h80 | 8'(PL - 1 - k);
      logic [W-1:0] own_word;
      logic [W-1:0] rev_word;
      logic [W-1:0] lfsr_word;
      logic [W-1:0] exp_word;
      logic         mm_own_q;
      logic         mm_rev_q;

      assign own_word = {(W / 8) {OwnId}};
      assign rev_word = {(W / 8) {RevId}};

      // Compare LFSR: its state belongs to the word in stage 0 and advances as that word is
      // compared.
      dnb_phy_scrambler #(
          .WORD_BITS (W),
          .LANE_INDEX(m * PL + k)
      ) u_lfsr (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .load_i     (cmp_start_i),
          .advance_i  (str0_q[m] && pat_lfsr),
          .keystream_o(lfsr_word)
      );

      // PAT_VALID: link lanes 0 and PHY_LANES-1 carry the valid pattern too (the spare copy of
      // valid repair is link lane PHY_LANES-1, reached from either wiring order).
      always_comb begin
        exp_word = '0;
        if (pat_valid && ((k == 0) || (k == PL - 1))) begin
          exp_word = ValidWord;
        end else if (pat_id) begin
          exp_word = own_word;
        end else if (pat_lfsr) begin
          exp_word = lfsr_word;
        end
      end

      always_ff @(posedge clk_i) begin
        if (str0_q[m]) begin
          mm_own_q <= (in_q[m][k] != exp_word);
          mm_rev_q <= (in_q[m][k] != rev_word);
        end
      end

      always_ff @(posedge clk_i) begin
        if (!rst_ni || cmp_start_i) begin
          cnt_own_q[m][k]   <= '0;
          start_own_q[m][k] <= 1'b0;
        end else if (str1_q[m]) begin
          if (!start_own_q[m][k] && !mm_own_q) begin
            // The LFSR compare is framed by the valid lane, so a good lane matches from its
            // first compared word; its earlier mismatches are not forgiven (a garbage lane
            // would otherwise pass after one chance match).
            if (!pat_lfsr) begin
              cnt_own_q[m][k] <= '0;
            end
            start_own_q[m][k] <= 1'b1;
          end else if (mm_own_q) begin
            cnt_own_q[m][k] <= sat_inc(cnt_own_q[m][k]);
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (!rst_ni || cmp_start_i) begin
          cnt_rev_q[m][k]   <= '0;
          start_rev_q[m][k] <= 1'b0;
        end else if (str1_q[m] && pat_id) begin
          if (!start_rev_q[m][k] && !mm_rev_q) begin
            cnt_rev_q[m][k]   <= '0;
            start_rev_q[m][k] <= 1'b1;
          end else if (mm_rev_q) begin
            cnt_rev_q[m][k] <= sat_inc(cnt_rev_q[m][k]);
          end
        end
      end
    end

    // Valid lane.
    logic [W-1:0] vexp;
    logic         mm_vld_q;
    assign vexp = pat_lfsr ? '1 : ValidWord;

    always_ff @(posedge clk_i) begin
      if (str0_q[m]) begin
        mm_vld_q <= (vin_q[m] != vexp);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || cmp_start_i) begin
        cnt_vld_q[m]   <= '0;
        start_vld_q[m] <= 1'b0;
        seen_q[m]      <= 1'b0;
      end else if (str1_q[m]) begin
        seen_q[m] <= 1'b1;
        if (!start_vld_q[m] && !mm_vld_q) begin
          cnt_vld_q[m]   <= '0;
          start_vld_q[m] <= 1'b1;
        end else if (mm_vld_q) begin
          cnt_vld_q[m] <= sat_inc(cnt_vld_q[m]);
        end
      end
    end
  end

  // Stage 3: per-lane results ------------------------------------------------------------------
  logic [M-1:0][PL-1:0] err_own_q;
  logic [M-1:0][PL-1:0] rev_err_q;
  logic [M-1:0][PL-1:0] ok_own_q;
  logic [M-1:0][PL-1:0] ok_rev_q;
  logic [M-1:0]         vld_ok_q;

  for (genvar m = 0; m < M; m++) begin : g_res_m
    for (genvar k = 0; k < PL; k++) begin : g_res_k
      logic over_own;
      logic over_rev;
      assign over_own = (cnt_own_q[m][k] > ErrCntBits'(err_max_i));
      assign over_rev = (cnt_rev_q[m][k] > ErrCntBits'(err_max_i));
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          err_own_q[m][k] <= 1'b0;
          rev_err_q[m][k] <= 1'b0;
          ok_own_q[m][k]  <= 1'b0;
          ok_rev_q[m][k]  <= 1'b0;
        end else begin
          err_own_q[m][k] <= over_own;
          rev_err_q[m][k] <= pat_id && over_own && over_rev;
          ok_own_q[m][k]  <= start_own_q[m][k] && (cnt_own_q[m][k] == '0);
          ok_rev_q[m][k]  <= start_rev_q[m][k] && (cnt_rev_q[m][k] == '0);
        end
      end
    end
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        vld_ok_q[m] <= 1'b0;
      end else begin
        vld_ok_q[m] <= start_vld_q[m] && (cnt_vld_q[m] <= ErrCntBits'(err_max_i));
      end
    end
  end

  // Stages 4-5: lane counts per module (reversal verdict and the PAT_LANE_ID window) --------
  logic [M-1:0][CntBits-1:0] n_ok_own;
  logic [M-1:0][CntBits-1:0] n_ok_rev;
  logic [M-1:0][CntBits-1:0] n_start_own;
  logic [M-1:0][CntBits-1:0] n_start_rev;
  logic [M-1:0]              rev_q;
  logic [M-1:0]              win;

  for (genvar m = 0; m < M; m++) begin : g_cnt_m
    dnb_phy_popcnt #(
        .N(PL)
    ) u_cnt_ok_own (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .bits_i (ok_own_q[m]),
        .count_o(n_ok_own[m])
    );
    dnb_phy_popcnt #(
        .N(PL)
    ) u_cnt_ok_rev (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .bits_i (ok_rev_q[m]),
        .count_o(n_ok_rev[m])
    );
    dnb_phy_popcnt #(
        .N(PL)
    ) u_cnt_start_own (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .bits_i (start_own_q[m]),
        .count_o(n_start_own[m])
    );
    dnb_phy_popcnt #(
        .N(PL)
    ) u_cnt_start_rev (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .bits_i (start_rev_q[m]),
        .count_o(n_start_rev[m])
    );

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rev_q[m] <= 1'b0;
      end else begin
        rev_q[m] <= pat_id && (n_ok_rev[m] > n_ok_own[m]);
      end
    end

    // The lane counts lag the start flags by two cycles; they were cleared with them.
    always_comb begin
      win[m] = 1'b0;
      if (pat_valid) begin
        // The valid lane or its spare copy on the last link lane (valid repair) matched.
        win[m] = start_vld_q[m] || start_own_q[m][PL-1];
      end else if (pat_id) begin
        win[m] = (n_start_own[m] > Quarter) || (n_start_rev[m] > Quarter);
      end else if (pat_lfsr) begin
        win[m] = seen_q[m];
      end
    end
  end

  // Compared words, counted with the counters and delayed to match the slowest result.
  logic [ErrCntBits-1:0]                 words_q;
  logic [WordsDelay-1:0][ErrCntBits-1:0] words_dly_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || cmp_start_i) begin
      words_q <= '0;
    end else if (str1_q[0] && (&(win | ~mod_act_i))) begin
      words_q <= sat_inc(words_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || cmp_start_i) begin
      words_dly_q <= '0;
    end else begin
      words_dly_q <= {words_dly_q[WordsDelay-2:0], words_q};
    end
  end

  // Lane error counters: each follows its lane's compare count over the compare's first
  // pat_words_i words (the window the LTSM's verdict reads; words after it, as the partner
  // leaves the pattern, are not counted), keeps it, and counts its module's valid framing
  // errors in data mode. In PAT_LFSR a lane the unmap does not use has no aligned words and
  // keeps the count of the lane ID compare before.
  logic [M-1:0][PL-1:0][ErrCntBits-1:0] lane_cnt_q;
  logic [M-1:0]                         frm_err_q;
  logic                                 cmp_win;

  assign cmp_win = (pat_valid || pat_id || pat_lfsr) && (words_q < pat_words_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frm_err_q <= '0;
    end else begin
      frm_err_q <= frm_err_i;
    end
  end

  for (genvar m = 0; m < M; m++) begin : g_lane_err_m
    for (genvar k = 0; k < PL; k++) begin : g_lane_err_k
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          lane_cnt_q[m][k] <= '0;
        end else if (cmp_win && (!pat_lfsr || used_i[m][k])) begin
          lane_cnt_q[m][k] <= cnt_own_q[m][k];
        end else if (frm_err_q[m]) begin
          lane_cnt_q[m][k] <= sat_inc(lane_cnt_q[m][k]);
        end
      end
    end
  end

  // Lane counter readout: an indexed read of the flat counter array in two registered steps
  // (GroupLanes:1 within a group by the low select bits, then the group by the high bits),
  // so no priority chain over every lane sits in one cycle.
  localparam int unsigned NLanes = M * PL;
  localparam int unsigned SelGroups = (NLanes + GroupLanes - 1) / GroupLanes;
  logic [SelGroups*GroupLanes-1:0][ErrCntBits-1:0] cnt_flat;
  logic [           SelGroups-1:0][ErrCntBits-1:0] grp_err_q;
  logic [SelBits-GroupSelBits-1:0]                 sel_hi_q;
  logic [          ErrCntBits-1:0]                 lane_err_q;

  always_comb begin
    cnt_flat = '0;
    for (int unsigned m = 0; m < M; m++) begin
      for (int unsigned k = 0; k < PL; k++) begin
        cnt_flat[m*PL+k] = lane_cnt_q[m][k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grp_err_q <= '0;
      sel_hi_q  <= '0;
    end else begin
      for (int unsigned g = 0; g < SelGroups; g++) begin
        grp_err_q[g] <= cnt_flat[g*GroupLanes+32'(lane_sel_i[GroupSelBits-1:0])];
      end
      sel_hi_q <= lane_sel_i[SelBits-1:GroupSelBits];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lane_err_q <= '0;
    end else if (32'(sel_hi_q) < SelGroups) begin
      lane_err_q <= grp_err_q[sel_hi_q];
    end else begin
      lane_err_q <= '0;
    end
  end

  assign cmp_words_o    = words_dly_q[WordsDelay-1];
  assign cmp_err_mask_o = err_own_q;
  assign rev_err_mask_o = rev_err_q;
  assign vld_ok_o       = vld_ok_q;
  assign rev_detect_o   = rev_q;
  assign lane_err_o     = lane_err_q;

endmodule
