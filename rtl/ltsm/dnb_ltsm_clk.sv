// dnb_ltsm_clk: forwarded-clock lock wait and clock repair of the LTSM, link clock.
//
// Function: in MB_REPAIRCLK, and in MT_SPEEDIDLE once the PLL relock wait is over and the
//   partner's request has arrived (the partner sends it once its own PLL, which drives the
//   forwarded clock, has relocked at the new rate), it waits for every module's rx_clk_lock
//   (synchronized). A partner that enters MT_SPEEDIDLE late thus never starts the wait early
//   and leaves no clock repair on healthy clocks. If some module is not locked CTRL.RELOCK_TIME
//   cycles into the wait, it sets rx_clk_trk_o for the modules not locked (clock repair: the
//   front end takes their forwarded clock from the track lane; kept until RESET) and waits
//   RELOCK_TIME again. clk_done_o: every clock locked, or the second wait over (the response
//   then reports the modules not locked).
// Latency: clk_done_o and rx_clk_trk_o are registered or come from registered state; the repair
//   is set in the cycle after the first wait expires.
// Handshakes: none.
module dnb_ltsm_clk #(
    parameter  int unsigned M         = 1,
    // Width of the wait timer: the CTRL.RELOCK_TIME field (registers section)
    localparam int unsigned TimerBits = 24
) (
    // Link clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // LTSM state and change; PLL relock wait over
    input  dnb_pkg::ltsm_state_e                 state_i,
    input  logic                                 state_chg_i,
    input  logic                                 relock_done_i,
    // Partner's request of the current state arrived
    input  logic                                 part_req_i,
    // Wait length (CTRL.RELOCK_TIME) and the synchronized lock status
    input  logic                 [TimerBits-1:0] relock_time_i,
    input  logic                 [        M-1:0] clk_lock_i,
    // Wait over; clock repair per module (to the front end)
    output logic                                 clk_done_o,
    output logic                 [        M-1:0] rx_clk_trk_o
);
  import dnb_pkg::*;

  logic                 active;
  logic                 all_locked;
  logic                 repair;
  logic                 tried_q;
  logic                 expired;
  logic [        M-1:0] trk_q;
  logic [TimerBits-1:0] count_unused;

  assign active = (state_i == LT_MB_REPAIRCLK)
                  || ((state_i == LT_MT_SPEEDIDLE) && relock_done_i && part_req_i);
  assign all_locked = &clk_lock_i;
  assign repair = active && !all_locked && expired && !tried_q;

  // The wait restarts on every state change, while the wait is not running, and at the repair.
  dnb_ltsm_timer #(
      .WIDTH(TimerBits)
  ) u_wait_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (state_chg_i || !active || repair),
      .limit_i  (relock_time_i),
      .expired_o(expired),
      .count_o  (count_unused)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || state_chg_i) begin
      tried_q <= 1'b0;
    end else if (repair) begin
      tried_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_i == LT_RESET)) begin
      trk_q <= '0;
    end else if (repair) begin
      trk_q <= trk_q | ~clk_lock_i;
    end
  end

  assign clk_done_o   = active && (all_locked || (expired && tried_q));
  assign rx_clk_trk_o = trk_q;

  logic unused_count;
  assign unused_count = ^count_unused;

endmodule
