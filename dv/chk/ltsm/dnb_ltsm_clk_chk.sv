// dnb_ltsm_clk_chk: assertions for dnb_ltsm_clk, bound from dnb_ltsm_bind.
//
// Checks: a clock repair bit rises only in MB_REPAIRCLK or MT_SPEEDIDLE, for a module whose
//   clock is not locked, once per state visit; repair bits fall only in RESET; the wait is over
//   only in those states, and with a clock not locked only after a repair was tried.
// Latency and handshakes: none; input-only module.
module dnb_ltsm_clk_chk #(
    parameter int unsigned M = 1
) (
    // Clock and reset of the checked module
    input logic                         clk_i,
    input logic                         rst_ni,
    // State, lock status and outputs
    input dnb_pkg::ltsm_state_e         state_i,
    input logic                 [M-1:0] clk_lock_i,
    input logic                         tried_q,
    input logic                         clk_done_o,
    input logic                 [M-1:0] rx_clk_trk_o
);
  import dnb_pkg::*;

  for (genvar m = 0; m < M; m++) begin : g_m
    a_trk_rise :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rx_clk_trk_o[m] ##1 rx_clk_trk_o[m] |-> $past(
        (state_i inside {LT_MB_REPAIRCLK, LT_MT_SPEEDIDLE}) && !clk_lock_i[m]
    ))
    else $error("dnb_ltsm_clk: clock repair of module %0d set outside its states or locked", m);

    a_trk_fall :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_clk_trk_o[m] ##1 !rx_clk_trk_o[m] |-> $past(
        state_i == LT_RESET
    ))
    else $error("dnb_ltsm_clk: clock repair of module %0d cleared outside RESET", m);
  end

  a_done_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clk_done_o |-> (state_i inside {LT_MB_REPAIRCLK, LT_MT_SPEEDIDLE}))
  else $error("dnb_ltsm_clk: wait over outside MB_REPAIRCLK and MT_SPEEDIDLE");

  a_done_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clk_done_o && !(&clk_lock_i) |-> tried_q)
  else $error("dnb_ltsm_clk: wait over with a clock not locked and no repair tried");

endmodule
