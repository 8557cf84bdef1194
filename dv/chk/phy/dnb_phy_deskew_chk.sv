// dnb_phy_deskew_chk: assertions for dnb_phy_deskew, bound from dnb_phy_bind.
//
// Checks: deskew_done_o and deskew_fail_o never together; every FIFO's occupancy within
//   DESKEW_DEPTH and no word pushed into a full FIFO; no pop of an empty FIFO; in PASS every
//   FIFO of a module holds the same count as its valid lane; in SEARCH a lane in use that has
//   not seen its marker is empty; in SEARCH and ALIGNED every module is read in the same cycle
//   and only when every lane in use holds a word; in ALIGNED the occupancy of each lane in use
//   keeps its difference to the module's valid lane and FIFOs of lanes not in use are empty.
//   Mapping out: a lane in use is one the map uses; a data lane is mapped out only in the cycle
//   after it missed the deadline (SEARCH, deadline count reached, no marker) or received a word
//   at a full FIFO; the mapped-out mask only grows between two deskew starts; ALIGNED holds
//   only with every valid lane of a module the link uses in use and past its marker. Health:
//   an event only on the step from ALIGNED to FAIL, so one per loss of alignment. The read strobe
//   registered a cycle ahead equals the lock-step condition of the current cycle. Mainband off
//   without a deskew start: PASS in the next cycle, from every state.
// Latency and handshakes: none; input-only module.
module dnb_phy_deskew_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG       = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           M         = CFG.NUM_MODULES,
    localparam int unsigned           PL        = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned           Depth     = CFG.DESKEW_DEPTH,
    localparam int unsigned           CountBits = $clog2(Depth + 1),
    localparam int unsigned           NLanes    = M * (PL + 1)
) (
    // Clock and reset of the checked module
    input logic                                clk_i,
    input logic                                rst_ni,
    // State (dnb_phy_deskew ds_state_e: 0 PASS, 1 SEARCH, 3 ALIGNED, 4 FAIL)
    input logic [          2:0]                state_q,
    input logic                                deskew_start_i,
    input logic                                mb_off_i,
    input logic                                deskew_done_o,
    input logic                                deskew_fail_o,
    // Per lane (index m*(PL+1)+p, p = PL the valid lane)
    input logic [   NLanes-1:0]                in_use,
    input logic [   NLanes-1:0]                push,
    input logic [   NLanes-1:0]                drop,
    input logic [   NLanes-1:0]                pop,
    input logic [   NLanes-1:0]                out_valid,
    input logic [   NLanes-1:0]                seen_q,
    input logic [   NLanes-1:0][CountBits-1:0] lane_count,
    input logic [        M-1:0]                rd_o,
    // Mapping out and health
    input logic [   NLanes-1:0]                used,
    input logic [   NLanes-1:0]                is_vld,
    input logic [   NLanes-1:0]                err_q,
    input logic [CountBits-1:0]                tmo_q,
    input logic                                tmo_done_q,
    input logic                                all_seen_q,
    input logic                                health_evt_o
);

  localparam logic [2:0] StPass = 3'd0;
  localparam logic [2:0] StSearch = 3'd1;
  localparam logic [2:0] StAligned = 3'd3;

  // Per-lane occupancy relative to the valid lane of its module.
  logic [NLanes-1:0][CountBits:0] rel_count;
  logic                           pass_equal;
  logic                           search_empty;
  logic                           all_hold;
  logic                           failed_empty;

  always_comb begin
    pass_equal   = 1'b1;
    search_empty = 1'b1;
    all_hold     = 1'b1;
    failed_empty = 1'b1;
    for (int unsigned m = 0; m < M; m++) begin
      for (int unsigned p = 0; p <= PL; p++) begin
        int unsigned n;
        n = m * (PL + 1) + p;
        rel_count[n] = (CountBits + 1)'(lane_count[n]) - (CountBits + 1)'(lane_count[m*(PL+1)+PL]);
        if (lane_count[n] != lane_count[m*(PL+1)+PL]) pass_equal = 1'b0;
        if (in_use[n] && !seen_q[n] && (lane_count[n] != '0)) search_empty = 1'b0;
        if (!in_use[n] && (lane_count[n] != '0)) failed_empty = 1'b0;
        if (in_use[n] && !out_valid[n]) all_hold = 1'b0;
      end
    end
  end

  a_done_fail_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(deskew_done_o && deskew_fail_o))
  else $error("dnb_phy_deskew: deskew_done_o and deskew_fail_o together");

  for (genvar n = 0; n < NLanes; n++) begin : g_lane
    a_occupancy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(lane_count[n]) <= Depth)
    else $error("dnb_phy_deskew: lane %0d holds %0d words, above DESKEW_DEPTH", n, lane_count[n]);

    a_no_push_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      push[n] |-> (32'(lane_count[n]) < Depth))
    else $error("dnb_phy_deskew: lane %0d pushed while full", n);

    a_no_pop_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop[n] && ((state_q == StSearch) || (state_q == StAligned)) |-> out_valid[n])
    else $error("dnb_phy_deskew: lane %0d popped while empty", n);

    a_lockstep :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == StAligned) && in_use[n] && !deskew_start_i && !(|drop) && $stable(
        in_use
    ) |=> (state_q != StAligned) || $stable(
        rel_count[n]
    ))
    else $error("dnb_phy_deskew: lane %0d left lock-step with its valid lane", n);
  end

  a_pass_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StPass) |-> pass_equal)
  else $error("dnb_phy_deskew: FIFOs of a module hold different counts in PASS");

  a_search_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StSearch) && $past(
      state_q == StSearch
  ) |-> search_empty)
  else $error("dnb_phy_deskew: a lane stored words before its marker");

  a_read_all_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((state_q == StSearch) || (state_q == StAligned)) && rd_o[0] |-> all_hold)
  else $error("dnb_phy_deskew: lock-step read while a lane in use is empty");

  a_aligned_failed_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StAligned) && $past(
      state_q == StAligned
  ) && $stable(
      in_use
  ) |-> failed_empty)
  else $error("dnb_phy_deskew: a failed lane's FIFO holds words while aligned");

  // Deadline reached in SEARCH: the decision the design takes, recomputed from its inputs.
  logic deadline;
  assign deadline = (state_q == StSearch) && (32'(tmo_q) == Depth - 3) && !all_seen_q
                    && !tmo_done_q;

  for (genvar n = 0; n < NLanes; n++) begin : g_map_out
    a_in_use_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_use[n] |-> used[n])
    else $error("dnb_phy_deskew: lane %0d in use but not used by the lane map", n);

    a_map_out_reason :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !deskew_start_i ##1 (err_q[n] && !$past(
        err_q[n]
    )) |-> $past(
        !is_vld[n] && in_use[n] && ((deadline && !seen_q[n]) || drop[n])
    ))
    else $error("dnb_phy_deskew: lane %0d mapped out without a missed deadline or overflow", n);

    a_err_grows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_q[n] && !deskew_start_i |=> err_q[n])
    else $error("dnb_phy_deskew: lane %0d left the mapped-out mask before a deskew start", n);

    a_vld_not_mapped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) is_vld[n] |-> !err_q[n])
    else $error("dnb_phy_deskew: valid lane %0d mapped out", n);

    a_aligned_vld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == StAligned) && is_vld[n] && used[n] |-> in_use[n] && seen_q[n])
    else $error("dnb_phy_deskew: aligned while valid lane %0d has not seen its marker", n);
  end

  // The read strobe is computed a cycle ahead: it must equal the lock-step condition of the
  // current cycle, from the current occupancies and lanes in use.
  a_rd_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StSearch) || (state_q == StAligned) |-> rd_o[0] == all_hold)
  else $error("dnb_phy_deskew: the registered read strobe differs from the lock-step condition");

  a_health_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    health_evt_o |-> (state_q == 3'd4) && ($past(
      state_q
  ) == StAligned))
  else $error("dnb_phy_deskew: health event without a step from ALIGNED to FAIL");

  // Every training from RESET passes through the mainband-off states: its lane ID compares
  // must find the deskew unaligned, every lane written and read.
  a_off_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mb_off_i && !deskew_start_i |=> (state_q == StPass))
  else $error("dnb_phy_deskew: mainband off without a return to PASS");

  a_aligned_read_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StSearch) || (state_q == StAligned) |-> (rd_o == '0) || (rd_o == '1))
  else $error("dnb_phy_deskew: modules read apart while aligned");

endmodule
