// dnb_phy_rx: logical PHY receive (logical PHY section, receive): deskew FIFOs, pattern compare
// on link lanes, unmap, descramble, destripe and rx_valid.
//
// Datapath: the deskew FIFO heads (combinational from the FIFO arrays) go in one stage through
//   the lane map's shift level (one AND-OR of SPARES+1, registered selects), the XOR with the
//   lane's descrambler keystream (a register) and the constant destripe byte map (3:1 per byte
//   for the width and active half) into the chunk register rx_data_o, repaired or not.
// A word is a data word when the deskew FIFOs are aligned, a lock-step read happens, every
//   module's valid lane carries a data word (majority of ones), data_mode_i is set and the lane
//   map is settled. Each data word advances every descrambler. At full width each data word is
//   one chunk; at half width the first word fills the chunk's low half and the second its high
//   half and raises rx_valid_o. lfsr_reset_i reseeds the descramblers and the half-width phase.
// Deskew: only the lanes the unmap uses take part; lanes that miss the alignment deadline or
//   overflow are mapped out and marked in cmp_err_mask_o during the PAT_LFSR compare.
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
    input  dnb_pkg::phy_pat_e                              rx_pat_i,
    input  logic                                           cmp_start_i,
    input  logic                                           deskew_start_i,
    input  logic              [      M-1:0][PL-1:0]        fail_mask_i,
    input  logic                                           half_width_i,
    input  logic              [      M-1:0]                half_upper_i,
    input  logic              [      M-1:0]                vld_spare_i,
    input  logic                                           lfsr_reset_i,
    input  logic              [        7:0]                err_max_i,
    input  logic              [        7:0]                lane_sel_i,
    input  logic              [       15:0]                pattern_words_i,
    // Every forwarded clock and the PLL locked (synchronized), for the health monitor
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
  localparam int unsigned HalfBytes = RdiBytes / 2;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  if (RdiBytes != M * L * WB) begin : g_chk_rdi
    $error("dnb_phy_rx: RDI_BYTES must equal NUM_MODULES*LANES*LANE_WORD_BYTES");
  end

  // Deskew FIFOs -------------------------------------------------------------------------------
  logic [M-1:0][PL-1:0][W-1:0] head_lane;
  logic [M-1:0][ W-1:0]        head_vld;
  logic [M-1:0]                head_data;
  logic [M-1:0]                rd;
  logic                        aligned;
  logic [M-1:0][PL-1:0]        map_used;
  logic [M-1:0][PL-1:0]        map_used_next;
  logic [M-1:0][PL-1:0]        ds_err_mask;
  logic [M-1:0][PL-1:0]        pat_err_mask;
  logic [M-1:0]                frm_err;

  dnb_phy_deskew #(
      .CFG(CFG)
  ) u_deskew (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rx_word_valid_i(fe_rx_word_valid_i),
      .rx_lane_i      (fe_rx_lane_i),
      .rx_vld_lane_i  (fe_rx_vld_lane_i),
      .vld_spare_i    (vld_spare_i),
      .deskew_start_i (deskew_start_i),
      .used_i         (map_used),
      .used_next_i    (map_used_next),
      .data_mode_i    (data_mode_i),
      .lock_ok_i      (lock_ok_i),
      .head_lane_o    (head_lane),
      .head_vld_o     (head_vld),
      .head_data_o    (head_data),
      .rd_o           (rd),
      .aligned_o      (aligned),
      .deskew_done_o  (deskew_done_o),
      .deskew_fail_o  (deskew_fail_o),
      .err_mask_o     (ds_err_mask),
      .health_evt_o   (health_evt_o)
  );

  // Pattern compare on link lanes ------------------------------------------------------------
  dnb_phy_pattern_cmp #(
      .CFG(CFG)
  ) u_pattern_cmp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_i          (rd),
      .lane_i        (head_lane),
      .vld_i         (head_vld),
      .data_i        (head_data),
      .rx_pat_i      (rx_pat_i),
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

  assign lfsr_err_mask  = (pat_err_mask & map_used) | ds_err_mask;
  assign cmp_err_mask_o = (rx_pat_i == dnb_pkg::PAT_LFSR) ? lfsr_err_mask : pat_err_mask;

  // Unmap ------------------------------------------------------------------------------------
  // One combinational shift level between the deskew FIFO heads and the descramblers, the same
  // with and without repair.
  logic                       map_busy;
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
      .in_word_i   (head_lane),
      .out_word_o  (unmap_word)
  );

  assign head_word = aligned && rd[0] && (&head_data) && data_mode_i && !map_busy;
  assign data_word = head_word;

  // Resynchronization points: a data word with the sync valid word on module 0 (exact match)
  // reloads every descrambler after it and ends a half-width pair; an idle word (aligned read
  // without the data flag) also ends a pair, since the transmitter never splits one.
  localparam logic [W-1:0] SyncVld = W'(dnb_pkg::vld_sync_word(W));
  logic sync_word;
  logic idle_word;

  assign sync_word = data_word && (head_vld[0] == SyncVld);
  assign idle_word = aligned && rd[0] && !(&head_data) && data_mode_i && !map_busy;

  // Valid framing error of a module (lane error counters): in data mode, an aligned read whose
  // valid word is neither all zeros, nor all ones, nor the sync valid word.
  for (genvar m = 0; m < M; m++) begin : g_frm_err
    assign frm_err[m] = aligned && rd[m] && data_mode_i && !map_busy &&
                        !((head_vld[m] == '0) || (head_vld[m] == '1) || (head_vld[m] == SyncVld));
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
  logic               half_q;
  logic               rx_valid_q;
  logic [RdiBits-1:0] rx_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || lfsr_reset_i || !half_width_i || sync_word || idle_word) begin
      half_q <= 1'b0;
    end else if (data_word) begin
      half_q <= !half_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= data_word && (!half_width_i || half_q);
    end
  end

  // Byte b: full width from module b mod M, lane (b div M) mod LANES, word byte b div (M*LANES);
  // at half width byte b of either chunk half from lane (b' div M) mod LANES/2, word byte
  // b' div (M*LANES/2), with b' = b mod RDI_BYTES/2.
  for (genvar b = 0; b < RdiBytes; b++) begin : g_dstr
    localparam int unsigned FM = b % M;
    localparam int unsigned FL = (b / M) % L;
    localparam int unsigned FK = b / (M * L);
    localparam int unsigned HB = b % HalfBytes;
    localparam int unsigned HM = HB % M;
    localparam int unsigned HLn = (HB / M) % HL;
    localparam int unsigned HLu = HLn + HL;
    localparam int unsigned HK = HB / (M * HL);
    localparam bit InHigh = (b >= HalfBytes);
    logic load;

    assign load = data_word && (!half_width_i || (half_q == InHigh));

    always_ff @(posedge clk_i) begin
      if (load) begin
        if (!half_width_i) begin
          rx_data_q[8*b+:8] <= plain_word[FM][FL][8*FK+:8];
        end else if (half_upper_i[HM]) begin
          rx_data_q[8*b+:8] <= plain_word[HM][HLu][8*HK+:8];
        end else begin
          rx_data_q[8*b+:8] <= plain_word[HM][HLn][8*HK+:8];
        end
      end
    end
  end

  assign rx_valid_o = rx_valid_q;
  assign rx_data_o  = rx_data_q;

endmodule
