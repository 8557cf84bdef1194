// dnb_phy_tx: logical PHY transmit (logical PHY section, transmit): cadence, RDI chunk accept,
// striping, per-logical-lane scrambling, lane map, reversal, training patterns, output register.
//
// Cadence: a 3-bit counter gives a word slot every cycle at MAX_RATE, every 2nd cycle one rate
//   lower, every 4th two lower, every 8th three lower; a slot loads the output register, and
//   fe_tx_word_valid_o is high in the next cycle, while the new words are on the lanes.
// Handshake: tx_ready_o in a slot of TXM_DATA once the lane map is settled; at half width every
//   second word (the low half goes out in the first slot while tx_valid_i is held, the high half
//   in the next, which is the handshake). tx_valid_i and tx_data_i hold until tx_ready_o.
//   tx_slot_o in such a slot of a chunk's first word: a chunk offered starts, and with none
//   offered the transfer slot passes empty. Both come from registers only, not from tx_valid_i.
// Datapath: stripe (constant byte maps, 3:1 byte mux for the width and chunk half), XOR with
//   the lane's keystream (a register), the lane map's shift level (one AND-OR of SPARES+1,
//   registered selects), then the output stage picks data, pattern or zero, applies reversal
//   (2:1, registered select) and registers the lanes; with vld_spare_i[m] (valid repair) the
//   last link lane of module m carries the valid word.
// Latency: a chunk accepted in slot t is on fe_tx_lane_o in the next cycle, repaired or not.
// Reset: synchronous for control (cadence, half-width phase, valid and track lanes, tx_en);
//   data-lane output registers are loaded per slot and not reset.
module dnb_phy_tx #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG     = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           M       = CFG.NUM_MODULES,
    localparam int unsigned           L       = CFG.LANES,
    localparam int unsigned           PL      = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned           W       = CFG.LANE_WORD_BITS,
    localparam int unsigned           RdiBits = 8 * dnb_cfg_pkg::rdi_bytes(CFG)
) (
    // Clock and reset
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // RDI transmit (adapter)
    input  logic                                               tx_valid_i,
    output logic                                               tx_ready_o,
    output logic                                               tx_slot_o,
    input  logic                  [RdiBits-1:0]                tx_data_i,
    // Control (LTSM, levels except lfsr_reset_i)
    input  dnb_pkg::phy_tx_mode_e                              tx_mode_i,
    input  dnb_pkg::phy_pat_e                                  tx_pat_i,
    input  logic                  [      M-1:0]                reverse_i,
    input  logic                  [      M-1:0][PL-1:0]        fail_mask_i,
    input  logic                                               half_width_i,
    input  logic                  [      M-1:0]                half_upper_i,
    input  logic                  [      M-1:0]                vld_spare_i,
    input  logic                  [        1:0]                rate_i,
    // Modules the link uses, minus one (the modules both dies have: 0 .. link_modules_i)
    input  logic                  [        1:0]                link_modules_i,
    input  logic                                               lfsr_reset_i,
    // Front end transmit
    output logic                                               fe_tx_word_valid_o,
    output logic                  [      M-1:0][PL-1:0][W-1:0] fe_tx_lane_o,
    output logic                  [      M-1:0][ W-1:0]        fe_tx_vld_lane_o,
    output logic                  [      M-1:0][ W-1:0]        fe_tx_trk_lane_o,
    output logic                  [      M-1:0]                fe_tx_en_o
);
  import dnb_pkg::*;

  localparam int unsigned HL = L / 2;
  localparam int unsigned WB = W / 8;
  localparam int unsigned RdiBytes = RdiBits / 8;
  localparam logic [1:0] MaxRate = 2'(CFG.MAX_RATE);
  // One module's share of a chunk (module-major striping): one full-width word.
  localparam int unsigned ShareBytes = L * WB;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  if (W % 8 != 0) begin : g_chk_w
    $error("dnb_phy_tx: LANE_WORD_BITS must be a multiple of 8");
  end
  if (RdiBytes != M * L * WB) begin : g_chk_rdi
    $error("dnb_phy_tx: RDI_BYTES must equal NUM_MODULES*LANES*LANE_WORD_BYTES");
  end

  // Cadence ------------------------------------------------------------------------------------
  localparam int unsigned CadBits = 3;
  logic [CadBits-1:0] cad_q;
  logic [CadBits-1:0] cad_next;
  logic [CadBits-1:0] cad_mask;
  logic               slot_q;
  logic               slot;

  // Slots every 2^(MAX_RATE - rate) cycles; a rate above MAX_RATE counts as MAX_RATE.
  always_comb begin
    cad_mask = '0;
    if (rate_i < MaxRate) begin
      unique case (MaxRate - rate_i)
        2'd1:    cad_mask = 3'b001;
        2'd2:    cad_mask = 3'b011;
        default: cad_mask = 3'b111;
      endcase
    end
  end

  assign cad_next = cad_q + 1'b1;

  // The slot flag is registered (decided from the next count), because it enables every lane
  // register of the output stage and the network.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cad_q  <= '0;
      slot_q <= 1'b1;
    end else begin
      cad_q  <= cad_next;
      slot_q <= ((cad_next & cad_mask) == '0);
    end
  end

  assign slot = slot_q;

  // Chunk accept and phase --------------------------------------------------------------------
  // A chunk takes one word per phase: two per share at half width (low half, then high half),
  // and one share after another on a link with fewer modules than this die (share j on module
  // j mod ML, in turn j div ML; ML = link modules).
  logic         data_mode;
  logic         pat_mode;
  logic         map_busy;
  logic [  2:0] ph_q;  // phase of the chunk on tx_data_i
  logic [  2:0] ph_last;  // phases per chunk minus one
  logic [  1:0] fold_log;  // log2 of the shares sent one after another on a module
  logic [M-1:0] mod_act;  // modules the link uses
  logic         send_word;
  logic         high_half;
  logic         half_pend_q;  // a part of the chunk on tx_data_i has been sent

  assign data_mode = (tx_mode_i == TXM_DATA);
  assign pat_mode  = (tx_mode_i == TXM_PATTERN);

  assign fold_log  = dnb_pkg::phy_fold_log(M, link_modules_i);

  assign ph_last   = ((3'd1 << fold_log) << half_width_i) - 3'd1;

  for (genvar m = 0; m < M; m++) begin : g_act
    assign mod_act[m] = (m <= int'(link_modules_i));
  end

  // Leaving data mode drops a part-sent chunk; the receiver's phase is realigned by
  // lfsr_reset_i on entry to LINKINIT.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !data_mode) begin
      ph_q <= '0;
    end else if (send_word) begin
      ph_q <= (ph_q == ph_last) ? 3'd0 : ph_q + 3'd1;
    end
  end

  // A chunk is taken (tx_ready_o) in the cadence cycle of its last phase; the cadence cycle of
  // its first phase is the transfer slot (tx_slot_o), in which a chunk offered starts and
  // which, with none offered, passes empty: at half width or with folded modules a chunk spans
  // several phases, and the TX gearbox waits for an empty slot before a replay-start flit.
  // Neither depends on tx_valid_i, so no path runs from the adapter's transmit logic through
  // this handshake back into the adapter.
  logic word_slot;

  assign half_pend_q = (ph_q != 3'd0);
  assign word_slot   = slot && data_mode && !map_busy;
  assign tx_ready_o  = word_slot && (ph_q == ph_last);
  assign tx_slot_o   = word_slot && !half_pend_q;
  assign send_word   = word_slot && (tx_valid_i || half_pend_q);

  // Scrambler resynchronization: the SCR_SYNC_WORDS-th data word since the last reseed carries
  // the sync valid word, and every LFSR reloads its seed after it (the receiver does the same
  // when it sees that valid word), so a misjudged valid word at the receiver desynchronizes
  // the descramblers for at most SCR_SYNC_WORDS data words.
  localparam int unsigned SyncBits = $clog2(SCR_SYNC_WORDS);
  localparam logic [W-1:0] SyncVld = W'(vld_sync_word(W));
  logic [SyncBits-1:0] sync_cnt_q;
  logic                sync_word;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || lfsr_reset_i) begin
      sync_cnt_q <= '0;
    end else if (send_word) begin
      sync_cnt_q <= sync_cnt_q + 1'b1;
    end
  end

  assign sync_word = send_word && (sync_cnt_q == '1);

  // The trained width, registered for the striping's byte selects (dnb_replica_reg), so that
  // the selects of the whole chunk start at a flop of this unit; the phase count and share
  // select (a few loads) take half_width_i itself. The LTSM changes the width only on a
  // training state change, never in data mode, so the cycle of lag is never seen by a chunk.
  logic [0:0][0:0] str_half_q;
  logic            str_half;

  dnb_replica_reg #(
      .WIDTH    (1),
      .COPIES   (1),
      .RESET_VAL(1'b0)
  ) u_str_half_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (half_width_i),
      .q_o   (str_half_q)
  );

  assign str_half  = str_half_q[0];
  assign high_half = str_half && ph_q[0];

  // Share select per module, registered with the phase it belongs to: module m sends share
  // m + ML * (phase div H), H = 2 at half width, else 1.
  logic [M-1:0][M-1:0] share_sel_q;
  logic [  2:0]        ph_next;
  logic [  2:0]        turn_next;  // share turn of the next phase: phase div H

  assign ph_next = !data_mode ? 3'd0 : (!send_word ? ph_q : ((ph_q == ph_last) ? 3'd0
                                                                                : ph_q + 3'd1));

  assign turn_next = half_width_i ? (ph_next >> 1) : ph_next;

  // log2 of the link modules (1, 2 or 4: link_modules_i is 0, 1 or 3).
  logic [1:0] ml_log;
  assign ml_log = link_modules_i[1] ? 2'd2 : {1'b0, link_modules_i[0]};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      share_sel_q <= '0;
    end else begin
      for (int unsigned m = 0; m < M; m++) begin
        for (int unsigned j = 0; j < M; j++) begin
          share_sel_q[m][j] <= (32'(j) == 32'(m) + (32'(turn_next) << ml_log));
        end
      end
    end
  end

  // Striping (module-major): byte b belongs to share j = b div S (S = LANES * word bytes), at
  // offset o = b mod S; full width: logical lane o mod LANES, word byte o div LANES; half width:
  // chunk-share half o div (S/2), then lane o' mod LANES/2, word byte o' div (LANES/2), with
  // o' = o mod S/2.
  logic [M-1:0][L-1:0][W-1:0] share_word;
  logic [M-1:0][L-1:0][W-1:0] stripe_word;
  logic [M-1:0][L-1:0][W-1:0] ks_word;
  logic [M-1:0][L-1:0][W-1:0] scr_word;

  for (genvar m = 0; m < M; m++) begin : g_str_m
    for (genvar l = 0; l < L; l++) begin : g_str_l
      // At half width both halves of the logical lanes carry the chunk half; the lane map
      // routes the active half only.
      for (genvar k = 0; k < WB; k++) begin : g_str_b
        localparam int unsigned FullByte = m * ShareBytes + k * L + l;
        localparam int unsigned HalfByte = m * ShareBytes + k * HL + (l % HL);
        always_comb begin
          if (!str_half) begin
            share_word[m][l][8*k+:8] = tx_data_i[8*FullByte+:8];
          end else if (high_half) begin
            share_word[m][l][8*k+:8] = tx_data_i[8*(HalfByte+ShareBytes/2)+:8];
          end else begin
            share_word[m][l][8*k+:8] = tx_data_i[8*HalfByte+:8];
          end
        end
      end

      // Share of this module in this phase: only shares m + ML * f can reach module m.
      always_comb begin
        stripe_word[m][l] = '0;
        for (int unsigned j = m; j < M; j++) begin
          if (share_sel_q[m][j]) begin
            stripe_word[m][l] = stripe_word[m][l] | share_word[j][l];
          end
        end
      end

      // Data scrambler of logical lane m*LANES + l: advanced once per data word sent.
      dnb_phy_scrambler #(
          .WORD_BITS (W),
          .LANE_INDEX(m * L + l)
      ) u_scr (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .load_i     (lfsr_reset_i || sync_word),
          .advance_i  (send_word),
          .keystream_o(ks_word[m][l])
      );

      assign scr_word[m][l] = stripe_word[m][l] ^ ks_word[m][l];
    end
  end

  // Lane map ---------------------------------------------------------------------------------
  // One combinational shift level between the scramblers and the output register, the same
  // with and without repair; link lanes the map does not use carry zero words.
  logic [M-1:0][PL-1:0][W-1:0] link_word;
  logic                        link_flag;
  logic [M-1:0][PL-1:0]        map_used;  // the receiver's deskew set; unused here
  logic [M-1:0][PL-1:0]        map_used_next;

  dnb_phy_lane_map #(
      .CFG    (CFG),
      .FORWARD(1'b0)
  ) u_lane_map (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fail_mask_i (fail_mask_i),
      .half_width_i(half_width_i),
      .half_upper_i(half_upper_i),
      .busy_o      (map_busy),
      .used_o      (map_used),
      .used_next_o (map_used_next),
      .in_word_i   (scr_word),
      .out_word_o  (link_word)
  );

  assign link_flag = send_word;

  logic unused_map_used;
  assign unused_map_used = ^{map_used, map_used_next};

  // Training patterns ----------------------------------------------------------------------
  logic [M-1:0][PL-1:0][W-1:0] pat_lane;
  logic [M-1:0][ W-1:0]        pat_vld;
  logic [M-1:0][ W-1:0]        pat_trk;

  dnb_phy_pattern_gen #(
      .CFG(CFG)
  ) u_pattern_gen (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tx_mode_i(tx_mode_i),
      .tx_pat_i (tx_pat_i),
      .word_i   (slot),
      .lane_o   (pat_lane),
      .vld_o    (pat_vld),
      .trk_o    (pat_trk)
  );

  // Mode select, reversal and output register --------------------------------------------------
  logic [M-1:0][PL-1:0][W-1:0] mode_word;
  logic [M-1:0][PL-1:0][W-1:0] phys_word;
  logic [M-1:0][ W-1:0]        vld_word;
  logic [M-1:0][PL-1:0][W-1:0] lane_q;
  logic [M-1:0][ W-1:0]        vld_q;
  logic [M-1:0][ W-1:0]        trk_q;
  logic [M-1:0]                en_q;
  logic                        word_valid_q;

  for (genvar m = 0; m < M; m++) begin : g_out_m
    for (genvar k = 0; k < PL; k++) begin : g_out_k
      // Valid repair: the last link lane carries the module's valid word instead of its own.
      always_comb begin
        if ((k == PL - 1) && vld_spare_i[m] && (data_mode || pat_mode)) begin
          mode_word[m][k] = vld_word[m];
        end else if (data_mode) begin
          mode_word[m][k] = link_flag ? link_word[m][k] : '0;
        end else if (pat_mode) begin
          mode_word[m][k] = pat_lane[m][k];
        end else begin
          mode_word[m][k] = '0;
        end
      end
      // Reversal is applied last: link lane PL-1-k is driven on physical lane k.
      assign phys_word[m][k] = reverse_i[m] ? mode_word[m][PL-1-k] : mode_word[m][k];
    end

    always_comb begin
      if (data_mode) begin
        if (!link_flag) begin
          vld_word[m] = '0;
        end else if (sync_word) begin
          vld_word[m] = SyncVld;
        end else begin
          vld_word[m] = '1;
        end
      end else begin
        vld_word[m] = pat_vld[m];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot) begin
      lane_q <= phys_word;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vld_q <= '0;
      trk_q <= '0;
    end else if (slot) begin
      vld_q <= vld_word;
      trk_q <= pat_trk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q         <= '0;
      word_valid_q <= 1'b0;
    end else begin
      en_q         <= {M{tx_mode_i != TXM_OFF}} & mod_act;
      word_valid_q <= slot;
    end
  end

  assign fe_tx_word_valid_o = word_valid_q;
  assign fe_tx_lane_o       = lane_q;
  assign fe_tx_vld_lane_o   = vld_q;
  assign fe_tx_trk_lane_o   = trk_q;
  assign fe_tx_en_o         = en_q;

endmodule
