// dnb_phy_pattern_cmp_chk: assertions for dnb_phy_pattern_cmp, bound from dnb_phy_bind.
//
// Checks: a lane's bit in cmp_err_mask_o is its error counter of the previous cycle above
//   err_max_i; rev_err_mask_o only for lanes also in cmp_err_mask_o and only after PAT_LANE_ID;
//   an error counter, between two compare starts, grows by at most one per cycle and falls
//   only back to zero (the restart at a lane's first match); a lane error counter (LANE_ERR)
//   outside a compare window steps by at most one and saturates; the lane error readout is the
//   lane error counter the select named two cycles before.
// Latency and handshakes: none; input-only module.
module dnb_phy_pattern_cmp_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           M   = CFG.NUM_MODULES,
    localparam int unsigned           PL  = dnb_cfg_pkg::phy_lanes(CFG)
) (
    // Clock and reset of the checked module
    input logic                                    clk_i,
    input logic                                    rst_ni,
    // Control
    input dnb_pkg::phy_pat_e                       rx_pat_i,
    input logic                                    cmp_start_i,
    input logic              [  7:0]               err_max_i,
    input logic              [  7:0]               lane_sel_i,
    // Counters and results
    input logic              [M-1:0][PL-1:0][15:0] cnt_own_q,
    // Lane error counters (LANE_ERR) and their compare window
    input logic              [M-1:0][PL-1:0][15:0] lane_cnt_q,
    input logic                                    cmp_win,
    input logic              [M-1:0][PL-1:0]       cmp_err_mask_o,
    input logic              [M-1:0][PL-1:0]       rev_err_mask_o,
    input logic              [ 15:0]               lane_err_o
);
  import dnb_pkg::*;

  logic past_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  function automatic logic [15:0] cnt_at(logic [7:0] sel);
    for (int unsigned m = 0; m < M; m++) begin
      for (int unsigned k = 0; k < PL; k++) begin
        if (32'(sel) == m * PL + k) return lane_cnt_q[m][k];
      end
    end
    return '0;
  endfunction

  // Outside a compare window a lane error counter only counts up by one, and saturates.
  for (genvar m = 0; m < M; m++) begin : g_lane_m
    for (genvar k = 0; k < PL; k++) begin : g_lane_k
      a_lane_cnt_step :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !cmp_win |=> (lane_cnt_q[m][k] == $past(
          lane_cnt_q[m][k]
      )) || ((lane_cnt_q[m][k] == $past(
          lane_cnt_q[m][k]
      ) + 16'd1) && ($past(
          lane_cnt_q[m][k]
      ) != 16'hFFFF)))
      else
        $error("dnb_phy_pattern_cmp: lane %0d error counter stepped by more than one", m * PL + k);
    end
  end

  for (genvar m = 0; m < M; m++) begin : g_m
    for (genvar k = 0; k < PL; k++) begin : g_k
      a_mask_from_counter :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        past_valid_q |-> cmp_err_mask_o[m][k] == ($past(
          cnt_own_q[m][k]
      ) > 16'($past(
          err_max_i
      ))))
      else $error("dnb_phy_pattern_cmp: lane %0d.%0d error mask differs from its counter", m, k);

      a_rev_mask :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        rev_err_mask_o[m][k] |-> cmp_err_mask_o[m][k] && ($past(
          rx_pat_i
      ) == PAT_LANE_ID))
      else $error("dnb_phy_pattern_cmp: lane %0d.%0d reversal error without its own error", m, k);

      a_counter_step :
      assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$past(
          cmp_start_i
      ) |-> (cnt_own_q[m][k] == '0) || (cnt_own_q[m][k] == $past(
          cnt_own_q[m][k]
      )) || (cnt_own_q[m][k] == $past(
          cnt_own_q[m][k]
      ) + 1))
      else $error("dnb_phy_pattern_cmp: lane %0d.%0d counter jumped", m, k);
    end
  end

  // Reference readout: the named counter, delayed by two registers.
  logic [15:0] sel_ref1_q;
  logic [15:0] sel_ref2_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sel_ref1_q <= '0;
      sel_ref2_q <= '0;
    end else begin
      sel_ref1_q <= cnt_at(lane_sel_i);
      sel_ref2_q <= sel_ref1_q;
    end
  end

  a_readout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_err_o == sel_ref2_q)
  else $error("dnb_phy_pattern_cmp: lane error readout is not the selected counter");

endmodule
