// dnb_phy_rx: logical PHY receive (logical PHY section, receive): deskew FIFOs, pattern compare
// on link lanes, unmap, descramble, destripe and rx_valid.
//
// Datapath: the deskew FIFO heads (combinational from the FIFO arrays) go in one stage through
//   the lane map's shift level (one AND-OR of SPARES+1, registered selects), the XOR with the
//   lane's descrambler keystream (a register) and the constant destripe byte map (per chunk
//   byte one source byte for each link module count and width or half, so up to 3 x FoldOpts
//   candidates, picked by fold, width, half and phase) into rx_data_o, repaired or not.
// A word is a data word when the deskew FIFOs are aligned, a lock-step read happens, every
//   module's valid lane carries a data word (majority of ones), data_mode_i is set and the lane
//   map is settled. Each data word advances every descrambler. At full width each data word is
//   one chunk; at half width the first word fills the chunk's low half and the second its high
//   half and raises rx_valid_o. lfsr_reset_i reseeds the descramblers and the half-width phase.
// Deskew: only the lanes the unmap uses take part (a deskew start waits for the end of a lane
//   map walk); lanes that miss the alignment deadline or overflow are mapped out and marked in
//   cmp_err_mask_o during the PAT_LFSR compare.
// Handshake: rx_valid_o for one cycle per chunk, no backpressure.
// Latency: a word written into the deskew FIFO in cycle t (zero skew) is read in t+1 and its
//   chunk is on rx_data_o with rx_valid_o in t+2.
// Reset: synchronous for control (rx_valid_o, phase, descramblers); rx_data_o is not reset.
module dnb_phy_rx #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG     = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           M       = CFG.NUM_MODULES,
    localparam int unsigned           L       = CFG.LANES,
    localparam int unsigned           PL      = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned           W       = CFG.LANE_WORD_BITS,
    localparam int unsigned           RdiBits = 8 * dnb_cfg_pkg::rdi_bytes(CFG)
) (
    // Clock and reset
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Front end receive
    input  logic              [      M-1:0]                fe_rx_word_valid_i,
    input  logic              [      M-1:0][PL-1:0][W-1:0] fe_rx_lane_i,
    input  logic              [      M-1:0][ W-1:0]        fe_rx_vld_lane_i,
    // RDI receive (adapter)
    output logic                                           rx_valid_o,
    output logic              [RdiBits-1:0]                rx_data_o,
    // Control (LTSM and registers)
    input  logic                                           data_mode_i,
    // Mainband off: the deskew returns to the unaligned pass-through
    input  logic                                           mb_off_i,
    input  dnb_pkg::phy_pat_e                              rx_pat_i,
    input  logic                                           cmp_start_i,
    input  logic                                           deskew_start_i,
    input  logic              [      M-1:0][PL-1:0]        fail_mask_i,
    input  logic                                           half_width_i,
    input  logic              [      M-1:0]                half_upper_i,
    input  logic              [      M-1:0]                vld_spare_i,
    input  logic                                           lfsr_reset_i,
    // Narrow mode: log2 of this die's lane word width over the partner's (mixed lane word
    // widths; 0: the partner's words are not narrower)
    input  logic              [        1:0]                narrow_i,
    // Modules the link uses, minus one (the modules both dies have: 0 .. link_modules_i)
    input  logic              [        1:0]                link_modules_i,
    input  logic              [        7:0]                err_max_i,
    input  logic              [        7:0]                lane_sel_i,
    input  logic              [       15:0]                pattern_words_i,
    // Every forwarded clock and the PLL locked (synchronized), for the health monitor; a clock
    // lost during an L1/L2 entry exchange is shown only once the exchange has ended
    input  logic                                           lock_ok_i,
    // Results (LTSM and registers)
    output logic              [       15:0]                cmp_words_o,
    output logic              [      M-1:0][PL-1:0]        cmp_err_mask_o,
    output logic              [      M-1:0]                vld_ok_o,
    output logic              [      M-1:0]                rev_detect_o,
    output logic              [      M-1:0][PL-1:0]        rev_err_mask_o,
    output logic                                           deskew_done_o,
    output logic                                           deskew_fail_o,
    output logic              [       15:0]                lane_err_o,
    // Link health event (deskew, lock or valid framing lost in data mode), one-cycle pulse
    output logic                                           health_evt_o
);

  localparam int unsigned HL = L / 2;
  localparam int unsigned WB = W / 8;
  localparam int unsigned RdiBytes = RdiBits / 8;
  // One module's share of a chunk (module-major striping): one full-width word.
  localparam int unsigned ShareBytes = L * WB;
  // Link module count options: M, M/2, ... 1 (fold_log 0 .. FoldOpts-1).
  localparam int unsigned FoldOpts = $clog2(M) + 1;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  if (RdiBytes != M * L * WB) begin : g_chk_rdi
    $error("dnb_phy_rx: RDI_BYTES must equal NUM_MODULES*LANES*LANE_WORD_BYTES");
  end

  // Deskew FIFOs -------------------------------------------------------------------------------
  logic [M-1:0][PL-1:0][W-1:0] head_lane;
  logic [M-1:0][ W-1:0]        head_vld;
  logic [M-1:0]                head_data;
  logic [M-1:0][WB-1:0]        head_bdata;
  logic [M-1:0]                rd;
  logic                        aligned;
  logic [M-1:0][PL-1:0]        map_used;
  logic [M-1:0][PL-1:0]        map_used_next;
  logic [M-1:0][PL-1:0]        ds_err_mask;
  logic [M-1:0][PL-1:0]        pat_err_mask;
  logic [M-1:0]                frm_err;

  // Modules the link uses, and how many shares each carries one after another (log2).
  logic [M-1:0]                mod_act;
  logic [  1:0]                fold_log;
  logic [M-1:0][PL-1:0]        desk_used;
  logic [M-1:0][PL-1:0]        desk_used_next;

  for (genvar m = 0; m < M; m++) begin : g_act
    assign mod_act[m]        = (m <= int'(link_modules_i));
    assign desk_used[m]      = mod_act[m] ? map_used[m] : '0;
    assign desk_used_next[m] = mod_act[m] ? map_used_next[m] : '0;
  end

  assign fold_log = dnb_pkg::phy_fold_log(M, link_modules_i);

  // Deskew start interlock: the deskew aligns the lanes the map uses (map_used), which are
  // valid only once the lane map's walk is over. A start that comes during a walk (a mask,
  // width or half change just before it) waits for the walk's end.
  logic map_busy;
  logic deskew_pend_q;
  logic deskew_go;

  assign deskew_go = (deskew_start_i || deskew_pend_q) && !map_busy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || deskew_go) begin
      deskew_pend_q <= 1'b0;
    end else if (deskew_start_i) begin
      deskew_pend_q <= 1'b1;
    end
  end

  dnb_phy_deskew #(
      .CFG(CFG)
  ) u_deskew (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rx_word_valid_i(fe_rx_word_valid_i),
      .rx_lane_i      (fe_rx_lane_i),
      .rx_vld_lane_i  (fe_rx_vld_lane_i),
      .vld_spare_i    (vld_spare_i),
      .narrow_i       (narrow_i),
      .mod_act_i      (mod_act),
      .deskew_start_i (deskew_go),
      .used_i         (desk_used),
      .used_next_i    (desk_used_next),
      .data_mode_i    (data_mode_i),
      .mb_off_i       (mb_off_i),
      .lock_ok_i      (lock_ok_i),
      .head_lane_o    (head_lane),
      .head_vld_o     (head_vld),
      .head_data_o    (head_data),
      .head_bdata_o   (head_bdata),
      .rd_o           (rd),
      .aligned_o      (aligned),
      .deskew_done_o  (deskew_done_o),
      .deskew_fail_o  (deskew_fail_o),
      .err_mask_o     (ds_err_mask),
      .health_evt_o   (health_evt_o)
  );

  // Narrow-mode packing -----------------------------------------------------------------------
  // Aligned reads of a partner with narrower words are packed, data bytes in order, to whole
  // words; otherwise the FIFO heads pass through. Everything after this point sees whole data words.
  logic [M-1:0]                pk_rd;
  logic [M-1:0][PL-1:0][W-1:0] pk_lane;
  logic [M-1:0][ W-1:0]        pk_vld;
  logic [M-1:0]                pk_data;

  dnb_phy_rx_pack #(
      .CFG(CFG)
  ) u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .narrow_i    (narrow_i),
      .mod_act_i   (mod_act),
      .aligned_i   (aligned),
      .lfsr_reset_i(lfsr_reset_i),
      .rd_i        (rd),
      .lane_i      (head_lane),
      .vld_i       (head_vld),
      .data_i      (head_data),
      .bdata_i     (head_bdata),
      .rd_o        (pk_rd),
      .lane_o      (pk_lane),
      .vld_o       (pk_vld),
      .data_o      (pk_data)
  );

  // Pattern compare on link lanes ------------------------------------------------------------
  dnb_phy_pattern_cmp #(
      .CFG(CFG)
  ) u_pattern_cmp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_i          (pk_rd),
      .lane_i        (pk_lane),
      .vld_i         (pk_vld),
      .data_i        (pk_data),
      .rx_pat_i      (rx_pat_i),
      .mod_act_i     (mod_act),
      .cmp_start_i   (cmp_start_i),
      .err_max_i     (err_max_i),
      .lane_sel_i    (lane_sel_i),
      .pat_words_i   (pattern_words_i),
      .used_i        (map_used),
      .frm_err_i     (frm_err),
      .cmp_words_o   (cmp_words_o),
      .cmp_err_mask_o(pat_err_mask),
      .vld_ok_o      (vld_ok_o),
      .rev_detect_o  (rev_detect_o),
      .rev_err_mask_o(rev_err_mask_o),
      .lane_err_o    (lane_err_o)
  );

  // Data pattern compare (MT_DATATRAIN, aligned reads): only the lanes the map uses have a
  // verdict (the others take no part in the deskew, their heads are not aligned words), and
  // the lanes the deskew mapped out count as failed, so the LTSM repairs them as it repairs
  // pattern failures. The unaligned compares before (PAT_VALID, PAT_LANE_ID) cover every lane.
  logic [M-1:0][PL-1:0] lfsr_err_mask;

  assign lfsr_err_mask  = (pat_err_mask & desk_used) | ds_err_mask;
  assign cmp_err_mask_o = (rx_pat_i == dnb_pkg::PAT_LFSR) ? lfsr_err_mask : pat_err_mask;

  // Unmap ------------------------------------------------------------------------------------
  // One combinational shift level between the deskew FIFO heads and the descramblers, the same
  // with and without repair.
  logic [M-1:0][L-1:0][W-1:0] unmap_word;
  logic [M-1:0][L-1:0][W-1:0] ks_word;
  logic [M-1:0][L-1:0][W-1:0] plain_word;
  logic                       data_word;
  logic                       head_word;

  dnb_phy_lane_map #(
      .CFG    (CFG),
      .FORWARD(1'b1)
  ) u_lane_map (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fail_mask_i (fail_mask_i),
      .half_width_i(half_width_i),
      .half_upper_i(half_upper_i),
      .busy_o      (map_busy),
      .used_o      (map_used),
      .used_next_o (map_used_next),
      .in_word_i   (pk_lane),
      .out_word_o  (unmap_word)
  );

  // Modules the link does not use carry no valid lane: their flags do not count.
  logic all_data;
  assign all_data  = &(pk_data | ~mod_act);
  assign head_word = aligned && pk_rd[0] && all_data && data_mode_i && !map_busy;
  assign data_word = head_word;

  // Resynchronization points: a data word with the sync valid word on module 0 (exact match)
  // reloads every descrambler after it and ends a half-width pair; an idle word (aligned read
  // without the data flag) also ends a pair, since the transmitter never splits one.
  localparam logic [W-1:0] SyncVld = W'(dnb_pkg::vld_sync_word(W));
  logic sync_word;
  logic idle_word;

  assign sync_word = data_word && (pk_vld[0] == SyncVld);
  assign idle_word = aligned && pk_rd[0] && !all_data && data_mode_i && !map_busy;

  // Valid framing error of a module (lane error counters): in data mode, an aligned read whose
  // valid word is neither all zeros, nor all ones, nor the sync valid word. In narrow mode the
  // read holds two of the partner's valid bytes, each of them legal alone (all zeros, all
  // ones or the sync byte), so the check is per byte: a data byte next to an idle byte is
  // not a framing error.
  for (genvar m = 0; m < M; m++) begin : g_frm_err
    logic [W/8-1:0] vbyte_ok;
    logic           vword_ok;
    for (genvar b = 0; b < W / 8; b++) begin : g_vbyte
      assign vbyte_ok[b] = (head_vld[m][8*b+:8] == 8'h00) || (head_vld[m][8*b+:8] == 8'hFF)
                           || (head_vld[m][8*b+:8] == dnb_pkg::SCR_SYNC_BYTE);
    end
    assign vword_ok = (head_vld[m] == '0) || (head_vld[m] == '1) || (head_vld[m] == SyncVld);
    assign frm_err[m] = aligned && rd[m] && data_mode_i && !map_busy
                        && !((narrow_i != '0) ? (&vbyte_ok) : vword_ok);
  end

  for (genvar m = 0; m < M; m++) begin : g_unmap_m
    for (genvar i = 0; i < L; i++) begin : g_unmap_i
      // Descrambler of logical lane m*LANES + i: advanced once per data word received.
      dnb_phy_scrambler #(
          .WORD_BITS (W),
          .LANE_INDEX(m * L + i)
      ) u_scr (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .load_i     (lfsr_reset_i || sync_word),
          .advance_i  (data_word),
          .keystream_o(ks_word[m][i])
      );

      assign plain_word[m][i] = unmap_word[m][i] ^ ks_word[m][i];
    end
  end

  // Destripe into the chunk register -----------------------------------------------------------
  // A chunk takes one data word per phase (transmit section): two per share at half width,
  // and ML shares per word on a link with ML modules, share j on module j mod ML in turn
  // j div ML. A sync word ends a chunk, and so does an idle word unless the partner's chunks
  // are smaller than this die's (narrow mode or fewer link modules: the partner may idle
  // between two of them).
  logic [        2:0] ph_q;
  logic [        2:0] ph_last;
  logic               last_phase;
  logic               split;
  logic               rx_valid_q;
  logic [RdiBits-1:0] rx_data_q;

  assign ph_last    = ((3'd1 << fold_log) << half_width_i) - 3'd1;
  assign last_phase = (ph_q == ph_last);
  assign split      = (narrow_i != '0) || (fold_log != 2'd0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || lfsr_reset_i || sync_word || (idle_word && !split)) begin
      ph_q <= '0;
    end else if (data_word) begin
      ph_q <= last_phase ? 3'd0 : ph_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= data_word && last_phase;
    end
  end

  // The trained width, upper halves and module fold, registered for the destripe's byte
  // selects and enables of the whole chunk (dnb_replica_reg), so that those start at a flop of
  // this unit; the phase count takes the inputs themselves. The LTSM changes them only on a
  // training state change, never while data words arrive, so the cycle of lag is never seen
  // by a chunk. Reset: the LTSM's reset values (full width, every module: fold 0).
  localparam int unsigned DstrBits = 1 + M + 2;
  logic [  0:0][DstrBits-1:0] dstr_q;
  logic                       dstr_half;
  logic [M-1:0]               dstr_upper;
  logic [  1:0]               dstr_fold;

  dnb_replica_reg #(
      .WIDTH    (DstrBits),
      .COPIES   (1),
      .RESET_VAL('0)
  ) u_dstr_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({half_width_i, half_upper_i, fold_log}),
      .q_o   (dstr_q)
  );

  assign {dstr_half, dstr_upper, dstr_fold} = dstr_q[0];

  // Byte b of share j = b div S at offset o = b mod S (S = LANES * word bytes), with ML = M >>
  // fold_log link modules: from module j mod ML; full width lane o mod LANES, word byte
  // o div LANES, phase j div ML; half width (o' = o mod S/2) lane o' mod LANES/2 (plus
  // LANES/2 for the upper half), word byte o' div (LANES/2), phase 2 (j div ML) + o div (S/2).
  for (genvar b = 0; b < RdiBytes; b++) begin : g_dstr
    localparam int unsigned J = b / ShareBytes;
    localparam int unsigned O = b % ShareBytes;
    localparam int unsigned FL = O % L;
    localparam int unsigned FK = O / L;
    localparam int unsigned HQ = O / (ShareBytes / 2);
    localparam int unsigned HO = O % (ShareBytes / 2);
    localparam int unsigned HLn = HO % HL;
    localparam int unsigned HLu = HLn + HL;
    localparam int unsigned HK = HO / HL;
    logic [FoldOpts-1:0] load_f;
    logic [FoldOpts-1:0][7:0] src_f;

    for (genvar f = 0; f < FoldOpts; f++) begin : g_fold
      localparam int unsigned ML = M >> f;
      localparam int unsigned SM = J % ML;
      localparam logic [2:0] FullPh = 3'(J / ML);
      localparam logic [2:0] HalfPh = 3'(2 * (J / ML) + HQ);
      assign load_f[f] = (32'(dstr_fold) == f) && (ph_q == (dstr_half ? HalfPh : FullPh));
      always_comb begin
        if (!dstr_half) begin
          src_f[f] = plain_word[SM][FL][8*FK+:8];
        end else if (dstr_upper[SM]) begin
          src_f[f] = plain_word[SM][HLu][8*HK+:8];
        end else begin
          src_f[f] = plain_word[SM][HLn][8*HK+:8];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned f = 0; f < FoldOpts; f++) begin
        if (data_word && load_f[f]) begin
          rx_data_q[8*b+:8] <= src_f[f];
        end
      end
    end
  end

  assign rx_valid_o = rx_valid_q;
  assign rx_data_o  = rx_data_q;

endmodule
