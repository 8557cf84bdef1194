// dnb_ltsm_lanes: failed-lane masks of the LTSM and the width and repair decisions made from
// them, link clock.
//
// Function: keeps, per module and indexed by link lane, the lanes the local receiver found
//   failed (rx_fail) and the lanes the partner's receiver reported (tx_fail), plus the results
//   of the current lane check: the local and partner findings of MB_REPAIRMB, and of
//   MT_DATATRAIN. The logical PHY takes one mask per direction (rx_fail for its receiver,
//   tx_fail for its transmitter); the repair and width decisions use the union of the two,
//   which both dies know after the exchange, so both take the same branch. The candidate mask
//   of the next decision (the MB_REPAIRMB findings, or the union plus the DATATRAIN findings)
//   is registered, its failed lanes are counted per module and window in two registered
//   stages, and compared with SPARES: full width needs at most SPARES failed lanes in the
//   module, half width at most SPARES in the lower half window [0, LANES/2 + SPARES) or else the
//   upper one [LANES/2, PHY_LANES) (half_upper_o).
// Latency: full_ok_o and half_ok_o follow a mask change 3 cycles later (candidate, group
//   count and sum registers); the LTSM takes its branch 3 cycles after the last mask load of
//   a substate (its exit delay).
// Handshakes: none; loads are one-cycle strobes from the LTSM.
module dnb_ltsm_lanes #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned M = CFG.NUM_MODULES,
    localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG)
) (
    // Link clock and reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Clear every mask (RESET)
    input  logic                  clear_i,
    // MB_REPAIRMB: local receiver's findings, partner's report for one module
    input  logic                  rm_local_load_i,
    input  logic                  rm_part_load_i,
    // MT_DATATRAIN: clear on entry, local findings, partner's report for one module
    input  logic                  dt_clear_i,
    input  logic                  dt_local_load_i,
    input  logic                  dt_part_load_i,
    // Local receiver's compare result (all modules) and a partner report (one module)
    input  logic [ M-1:0][PL-1:0] cmp_err_mask_i,
    // Valid repair per module: the last link lane carries the valid lane (receive, transmit)
    input  logic [ M-1:0]         rx_vld_spare_i,
    input  logic [ M-1:0]         tx_vld_spare_i,
    input  logic [   1:0]         part_mod_i,
    input  logic [PL-1:0]         part_mask_i,
    // Apply the findings: MB_REPAIRMB replaces the masks, MT_REPAIR adds to them
    input  logic                  apply_rm_i,
    input  logic                  apply_dt_i,
    // Candidate for the decision: 1 = MB_REPAIRMB findings, 0 = applied mask plus DATATRAIN
    input  logic                  cand_rm_i,
    // Local finding of one module, for a response
    input  logic [   1:0]         rsp_mod_i,
    input  logic                  rsp_dt_i,
    output logic [PL-1:0]         rsp_mask_o,
    // Applied masks
    output logic [ M-1:0][PL-1:0] rx_fail_o,
    output logic [ M-1:0][PL-1:0] tx_fail_o,
    // DATATRAIN results: no new failed lane on the local / partner receiver
    output logic                  local_good_o,
    output logic                  part_good_o,
    // Candidate decisions: every module at most SPARES failed (full width) / at most SPARES
    // failed in one half window (half width), and per module the half to use
    output logic                  full_ok_o,
    output logic                  half_ok_o,
    output logic [ M-1:0]         half_upper_o
);

  localparam int unsigned CntBits = $clog2(PL + 1);
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned Groups = (PL + GroupLanes - 1) / GroupLanes;
  localparam int unsigned GrpBits = $clog2(GroupLanes + 1);
  localparam int unsigned FullMax = CFG.SPARES;
  localparam int unsigned HiBase = CFG.LANES / 2;
  localparam int unsigned LoEnd = CFG.LANES / 2 + CFG.SPARES;

  typedef logic [M-1:0][PL-1:0] mask_t;

  mask_t rx_fail_q;
  mask_t tx_fail_q;
  mask_t rm_local_q;
  mask_t rm_part_q;
  mask_t rm_local_eff;  // MB_REPAIRMB findings with the lanes taken by valid repair
  mask_t rm_part_eff;
  mask_t dt_local_q;
  mask_t dt_part_q;
  mask_t applied;
  mask_t cand;
  mask_t cand_q;
  logic [M-1:0][2:0][Groups-1:0][GrpBits-1:0] grp_cnt;
  logic [M-1:0][2:0][Groups-1:0][GrpBits-1:0] grp_cnt_q;
  logic [M-1:0][2:0][CntBits-1:0] fail_cnt;
  logic [M-1:0][2:0][CntBits-1:0] fail_cnt_q;
  logic [M-1:0] full_ok;
  logic [M-1:0] lo_ok;
  logic [M-1:0] hi_ok;
  logic [M-1:0] half_ok;

  // ---------------------------------------------------------------------------------------
  // Mask registers (control state: they select the lane map)
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      rm_local_q <= '0;
      dt_local_q <= '0;
    end else begin
      if (rm_local_load_i) begin
        rm_local_q <= cmp_err_mask_i;
      end
      if (dt_clear_i) begin
        dt_local_q <= '0;
      end else if (dt_local_load_i) begin
        dt_local_q <= cmp_err_mask_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      rm_part_q <= '0;
      dt_part_q <= '0;
    end else begin
      for (int m = 0; m < int'(M); m++) begin
        if (rm_part_load_i && (int'(part_mod_i) == m)) begin
          rm_part_q[m] <= part_mask_i;
        end
        if (dt_clear_i) begin
          dt_part_q[m] <= '0;
        end else if (dt_part_load_i && (int'(part_mod_i) == m)) begin
          dt_part_q[m] <= part_mask_i;
        end
      end
    end
  end

  // The last link lane of a module with valid repair carries the valid lane: failed for data.
  always_comb begin
    rm_local_eff = rm_local_q;
    rm_part_eff  = rm_part_q;
    for (int m = 0; m < int'(M); m++) begin
      if (rx_vld_spare_i[m]) rm_local_eff[m][PL-1] = 1'b1;
      if (tx_vld_spare_i[m]) rm_part_eff[m][PL-1] = 1'b1;
    end
  end

  // Per direction: the local receiver's findings go to rx_fail, the partner's to tx_fail.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      rx_fail_q <= '0;
      tx_fail_q <= '0;
    end else if (apply_rm_i) begin
      rx_fail_q <= rm_local_eff;
      tx_fail_q <= rm_part_eff;
    end else if (apply_dt_i) begin
      rx_fail_q <= rx_fail_q | dt_local_q;
      tx_fail_q <= tx_fail_q | dt_part_q;
    end
  end

  assign applied = rx_fail_q | tx_fail_q;
  assign rx_fail_o = rx_fail_q;
  assign tx_fail_o = tx_fail_q;

  // ---------------------------------------------------------------------------------------
  // DATATRAIN results: a lane already masked takes no part.
  // ---------------------------------------------------------------------------------------
  assign local_good_o = ((dt_local_q & ~applied) == '0);
  assign part_good_o = ((dt_part_q & ~applied) == '0);

  // ---------------------------------------------------------------------------------------
  // Decision pipeline: candidate register, count register, compare.
  // ---------------------------------------------------------------------------------------
  assign cand = cand_rm_i ? (rm_local_eff | rm_part_eff) : (applied | dt_local_q | dt_part_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else begin
      cand_q <= cand;
    end
  end

  // Three windows per module: every lane (full width), the lower half window [0, LANES/2 +
  // SPARES) and the upper half window [LANES/2, PHY_LANES) (half width on either half).
  // Stage 1: failed lanes per group of GroupLanes lanes and window; stage 2: sum of the groups.
  // Each stage is a short adder tree, so the 68-lane count never sits in one cycle.
  always_comb begin : p_group_count
    for (int m = 0; m < int'(M); m++) begin
      for (int w = 0; w < 3; w++) begin
        for (int g = 0; g < int'(Groups); g++) begin
          grp_cnt[m][w][g] = '0;
          for (int l = g * int'(GroupLanes); l < (g + 1) * int'(GroupLanes); l++) begin
            if ((l < int'(PL)) && ((w == 0) || ((w == 1) && (l < int'(LoEnd)))
                                   || ((w == 2) && (l >= int'(HiBase))))) begin
              grp_cnt[m][w][g] = grp_cnt[m][w][g] + GrpBits'(cand_q[m][l]);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grp_cnt_q <= '0;
    end else begin
      grp_cnt_q <= grp_cnt;
    end
  end

  always_comb begin : p_count
    for (int m = 0; m < int'(M); m++) begin
      for (int w = 0; w < 3; w++) begin
        fail_cnt[m][w] = '0;
        for (int g = 0; g < int'(Groups); g++) begin
          fail_cnt[m][w] = fail_cnt[m][w] + CntBits'(grp_cnt_q[m][w][g]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fail_cnt_q <= '0;
    end else begin
      fail_cnt_q <= fail_cnt;
    end
  end

  // Full width: at most SPARES failed lanes in the module; half width: at most SPARES in one
  // half window, the lower preferred (the shift level of the lane map reaches SPARES lanes).
  for (genvar m = 0; m < M; m++) begin : g_ok
    assign full_ok[m] = (32'(fail_cnt_q[m][0]) <= FullMax);
    assign lo_ok[m] = (32'(fail_cnt_q[m][1]) <= FullMax);
    assign hi_ok[m] = (32'(fail_cnt_q[m][2]) <= FullMax);
    assign half_ok[m] = lo_ok[m] || hi_ok[m];
    assign half_upper_o[m] = !lo_ok[m];
  end

  assign full_ok_o = &full_ok;
  assign half_ok_o = &half_ok;

  // ---------------------------------------------------------------------------------------
  // Response data: the local finding of one module.
  // ---------------------------------------------------------------------------------------
  always_comb begin : p_rsp_mask
    rsp_mask_o = '0;
    for (int m = 0; m < int'(M); m++) begin
      if (int'(rsp_mod_i) == m) begin
        rsp_mask_o = rsp_dt_i ? dt_local_q[m] : rm_local_q[m];
      end
    end
  end

endmodule
