// dnb_ltsm_rate: rate, width and reversal of the LTSM, and the PLL relock wait, link clock.
//
// Function: MB_PARAM agrees the rate (the lower of the partner's offer and the local maximum
//   after CTRL.RATE_CAP) and the width (half if either side offers half width only) from the
//   partner's request, and checks the partner's lane count and spares. The agreed values, the
//   link modules (the lower module count) and the narrow code (log2 of this die's lane word
//   width over the partner's narrower one) become current when MB_PARAM is left. MB_REVERSAL takes
//   the partner's reversal verdict as the transmit reversal; MB_REPAIRMB and MT_REPAIR take
//   the width decision and, at half width, the half per module; MT_LINKSPEED steps the rate
//   down by one when it branches to MT_SPEEDIDLE, back to the width of MB_REPAIRMB. MB_CAL and
//   MT_SPEEDIDLE put the current rate on fe.rate in their first cycle and restart the relock
//   timer there; relock_done_o needs fe.pll_lock and, after a rate change (always in MB_CAL),
//   CTRL.RELOCK_TIME cycles of the timer. The relock timer also bounds the forwarded-clock
//   lock wait of MB_REPAIRCLK (restarted on every state change).
// Latency: the values change in the cycle after the state change that takes them; fe_rate_o
//   in the cycle after the first cycle of MB_CAL or MT_SPEEDIDLE.
// Handshakes: none.
module dnb_ltsm_rate #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           M   = CFG.NUM_MODULES
) (
    // Link clock and reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // LTSM state: current, next, first cycle, change
    input  dnb_pkg::ltsm_state_e                state_i,
    input  dnb_pkg::ltsm_state_e                state_d_i,
    input  logic                                entry_i,
    input  logic                                state_chg_i,
    // Partner's request acted on and its information (MB_PARAM offer); partner's half-width
    // choice (MT_REPAIR request) and reversal verdict (MB_REVERSAL response)
    input  logic                                act_req_i,
    input  dnb_pkg::lt_info_param_req_t         act_info_i,
    input  logic                                part_req_half_i,
    input  logic                        [M-1:0] part_rsp_rev_i,
    // Local width decision of the lane check (MB_REPAIRMB, MT_REPAIR) and the half per module
    input  logic                                local_half_i,
    input  logic                        [M-1:0] half_upper_i,
    // Control fields
    input  logic                        [  1:0] rate_cap_i,
    input  logic                                half_width_cap_i,
    input  logic                        [ 23:0] relock_time_i,
    // Front-end PLL lock
    input  logic                                pll_lock_i,
    // Local offer and MB_PARAM results
    output logic                        [  1:0] local_max_rate_o,
    output logic                        [  1:0] agreed_rate_o,
    output logic                                agreed_half_o,
    output logic                                param_bad_o,
    // Partner's lane words narrower than this die's (log2 of the width ratio); modules the
    // link uses, minus one (both from the MB_PARAM exit until RESET)
    output logic                        [  1:0] narrow_o,
    output logic                        [  1:0] link_modules_o,
    // Current rate, rate on the front end, width, reversal
    output logic                        [  1:0] cur_rate_o,
    output logic                        [  1:0] fe_rate_o,
    output logic                                half_width_o,
    output logic                        [M-1:0] half_upper_o,
    output logic                        [M-1:0] reverse_o,
    // Relock wait over (pll_lock and, after a rate change, RELOCK_TIME); relock timer expired
    output logic                                relock_done_o,
    output logic                                relock_expired_o
);
  import dnb_pkg::*;

  localparam int unsigned TimerBits = 24;
  localparam logic [1:0] MaxRate = 2'(CFG.MAX_RATE);
  localparam logic [1:0] ModulesM1 = 2'(M - 1);
  localparam logic Lanes64 = (CFG.LANES == 64);
  localparam logic [7:0] Spares = 8'(CFG.SPARES);
  localparam logic [1:0] WordCode = 2'($clog2(CFG.LANE_WORD_BITS / 8));

  logic [          1:0] agreed_rate_q;
  logic                 agreed_half_q;
  logic                 param_bad_q;
  logic [          1:0] agreed_narrow_q;
  logic [          1:0] narrow_q;
  logic [          1:0] agreed_modules_q;
  logic [          1:0] link_modules_q;
  logic [          1:0] cur_rate_q;
  logic                 half_width_q;
  logic [        M-1:0] half_upper_q;
  logic                 rm_half_q;  // width and halves chosen in MB_REPAIRMB
  logic [        M-1:0] rm_upper_q;
  logic [        M-1:0] reverse_q;
  logic [          1:0] fe_rate_q;
  logic                 relock_need_q;
  logic                 fe_rate_load;
  logic                 relock_clear;
  logic                 relock_expired;
  logic [TimerBits-1:0] relock_count;

  assign local_max_rate_o = (rate_cap_i < MaxRate) ? rate_cap_i : MaxRate;
  assign fe_rate_load     = entry_i && (state_i inside {LT_MB_CAL, LT_MT_SPEEDIDLE});

  // The partner has fewer modules than this die (never with one module here).
  logic part_fewer;
  if (M == 1) begin : g_one_module
    assign part_fewer = 1'b0;
  end else begin : g_modules
    assign part_fewer = (act_info_i.modules_m1 < ModulesM1);
  end

  // The partner's lane words are narrower than this die's (never with 8-bit words here): log2
  // of the width ratio, 1 or 2 (8 bits against 16 or 32, 16 against 32).
  logic [1:0] part_narrower;
  if (WordCode == 2'd0) begin : g_narrowest
    assign part_narrower = 2'd0;
  end else begin : g_wider
    assign part_narrower = (act_info_i.word_code < WordCode) ? WordCode - act_info_i.word_code
                                                              : 2'd0;
  end

  // MB_PARAM: agreed values from the partner's request. Both dies compute the same minimum.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      agreed_rate_q    <= '0;
      agreed_half_q    <= 1'b0;
      param_bad_q      <= 1'b0;
      agreed_narrow_q  <= '0;
      agreed_modules_q <= ModulesM1;
    end else if (act_req_i && (state_i == LT_MB_PARAM)) begin
      agreed_narrow_q <= part_narrower;
      agreed_modules_q <= part_fewer ? act_info_i.modules_m1 : ModulesM1;
      agreed_rate_q <= (act_info_i.max_rate < local_max_rate_o) ? act_info_i.max_rate
                                                                 : local_max_rate_o;
      agreed_half_q <= half_width_cap_i || act_info_i.half_only;
      // Another module count trains on the modules both dies have (link modules).
      param_bad_q <= (act_info_i.lanes64 != Lanes64) || (act_info_i.spares != Spares);
    end
  end

  // Current rate, width and reversal, taken when the state that decides them is left.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_i == LT_RESET)) begin
      cur_rate_q     <= '0;
      half_width_q   <= 1'b0;
      half_upper_q   <= '0;
      rm_half_q      <= 1'b0;
      rm_upper_q     <= '0;
      reverse_q      <= '0;
      narrow_q       <= '0;
      link_modules_q <= ModulesM1;
    end else if (state_chg_i) begin
      unique case (state_i)
        LT_MB_PARAM: begin
          narrow_q       <= agreed_narrow_q;
          link_modules_q <= agreed_modules_q;
          cur_rate_q     <= agreed_rate_q;
          half_width_q   <= agreed_half_q;
          half_upper_q   <= '0;
        end
        LT_MB_REVERSAL: begin
          reverse_q <= part_rsp_rev_i;
        end
        LT_MB_REPAIRMB: begin
          half_width_q <= local_half_i;
          half_upper_q <= local_half_i ? half_upper_i : '0;
          rm_half_q    <= local_half_i;
          rm_upper_q   <= local_half_i ? half_upper_i : '0;
        end
        LT_MT_LINKSPEED: begin
          if (state_d_i == LT_MT_SPEEDIDLE) begin
            // One rate lower, with the width of MB_REPAIRMB (the masks go back too).
            cur_rate_q   <= cur_rate_q - 2'd1;
            half_width_q <= rm_half_q;
            half_upper_q <= rm_upper_q;
          end
        end
        LT_MT_REPAIR: begin
          half_width_q <= local_half_i || part_req_half_i;
          half_upper_q <= (local_half_i || part_req_half_i) ? half_upper_i : '0;
        end
        default: begin
          cur_rate_q <= cur_rate_q;
        end
      endcase
    end
  end

  // Rate on the front end. A relock wait is needed in MB_CAL (the PLL starts at the agreed
  // rate) and in MT_SPEEDIDLE when the rate differs from the one on the front end.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fe_rate_q     <= '0;
      relock_need_q <= 1'b0;
    end else if (fe_rate_load) begin
      fe_rate_q     <= cur_rate_q;
      relock_need_q <= (state_i == LT_MB_CAL) || (fe_rate_q != cur_rate_q);
    end
  end

  // Restarted on every state change and when the front-end rate is loaded, so the wait
  // counts from the cycle the new rate is on fe.rate.
  assign relock_clear = state_chg_i || fe_rate_load;

  dnb_ltsm_timer #(
      .WIDTH(TimerBits)
  ) u_relock_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (relock_clear),
      .limit_i  (relock_time_i),
      .expired_o(relock_expired),
      .count_o  (relock_count)
  );

  // The wait is over only once the load cycle itself has passed (the timer restarts there).
  assign relock_done_o    = !fe_rate_load && pll_lock_i && (!relock_need_q || relock_expired);
  assign relock_expired_o = relock_expired;

  assign agreed_rate_o    = agreed_rate_q;
  assign agreed_half_o    = agreed_half_q;
  assign param_bad_o      = param_bad_q;
  assign narrow_o         = narrow_q;
  assign link_modules_o   = link_modules_q;
  assign cur_rate_o       = cur_rate_q;
  assign fe_rate_o        = fe_rate_q;
  assign half_width_o     = half_width_q;
  assign half_upper_o     = half_upper_q;
  assign reverse_o        = reverse_q;

  // The remaining count is for the checker only; with 8-bit words here the partner's word
  // width is never narrower.
  logic unused_count;
  assign unused_count = ^{relock_count, act_info_i.rsvd, act_info_i.word_code};

endmodule
