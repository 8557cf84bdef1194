// dnb_phy_pattern_gen: training pattern words per link lane, valid lane and track lane (formats
// section, training patterns).
//
// Function: for tx_mode_i = TXM_PATTERN, lane_o/vld_o carry tx_pat_i:
//   PAT_VALID: valid lane and link lanes 0 and PHY_LANES-1 (the spare copy of valid repair)
//     8'h0F in every byte, other data lanes zero.
//   PAT_LANE_ID: link lane k sends id = 8'h80 | k in every byte (never zero nor all ones);
//     valid lane as PAT_VALID; link lane = TX physical index while reversal is off.
//   PAT_LFSR: link lane k of module m sends the LFSR output seeded for lane m*PHY_LANES + k
//     (one LFSR per link lane, advanced per word sent, held at its seed whenever the pattern is
//     not PAT_LFSR); valid lane all ones.
//   PAT_DESKEW: DESKEW_LEAD zero words, then one all-ones marker on every lane and the valid
//     lanes in the same word, then zero words until the pattern changes.
//   PAT_NONE or another mode: zero.
//   trk_o is the track pattern (alternating ones and zeros, 16'hAAAA at W = 16) whenever the
//   mainband is on (tx_mode_i != TXM_OFF), else zero.
// Latency: outputs are combinational from registered state; word_i (a word is taken this
//   cycle) advances the state for the next word.
// Reset: synchronous; LFSRs to their seeds, the marker counter to zero.
module dnb_phy_pattern_gen #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned M = CFG.NUM_MODULES,
    localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned W = CFG.LANE_WORD_BITS
) (
    // Clock and reset
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Control from the LTSM, and the cadence
    input  dnb_pkg::phy_tx_mode_e                        tx_mode_i,
    input  dnb_pkg::phy_pat_e                            tx_pat_i,
    input  logic                                         word_i,
    // Pattern words per link lane, valid lane and track lane
    output logic                  [M-1:0][PL-1:0][W-1:0] lane_o,
    output logic                  [M-1:0][ W-1:0]        vld_o,
    output logic                  [M-1:0][ W-1:0]        trk_o
);
  import dnb_pkg::*;

  if (!(W inside {8, 16, 32})) begin : g_chk_w
    $error("dnb_phy_pattern_gen: LANE_WORD_BITS must be 8, 16 or 32");
  end

  // Zero words sent before the deskew marker, so that the receivers' marker search starts on a
  // clean zero stream whatever the lanes carried before.
  localparam int unsigned DeskewLead = 4;
  localparam int unsigned LeadBits = $clog2(DeskewLead + 2);
  localparam logic [LeadBits-1:0] LeadCount = LeadBits'(DeskewLead);
  localparam logic [W-1:0] ValidWord = {(W / 8) {8'h0F}};
  localparam logic [W-1:0] TrackWord = {(W / 2) {2'b10}};

  logic                               pat_mode;
  logic                               lfsr_on;
  logic                               deskew_on;
  logic [LeadBits-1:0]                lead_q;
  logic                               marker;
  logic [       M-1:0][PL-1:0][W-1:0] lfsr_word;

  assign pat_mode  = (tx_mode_i == TXM_PATTERN);
  assign lfsr_on   = pat_mode && (tx_pat_i == PAT_LFSR);
  assign deskew_on = pat_mode && (tx_pat_i == PAT_DESKEW);
  assign marker    = deskew_on && (lead_q == LeadCount);

  // Words sent since PAT_DESKEW began, saturating one past the marker.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !deskew_on) begin
      lead_q <= '0;
    end else if (word_i && (lead_q != LeadCount + 1'b1)) begin
      lead_q <= lead_q + 1'b1;
    end
  end

  for (genvar m = 0; m < M; m++) begin : g_mod
    for (genvar k = 0; k < PL; k++) begin : g_lane
      localparam logic [7:0] LaneId = 8'h80 | 8'(k);
      logic [W-1:0] id_word;

      assign id_word = {(W / 8) {LaneId}};

      dnb_phy_scrambler #(
          .WORD_BITS (W),
          .LANE_INDEX(m * PL + k)
      ) u_lfsr (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .load_i     (!lfsr_on),
          .advance_i  (lfsr_on && word_i),
          .keystream_o(lfsr_word[m][k])
      );

      always_comb begin
        lane_o[m][k] = '0;
        if (pat_mode) begin
          case (tx_pat_i)
            PAT_VALID:   lane_o[m][k] = ((k == 0) || (k == PL - 1)) ? ValidWord : '0;
            PAT_LANE_ID: lane_o[m][k] = id_word;
            PAT_LFSR:    lane_o[m][k] = lfsr_word[m][k];
            PAT_DESKEW:  lane_o[m][k] = marker ? '1 : '0;
            default:     lane_o[m][k] = '0;
          endcase
        end
      end
    end

    always_comb begin
      vld_o[m] = '0;
      if (pat_mode) begin
        case (tx_pat_i)
          PAT_VALID:   vld_o[m] = ValidWord;
          PAT_LANE_ID: vld_o[m] = ValidWord;
          PAT_LFSR:    vld_o[m] = '1;
          PAT_DESKEW:  vld_o[m] = marker ? '1 : '0;
          default:     vld_o[m] = '0;
        endcase
      end
    end

    assign trk_o[m] = (tx_mode_i != TXM_OFF) ? TrackWord : '0;
  end

endmodule
