// dnb_ltsm_rate_chk: assertions for dnb_ltsm_rate, bound from dnb_ltsm_bind.
//
// Checks: the agreed rate never exceeds MAX_RATE; after MB_PARAM the current rate never exceeds
//   the agreed one; the current rate changes only when MB_PARAM is left (to the agreed rate),
//   by one step down when MT_LINKSPEED goes to MT_SPEEDIDLE, or to zero in RESET; the rate on
//   the front end changes only in the cycle after the first cycle of MB_CAL or MT_SPEEDIDLE,
//   where the link training section puts it, and never exceeds MAX_RATE.
// Latency and handshakes: none; input-only module.
module dnb_ltsm_rate_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset of the checked module
    input logic                       clk_i,
    input logic                       rst_ni,
    // State
    input dnb_pkg::ltsm_state_e       state_i,
    input dnb_pkg::ltsm_state_e       state_d_i,
    input logic                       state_chg_i,
    input logic                       fe_rate_load,
    // Rates
    input logic                 [1:0] agreed_rate_q,
    input logic                 [1:0] cur_rate_q,
    input logic                 [1:0] fe_rate_q
);
  import dnb_pkg::*;

  localparam logic [1:0] MaxRate = 2'(CFG.MAX_RATE);

  logic past_param;
  assign past_param = !(state_i inside {LT_RESET, LT_SBINIT, LT_MB_PARAM, LT_TRAINERROR});

  a_agreed_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) agreed_rate_q <= MaxRate)
  else $error("dnb_ltsm_rate: agreed rate above MAX_RATE");

  a_cur_le_agreed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_param |-> cur_rate_q <= agreed_rate_q)
  else $error("dnb_ltsm_rate: current rate above the agreed rate");

  a_cur_changes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 (cur_rate_q != $past(
      cur_rate_q
  )) |-> ($past(
      state_chg_i
  ) && ($past(
      state_i
  ) == LT_MB_PARAM) && (cur_rate_q == $past(
      agreed_rate_q
  ))) || ($past(
      state_chg_i
  ) && ($past(
      state_i
  ) == LT_MT_LINKSPEED) && ($past(
      state_d_i
  ) == LT_MT_SPEEDIDLE) && (cur_rate_q == $past(
      cur_rate_q
  ) - 2'd1)) || (($past(
      state_i
  ) == LT_RESET) && (cur_rate_q == '0)))
  else $error("dnb_ltsm_rate: current rate changed outside MB_PARAM, a step down or RESET");

  a_fe_rate_where :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 (fe_rate_q != $past(
      fe_rate_q
  )) |-> $past(
      fe_rate_load
  ) && ($past(
      state_i
  ) inside {LT_MB_CAL, LT_MT_SPEEDIDLE}))
  else $error("dnb_ltsm_rate: fe.rate changed outside the first cycle of MB_CAL or MT_SPEEDIDLE");

  a_fe_rate_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fe_rate_q <= MaxRate)
  else $error("dnb_ltsm_rate: fe.rate above MAX_RATE");

endmodule
