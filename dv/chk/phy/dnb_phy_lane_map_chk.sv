// dnb_phy_lane_map_chk: assertions for dnb_phy_lane_map, bound from dnb_phy_bind.
//
// Checks, whenever the selects are settled (busy low), against the map of the specification
// computed here from the snapshot (an independent walk: active logical lane i, from the base of
// the module's half, takes the next good link lane at or above the base while the offset is at
// most SPARES):
//   - every row's select is one-hot or zero and no source feeds two rows;
//   - the selects are the map: the receive row of logical lane i selects link lane map(i), the
//     transmit row of link lane map(i) selects logical lane i, every other row is zero;
//   - the used lanes are exactly the lanes map(i);
//   - the data: every output word is the input word the map names, or zero.
// Latency and handshakes: none; input-only module.
module dnb_phy_lane_map_chk #(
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
    // Clock and reset of the checked module
    input logic                                   clk_i,
    input logic                                   rst_ni,
    // Walker state and selects
    input logic                                   busy_q,
    input logic [M-1:0][      PL-1:0]             snap_mask_q,
    input logic                                   snap_half_q,
    input logic [M-1:0]                           snap_upper_q,
    input logic [M-1:0][OutLanes-1:0][Shifts-1:0] sel_q,
    input logic [M-1:0][      PL-1:0]             used_q,
    // Data
    input logic [M-1:0][ InLanes-1:0][     W-1:0] in_word_i,
    input logic [M-1:0][OutLanes-1:0][     W-1:0] out_word_o
);

  typedef int map_t[M][OutLanes];

  // Source of each output row (-1: none), from the specification's map.
  function automatic map_t ref_src();
    map_t r;
    for (int m = 0; m < int'(M); m++) begin
      int base;
      int cnt;
      int lact;
      for (int q = 0; q < int'(OutLanes); q++) r[m][q] = -1;
      base = (snap_half_q && snap_upper_q[m]) ? int'(L) / 2 : 0;
      lact = snap_half_q ? int'(L) / 2 : int'(L);
      cnt  = base;
      for (int k = base; k < int'(PL); k++) begin
        if (!snap_mask_q[m][k] && cnt < base + lact && (k - cnt) < int'(Shifts)) begin
          if (FORWARD) r[m][cnt] = k;
          else r[m][k] = cnt;
          cnt++;
        end
      end
    end
    return r;
  endfunction

  function automatic bit sel_shape_ok();
    for (int m = 0; m < int'(M); m++) begin
      int uses[InLanes];
      for (int r = 0; r < int'(InLanes); r++) uses[r] = 0;
      for (int q = 0; q < int'(OutLanes); q++) begin
        if (!$onehot0(sel_q[m][q])) return 1'b0;
        for (int j = 0; j < int'(Shifts); j++) begin
          if (sel_q[m][q][j]) begin
            int src;
            src = FORWARD ? q + j : q - j;
            if (src < 0 || src >= int'(InLanes)) return 1'b0;
            uses[src]++;
          end
        end
      end
      for (int r = 0; r < int'(InLanes); r++) begin
        if (uses[r] > 1) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit sel_map_ok();
    map_t r;
    r = ref_src();
    for (int m = 0; m < int'(M); m++) begin
      for (int q = 0; q < int'(OutLanes); q++) begin
        logic [Shifts-1:0] exp_sel;
        exp_sel = '0;
        if (r[m][q] >= 0) exp_sel[FORWARD?r[m][q]-q : q-r[m][q]] = 1'b1;
        if (sel_q[m][q] != exp_sel) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit used_ok();
    map_t r;
    logic [M-1:0][PL-1:0] exp_used;
    r = ref_src();
    exp_used = '0;
    for (int m = 0; m < int'(M); m++) begin
      for (int q = 0; q < int'(OutLanes); q++) begin
        if (r[m][q] >= 0) exp_used[m][FORWARD?r[m][q] : q] = 1'b1;
      end
    end
    return used_q == exp_used;
  endfunction

  function automatic bit data_ok();
    map_t r;
    r = ref_src();
    for (int m = 0; m < int'(M); m++) begin
      for (int q = 0; q < int'(OutLanes); q++) begin
        logic [W-1:0] exp_word;
        exp_word = (r[m][q] >= 0) ? in_word_i[m][r[m][q]] : '0;
        if (out_word_o[m][q] != exp_word) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q |-> sel_shape_ok())
  else $error("dnb_phy_lane_map: a select is not one-hot, or a source feeds two rows");

  a_sel_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q |-> sel_map_ok())
  else $error("dnb_phy_lane_map: the selects do not route logical lane i to map(i)");

  a_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q |-> used_ok())
  else $error("dnb_phy_lane_map: used lanes differ from the lanes of the map");

  a_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q |-> data_ok())
  else $error("dnb_phy_lane_map: an output word is not the input word the map names");

endmodule
