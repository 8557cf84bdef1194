// dnb_phy_lane_map_chk: assertions for dnb_phy_lane_map, bound from dnb_phy_bind.
//
// Checks, whenever the selects are settled (busy low):
//   - every select of every stage and position is one-hot or zero, and no source position
//     feeds two positions of a stage;
//   - the network is the map of the specification: lane labels pushed through the selects
//     (an independent walk of the snapshot mask: logical lane i is the i-th good link lane)
//     land where map(i) says, every other output is empty, so the map is a permutation of the
//     good link lanes onto logical lanes 0..Lact-1;
//   - identity_o is high exactly when no link lane below Lact is failed.
//   And at all times: the flag pipeline is empty after flush_i.
// Latency and handshakes: none; input-only module.
module dnb_phy_lane_map_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG      = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter  bit                    FORWARD  = 1'b1,
    localparam int unsigned           M        = CFG.NUM_MODULES,
    localparam int unsigned           L        = CFG.LANES,
    localparam int unsigned           PL       = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned           OutLanes = FORWARD ? L : PL,
    localparam int unsigned           MaxOff   = CFG.SPARES + CFG.LANES / 2,
    localparam int unsigned           Stages   = ($clog2(MaxOff + 1) + 1) / 2,
    localparam int unsigned           Radix    = 4
) (
    // Clock and reset of the checked module
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    // Walker state and selects
    input logic                                                  busy_q,
    input logic                                                  ident_q,
    input logic [     M-1:0][      PL-1:0]                       snap_mask_q,
    input logic                                                  snap_half_q,
    input logic [Stages-2:0][       M-1:0][   PL-1:0][Radix-1:0] sel_mid_q,
    input logic [     M-1:0][OutLanes-1:0][Radix-1:0]            sel_last_q,
    // Flag pipeline
    input logic                                                  flush_i,
    input logic                                                  out_flag_o
);

  typedef int lab_t[PL];

  // Select of stage t, module m, position q (zero for positions the last stage lacks).
  function automatic logic [Radix-1:0] sel_at(int t, int m, int q);
    if (t < int'(Stages) - 1) begin
      return sel_mid_q[t][m][q];
    end
    return (q < int'(OutLanes)) ? sel_last_q[m][q] : '0;
  endfunction

  function automatic int src_of(int t, int q, int j);
    int s;
    s = FORWARD ? t : int'(Stages) - 1 - t;
    return FORWARD ? q + j * (1 << (2 * s)) : q - j * (1 << (2 * s));
  endfunction

  // One-hot rows and one destination per source, all stages and modules.
  function automatic bit sel_shape_ok();
    int uses[PL];
    for (int t = 0; t < int'(Stages); t++) begin
      for (int m = 0; m < int'(M); m++) begin
        for (int r = 0; r < int'(PL); r++) uses[r] = 0;
        for (int q = 0; q < int'(PL); q++) begin
          logic [Radix-1:0] s;
          s = sel_at(t, m, q);
          if (!$onehot0(s)) return 1'b0;
          for (int j = 0; j < int'(Radix); j++) begin
            if (s[j]) begin
              int src;
              src = src_of(t, q, j);
              if (src < 0 || src >= int'(PL)) return 1'b0;
              uses[src]++;
            end
          end
        end
        for (int r = 0; r < int'(PL); r++) begin
          if (uses[r] > 1) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Labels (link lane + 1 on receive, logical lane + 1 on transmit) through the selects,
  // compared with the map of the specification computed from the snapshot.
  function automatic bit map_ok();
    int lact;
    lact = snap_half_q ? int'(L) / 2 : int'(L);
    for (int m = 0; m < int'(M); m++) begin
      lab_t cur;
      lab_t nxt;
      lab_t expect_lab;
      int   cnt;
      for (int q = 0; q < int'(PL); q++) begin
        expect_lab[q] = 0;
        if (FORWARD) cur[q] = q + 1;
        else cur[q] = (q < int'(L)) ? q + 1 : 0;
      end
      cnt = 0;
      for (int k = 0; k < int'(PL); k++) begin
        if (!snap_mask_q[m][k] && cnt < lact && (k - cnt) <= int'(MaxOff)) begin
          if (FORWARD) expect_lab[cnt] = k + 1;
          else expect_lab[k] = cnt + 1;
          cnt++;
        end
      end
      for (int t = 0; t < int'(Stages); t++) begin
        for (int q = 0; q < int'(PL); q++) begin
          logic [Radix-1:0] s;
          s = sel_at(t, m, q);
          nxt[q] = 0;
          for (int j = 0; j < int'(Radix); j++) begin
            if (s[j]) nxt[q] = cur[src_of(t, q, j)];
          end
        end
        cur = nxt;
      end
      for (int q = 0; q < int'(OutLanes); q++) begin
        if (cur[q] != expect_lab[q]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit ident_ref();
    int lact;
    lact = snap_half_q ? int'(L) / 2 : int'(L);
    for (int m = 0; m < int'(M); m++) begin
      for (int k = 0; k < lact; k++) begin
        if (snap_mask_q[m][k]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q |-> sel_shape_ok())
  else $error("dnb_phy_lane_map: a select is not one-hot, or a source feeds two positions");

  a_map_permutation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q |-> map_ok())
  else $error("dnb_phy_lane_map: the network does not route logical lane i to map(i)");

  a_identity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q |-> (ident_q == ident_ref()))
  else $error("dnb_phy_lane_map: identity_o does not match the mask");

  a_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !out_flag_o)
  else $error("dnb_phy_lane_map: a flag survived flush_i");

endmodule
