// dnb_phy_lane_map: spare-lane remap and half-width degrade as one shift level of up to SPARES
// lanes with registered one-hot selects (logical PHY section, lane map).
//
// Map: the active logical lanes are 0..LANES-1 (full width) or the half selected by
//   half_upper_i (LANES/2 lanes from base 0 or LANES/2) at half width. Active logical lane i of
//   module m uses link lane map(i), the (i-base)-th link lane at or above base whose
//   fail_mask_i bit is clear, if map(i) - i <= SPARES (the LTSM picks width and halves so that it
//   is); otherwise the lane is left unmapped. FORWARD = 1 (receive unmap): logical lane i takes
//   link lane i+j; FORWARD = 0 (transmit map): link lane k takes logical lane k-j; j is the
//   one-hot select of the row. Rows that take no lane give zero words.
// Selects: a walker visits one link lane per cycle (all modules in parallel) with a running
//   logical lane count and sets the select of the row the lane uses. It restarts when the
//   mask, width or half differs from its snapshot; busy_o is high for the PHY_LANES cycles of a
//   walk. used_o: the link lanes taken (the lanes the receiver's deskew must align), and
//   used_next_o its value in the next cycle.
// Datapath: one AND-OR level of SPARES+1 inputs per lane word, combinational (no register), so
//   the latency is the same with and without repair; the selects are registers.
// Reset: synchronous for walker, snapshot, selects and used lanes.
module dnb_phy_lane_map #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG      = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter  bit                    FORWARD  = 1'b1,
    localparam int unsigned           M        = CFG.NUM_MODULES,
    localparam int unsigned           L        = CFG.LANES,
    localparam int unsigned           PL       = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned           W        = CFG.LANE_WORD_BITS,
    localparam int unsigned           InLanes  = FORWARD ? PL : L,
    localparam int unsigned           OutLanes = FORWARD ? L : PL,
    localparam int unsigned           Shifts   = CFG.SPARES + 1
) (
    // Clock and reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Lane mask, width and active half (levels, change only during training)
    input  logic [M-1:0][      PL-1:0]        fail_mask_i,
    input  logic                              half_width_i,
    input  logic [M-1:0]                      half_upper_i,
    // Select status and the link lanes the map uses (valid once busy_o is low)
    output logic                              busy_o,
    output logic [M-1:0][      PL-1:0]        used_o,
    output logic [M-1:0][      PL-1:0]        used_next_o,
    // Data: combinational
    input  logic [M-1:0][ InLanes-1:0][W-1:0] in_word_i,
    output logic [M-1:0][OutLanes-1:0][W-1:0] out_word_o
);

  localparam int unsigned IdxBits = $clog2(PL);
  localparam int unsigned CntBits = $clog2(L + 1);
  localparam int unsigned HL = L / 2;
  localparam logic [IdxBits-1:0] LastIdx = IdxBits'(PL - 1);

  if (Shifts + HL > PL) begin : g_chk_shift
    $error("dnb_phy_lane_map: SPARES + 1 + LANES/2 must not exceed PHY_LANES");
  end

  // =========================================================================================
  // Select walker
  // =========================================================================================
  logic [      M-1:0][      PL-1:0]             snap_mask_q;
  logic                                         snap_half_q;
  logic [      M-1:0]                           snap_upper_q;
  logic                                         restart;
  logic                                         busy_q;
  logic [IdxBits-1:0]                           idx_q;
  logic [      M-1:0][ CntBits-1:0]             cnt_q;
  logic [      M-1:0][ CntBits-1:0]             base;
  logic [      M-1:0][ CntBits-1:0]             base_in;
  logic [      M-1:0][ CntBits-1:0]             last_end;
  logic [      M-1:0]                           take;
  logic [      M-1:0][ IdxBits-1:0]             off;
  logic [      M-1:0][OutLanes-1:0][Shifts-1:0] sel_q;
  logic [      M-1:0][      PL-1:0]             used_q;

  // A change of the mask, width or half restarts the walk on a fresh snapshot; the snapshot,
  // not the live input, is walked, so a change in the middle of a walk cannot mix two masks.
  assign restart = (fail_mask_i != snap_mask_q) || (half_width_i != snap_half_q)
                   || (half_upper_i != snap_upper_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snap_mask_q  <= '0;
      snap_half_q  <= 1'b0;
      snap_upper_q <= '0;
    end else if (restart) begin
      snap_mask_q  <= fail_mask_i;
      snap_half_q  <= half_width_i;
      snap_upper_q <= half_upper_i;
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

  // One link lane per cycle: the next active logical lane takes it when it is good, at or
  // above the base, logical lanes remain and its offset fits the shift level.
  for (genvar m = 0; m < M; m++) begin : g_walk
    assign base[m] = (snap_half_q && snap_upper_q[m]) ? CntBits'(HL) : '0;
    assign base_in[m] = (half_width_i && half_upper_i[m]) ? CntBits'(HL) : '0;
    assign last_end[m] = snap_half_q ? (base[m] + CntBits'(HL)) : CntBits'(L);
    assign off[m] = idx_q - IdxBits'(cnt_q[m]);
    assign take[m] = busy_q && !snap_mask_q[m][idx_q] && (cnt_q[m] < last_end[m])
                     && (32'(idx_q) >= 32'(base[m])) && (32'(off[m]) < Shifts);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cnt_q[m] <= '0;
      end else if (restart) begin
        cnt_q[m] <= base_in[m];
      end else if (take[m]) begin
        cnt_q[m] <= cnt_q[m] + 1'b1;
      end
    end
  end

  // Receive: the row of logical lane cnt selects shift off; transmit: the row of link lane
  // idx selects shift off.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      sel_q  <= '0;
      used_q <= '0;
    end else begin
      for (int unsigned m = 0; m < M; m++) begin
        for (int unsigned q = 0; q < OutLanes; q++) begin
          for (int unsigned j = 0; j < Shifts; j++) begin
            if (take[m] && (32'(off[m]) == j)
                && (32'(FORWARD ? 32'(cnt_q[m]) : 32'(idx_q)) == q)) begin
              sel_q[m][q][j] <= 1'b1;
            end
          end
        end
        for (int unsigned k = 0; k < PL; k++) begin
          if (take[m] && (32'(idx_q) == k)) begin
            used_q[m][k] <= 1'b1;
          end
        end
      end
    end
  end

  // Next value of the used lanes (the receiver's deskew computes its read a cycle ahead).
  always_comb begin
    used_next_o = used_q;
    if (restart) begin
      used_next_o = '0;
    end else begin
      for (int unsigned m = 0; m < M; m++) begin
        if (take[m]) begin
          used_next_o[m][idx_q] = 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign used_o = used_q;

  // =========================================================================================
  // Data: one AND-OR level per output row. A source outside the input lanes is never selected
  // (the walker cannot route there).
  // =========================================================================================
  for (genvar m = 0; m < M; m++) begin : g_m
    for (genvar q = 0; q < OutLanes; q++) begin : g_q
      logic [Shifts-1:0][W-1:0] cand;
      for (genvar j = 0; j < Shifts; j++) begin : g_j
        localparam int Src = FORWARD ? q + j : q - j;
        if (Src >= 0 && Src < InLanes) begin : g_src
          assign cand[j] = sel_q[m][q][j] ? in_word_i[m][Src] : '0;
        end else begin : g_none
          assign cand[j] = '0;
        end
      end
      always_comb begin
        out_word_o[m][q] = '0;
        for (int unsigned j = 0; j < Shifts; j++) begin
          out_word_o[m][q] = out_word_o[m][q] | cand[j];
        end
      end
    end
  end

endmodule
