// dnb_phy_pattern_gen_chk: assertions for dnb_phy_pattern_gen, bound from dnb_phy_bind.
//
// Checks, from the formats section's training patterns: outside TXM_PATTERN every lane and
//   valid word is zero; PAT_VALID: valid lane and lanes 0 and PHY_LANES-1 8'h0F in every byte,
//   other data lanes zero;
//   PAT_LANE_ID: lane k carries id in every byte with id = 8'h80 | k, the valid
//   lane as PAT_VALID; PAT_LFSR: the valid lane all ones; PAT_DESKEW: every lane and valid word
//   of every module is all zeros or all ones, the same on all of them, with exactly one all-ones
//   word (the marker) taken per pattern run, after at least one zero word; the track lane is
//   16'hAAAA (8'hAA) whenever the mainband is on, else zero.
// Latency and handshakes: none; input-only module.
module dnb_phy_pattern_gen_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           M   = CFG.NUM_MODULES,
    localparam int unsigned           PL  = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned           W   = CFG.LANE_WORD_BITS
) (
    // Clock and reset of the checked module
    input logic                                         clk_i,
    input logic                                         rst_ni,
    // Control and outputs
    input dnb_pkg::phy_tx_mode_e                        tx_mode_i,
    input dnb_pkg::phy_pat_e                            tx_pat_i,
    input logic                                         word_i,
    input logic                  [M-1:0][PL-1:0][W-1:0] lane_o,
    input logic                  [M-1:0][ W-1:0]        vld_o,
    input logic                  [M-1:0][ W-1:0]        trk_o
);
  import dnb_pkg::*;

  localparam logic [W-1:0] VldPat = {(W / 8) {8'h0F}};
  localparam logic [W-1:0] TrkPat = {(W / 2) {2'b10}};

  function automatic logic [W-1:0] id_word(logic [7:0] k);
    logic [7:0] id;
    id = 8'h80 | k;
    return {(W / 8) {id}};
  endfunction

  logic pat_mode;
  logic deskew;
  logic all_zero;
  logic all_ones;
  logic lanes_zero;
  logic vld_pat_ok;
  logic ids_ok;
  logic trk_ok;

  assign pat_mode = (tx_mode_i == TXM_PATTERN);
  assign deskew   = pat_mode && (tx_pat_i == PAT_DESKEW);

  always_comb begin
    all_zero   = 1'b1;
    all_ones   = 1'b1;
    lanes_zero = 1'b1;
    vld_pat_ok = 1'b1;
    ids_ok     = 1'b1;
    trk_ok     = 1'b1;
    for (int unsigned m = 0; m < M; m++) begin
      if (vld_o[m] != '0) all_zero = 1'b0;
      if (vld_o[m] != '1) all_ones = 1'b0;
      if (trk_o[m] != ((tx_mode_i != TXM_OFF) ? TrkPat : '0)) trk_ok = 1'b0;
      for (int unsigned k = 0; k < PL; k++) begin
        if (lane_o[m][k] != '0) begin
          all_zero   = 1'b0;
          lanes_zero = 1'b0;
        end
        if (lane_o[m][k] != '1) all_ones = 1'b0;
        if (lane_o[m][k] != id_word(8'(k))) ids_ok = 1'b0;
        if (lane_o[m][k] != (((k == 0) || (k == PL - 1)) ? VldPat : '0)) vld_pat_ok = 1'b0;
      end
    end
  end

  // Words of the current PAT_DESKEW run: zero words before the marker, markers taken.
  int unsigned zeros_q;
  int unsigned markers_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !deskew) begin
      zeros_q   <= 0;
      markers_q <= 0;
    end else if (word_i) begin
      if (all_ones) markers_q <= markers_q + 1;
      else if (markers_q == 0) zeros_q <= zeros_q + 1;
    end
  end

  a_off_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pat_mode |-> lanes_zero && (vld_o == '0))
  else $error("dnb_phy_pattern_gen: words outside the pattern mode");

  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pat_mode && (tx_pat_i == PAT_VALID) |-> vld_pat_ok && (vld_o == {M{VldPat}}))
  else $error("dnb_phy_pattern_gen: PAT_VALID words wrong");

  a_lane_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pat_mode && (tx_pat_i == PAT_LANE_ID) |-> ids_ok && (vld_o == {M{VldPat}}))
  else $error("dnb_phy_pattern_gen: PAT_LANE_ID words wrong");

  a_lfsr_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pat_mode && (tx_pat_i == PAT_LFSR) |-> (vld_o == '1))
  else $error("dnb_phy_pattern_gen: PAT_LFSR valid lane not all ones");

  a_deskew_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deskew |-> all_zero || all_ones)
  else $error("dnb_phy_pattern_gen: PAT_DESKEW word not the same zero or marker on every lane");

  a_deskew_one_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    deskew && word_i && all_ones |-> (markers_q == 0) && (zeros_q > 0))
  else $error("dnb_phy_pattern_gen: a second marker, or a marker without a zero word before");

  a_track :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_ok)
  else $error("dnb_phy_pattern_gen: track lane word wrong");

endmodule
