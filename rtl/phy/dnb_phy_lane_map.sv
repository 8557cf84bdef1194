// dnb_phy_lane_map: spare-lane remap and half-width degrade as a staged, order-preserving shift
// network with registered one-hot selects (logical PHY section, lane map network).
//
// Map: logical lane i of module m uses link lane map(i), the i-th link lane whose fail_mask_i
//   bit is clear, for i < Lact (LANES, or LANES/2 at half width). Offsets d = k - i never
//   decrease and grow by at most the lane distance, so moving each lane by one base-4 digit of
//   d per stage, lowest digit first, never makes two lanes meet (the reverse order undoes it).
//   FORWARD = 1 (receive unmap): link lanes in, logical lanes out, lanes move down.
//   FORWARD = 0 (transmit map): logical lanes in, link lanes out, highest digit first, moving
//   up. Positions that receive no lane give zero words.
// Selects: a walker visits one link lane per cycle (all modules in parallel) with a running
//   count of good lanes and sets, per stage, the one-hot select of the position the lane passes.
//   It restarts when fail_mask_i or half_width_i differs from its snapshot; busy_o is high for
//   the PHY_LANES cycles of a walk. identity_o: no link lane below Lact failed (map(i) = i).
//   used_o: the link lanes taken by a logical lane (the lanes the receiver must align).
// Datapath: one 4:1 AND-OR level per stage; stages before the last are registered on en_i,
//   the last is combinational. in_flag_i travels with the words; flush_i clears the flags.
// Latency: Stages-1 advances of en_i from in_word_i to out_word_o.
// Reset: synchronous for walker, selects and flags; data stage registers have enables only.
module dnb_phy_lane_map #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG      = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter  bit                    FORWARD  = 1'b1,
    localparam int unsigned           M        = CFG.NUM_MODULES,
    localparam int unsigned           L        = CFG.LANES,
    localparam int unsigned           PL       = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned           W        = CFG.LANE_WORD_BITS,
    localparam int unsigned           InLanes  = FORWARD ? PL : L,
    localparam int unsigned           OutLanes = FORWARD ? L : PL,
    localparam int unsigned           MaxOff   = CFG.SPARES + CFG.LANES / 2,
    localparam int unsigned           Stages   = ($clog2(MaxOff + 1) + 1) / 2,
    localparam int unsigned           Radix    = 4
) (
    // Clock and reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Lane mask and width (levels, change only during training)
    input  logic [M-1:0][      PL-1:0]        fail_mask_i,
    input  logic                              half_width_i,
    // Select status
    output logic                              busy_o,
    output logic                              identity_o,
    // Link lanes the map uses (valid once busy_o is low)
    output logic [M-1:0][      PL-1:0]        used_o,
    // Data network: words advance on en_i
    input  logic                              en_i,
    input  logic                              flush_i,
    input  logic [M-1:0][ InLanes-1:0][W-1:0] in_word_i,
    input  logic                              in_flag_i,
    output logic [M-1:0][OutLanes-1:0][W-1:0] out_word_o,
    output logic                              out_flag_o
);

  localparam int unsigned IdxBits = $clog2(PL);
  localparam int unsigned CntBits = $clog2(L + 1);
  localparam int unsigned DigitBits = 2 * Stages;
  localparam logic [IdxBits-1:0] LastIdx = IdxBits'(PL - 1);
  localparam logic [CntBits-1:0] LactFull = CntBits'(L);
  localparam logic [CntBits-1:0] LactHalf = CntBits'(L / 2);

  if (Stages < 2) begin : g_chk_stages
    $error("dnb_phy_lane_map: SPARES + LANES/2 must need at least two base-4 digits");
  end
  if (MaxOff >= PL) begin : g_chk_off
    $error("dnb_phy_lane_map: SPARES + LANES/2 must be below PHY_LANES");
  end

  typedef logic [M-1:0][PL-1:0][Radix-1:0] stage_sel_t;
  typedef int unsigned stage_of_t[Stages];

  // Network stage that handles digit s of the offset.
  function automatic stage_of_t stage_of();
    stage_of_t r;
    for (int unsigned s = 0; s < Stages; s++) begin
      r[s] = FORWARD ? s : Stages - 1 - s;
    end
    return r;
  endfunction

  localparam stage_of_t StageOf = stage_of();
  typedef logic [M-1:0][PL-1:0][W-1:0] stage_word_t;

  // =========================================================================================
  // Select walker
  // =========================================================================================
  logic       [      M-1:0][      PL-1:0]              snap_mask_q;
  logic                                                snap_half_q;
  logic                                                restart;
  logic                                                busy_q;
  logic                                                ident_q;
  logic       [IdxBits-1:0]                            idx_q;
  logic       [      M-1:0][ CntBits-1:0]              cnt_q;
  logic       [CntBits-1:0]                            lact;
  logic       [      M-1:0]                            take;
  logic       [      M-1:0]                            low_fail;
  logic       [      M-1:0][ IdxBits-1:0]              off;
  logic       [      M-1:0][    Stages:0][IdxBits-1:0] pos;
  logic       [      M-1:0][  Stages-1:0][        1:0] digit;
  stage_sel_t [ Stages-2:0]                            sel_mid_q;
  logic       [      M-1:0][OutLanes-1:0][  Radix-1:0] sel_last_q;

  // A change of the mask or width restarts the walk on a fresh snapshot; the snapshot, not the
  // live input, is walked, so a change in the middle of a walk cannot mix two masks.
  assign restart = (fail_mask_i != snap_mask_q) || (half_width_i != snap_half_q);
  assign lact    = snap_half_q ? LactHalf : LactFull;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snap_mask_q <= '0;
      snap_half_q <= 1'b0;
    end else if (restart) begin
      snap_mask_q <= fail_mask_i;
      snap_half_q <= half_width_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      busy_q <= 1'b1;
    end else if (busy_q && (idx_q == LastIdx)) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      idx_q <= '0;
    end else if (busy_q && (idx_q != LastIdx)) begin
      idx_q <= idx_q + 1'b1;
    end
  end

  // One link lane per cycle: it is taken by the next logical lane when it is good, logical
  // lanes remain and its offset fits the network. Its position before stage s (lowest digit
  // first) is pos[s]: the lane index minus the digits of the offset below s.
  for (genvar m = 0; m < M; m++) begin : g_walk
    assign off[m] = idx_q - IdxBits'(cnt_q[m]);
    assign take[m] = busy_q && !snap_mask_q[m][idx_q] && (cnt_q[m] < lact)
                     && (32'(off[m]) <= MaxOff);
    assign low_fail[m] = busy_q && snap_mask_q[m][idx_q] && (32'(idx_q) < 32'(lact));

    always_comb begin
      logic [DigitBits-1:0] off_d;
      off_d = DigitBits'(off[m]);
      pos[m][0] = idx_q;
      for (int unsigned s = 0; s < Stages; s++) begin
        digit[m][s] = off_d[2*s+:2];
        pos[m][s+1] = pos[m][s] - IdxBits'(32'(digit[m][s]) << (2 * s));
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || restart) begin
        cnt_q[m] <= '0;
      end else if (take[m]) begin
        cnt_q[m] <= cnt_q[m] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      ident_q <= 1'b1;
    end else if (|low_fail) begin
      ident_q <= 1'b0;
    end
  end

  // Selects are stored per network stage t (stage t handles digit t on receive and digit
  // Stages-1-t on transmit). Receive: the stage of digit s selects, at the position the lane
  // leaves to (pos[s+1]), the input digit that brings it there. Transmit: that stage runs the
  // other way, so it selects at the position the lane comes from going forward (pos[s]).
  // The last stage has only OutLanes rows.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      sel_mid_q  <= '0;
      sel_last_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Stages; s++) begin
        for (int unsigned m = 0; m < M; m++) begin
          for (int unsigned q = 0; q < PL; q++) begin
            if (take[m] && (32'(FORWARD ? pos[m][s+1] : pos[m][s]) == q)) begin
              if (StageOf[s] < Stages - 1) begin
                sel_mid_q[StageOf[s]][m][q][digit[m][s]] <= 1'b1;
              end else if (q < OutLanes) begin
                sel_last_q[m][q][digit[m][s]] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // Lanes taken by a logical lane: the lanes the receiver's deskew must align.
  logic [M-1:0][PL-1:0] used_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      used_q <= '0;
    end else begin
      for (int unsigned m = 0; m < M; m++) begin
        if (take[m]) begin
          used_q[m][idx_q] <= 1'b1;
        end
      end
    end
  end

  assign used_o     = used_q;
  assign busy_o     = busy_q;
  assign identity_o = ident_q;

  // =========================================================================================
  // Data network: stage t handles digit t (receive) or Stages-1-t (transmit). Stages before
  // the last are registered on en_i; the last drives out_word_o.
  // =========================================================================================
  stage_word_t [Stages-1:0] st_in;
  stage_word_t [Stages-2:0] mid_out;
  stage_word_t [Stages-2:0] st_q;
  logic        [Stages-1:0] flag_q;

  for (genvar m = 0; m < M; m++) begin : g_in_m
    for (genvar q = 0; q < PL; q++) begin : g_in_q
      if (q < InLanes) begin : g_in
        assign st_in[0][m][q] = in_word_i[m][q];
      end else begin : g_zero
        assign st_in[0][m][q] = '0;
      end
    end
  end

  for (genvar t = 0; t < Stages; t++) begin : g_stage
    localparam int unsigned S = FORWARD ? t : Stages - 1 - t;
    localparam int unsigned Dist = 1 << (2 * S);
    localparam bit Last = (t == Stages - 1);
    localparam int unsigned Rows = Last ? OutLanes : PL;

    for (genvar m = 0; m < M; m++) begin : g_m
      for (genvar q = 0; q < Rows; q++) begin : g_q
        logic [Radix-1:0]        sel;
        logic [Radix-1:0][W-1:0] cand;
        logic [    W-1:0]        word;

        if (Last) begin : g_sel_last
          assign sel = sel_last_q[m][q];
        end else begin : g_sel_mid
          assign sel = sel_mid_q[t][m][q];
        end

        // A source outside the lanes is never selected (the walker cannot route there); its
        // select bit stays zero and gates a zero word.
        for (genvar j = 0; j < Radix; j++) begin : g_j
          localparam int Src = FORWARD ? q + j * Dist : q - j * Dist;
          if (Src >= 0 && Src < PL) begin : g_src
            assign cand[j] = sel[j] ? st_in[t][m][Src] : '0;
          end else begin : g_none
            assign cand[j] = {W{sel[j]}} & {W{1'b0}};
          end
        end
        assign word = cand[0] | cand[1] | cand[2] | cand[3];

        if (Last) begin : g_out
          assign out_word_o[m][q] = word;
        end else begin : g_mid
          assign mid_out[t][m][q] = word;
        end
      end
    end

    if (!Last) begin : g_reg
      always_ff @(posedge clk_i) begin
        if (en_i) begin
          st_q[t] <= mid_out[t];
        end
      end
      assign st_in[t+1] = st_q[t];
    end
  end

  // Flags follow the registered stages; flush_i drops words in flight (mode changes).
  assign flag_q[0] = in_flag_i;
  for (genvar t = 1; t < Stages; t++) begin : g_flag
    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        flag_q[t] <= 1'b0;
      end else if (en_i) begin
        flag_q[t] <= flag_q[t-1];
      end
    end
  end

  assign out_flag_o = flag_q[Stages-1];

endmodule
