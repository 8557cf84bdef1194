// PLL device model of one die. pll_lock_o rises cfg.initial_lock_cycles cycles after reset;
// when rate_i changes, pll_lock_o falls in the next cycle and rises again cfg.relock_cycles
// cycles after the change (the PLL relock delay); cfg.force_unlock holds it low.
// Latency: pll_lock_o is registered (one cycle after the cycle that changes its condition).
// Observation for the test: rate_changes counts the rate changes since reset, last_change_cyc
// and last_lock_cyc are the cycle numbers (since reset) of the last change and the last rise of
// pll_lock_o, and cyc is the current cycle number.
// The transmit and receive equalization presets of the die are recorded in tx_eq_seen and
// rx_eq_seen (the model has no equalization effect on the channel).
module dnb_fe_pll #(
    parameter int unsigned NUM_MODULES = 1
) (
    // Link clock and reset of the test bench (synchronous, active low)
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Rate and equalization requested by the die
    input  logic [              1:0] rate_i,
    input  logic [NUM_MODULES*4-1:0] tx_eq_i,
    input  logic [NUM_MODULES*4-1:0] rx_eq_i,
    // PLL lock to the die
    output logic                     pll_lock_o
);
  dnb_fe_pkg::dnb_fe_pll_cfg                     cfg;

  logic                      [              1:0] last_rate;
  longint unsigned                               wait_cnt;
  longint unsigned                               cyc;
  longint unsigned                               last_change_cyc;
  longint unsigned                               last_lock_cyc;
  int unsigned                                   rate_changes;
  logic                      [NUM_MODULES*4-1:0] tx_eq_seen;
  logic                      [NUM_MODULES*4-1:0] rx_eq_seen;

  function void set_cfg(dnb_fe_pkg::dnb_fe_pll_cfg c);
    cfg = c;
  endfunction

  // Behavioral model: one step per rising clock edge (blocking updates of the model state,
  // nonblocking updates of the outputs).
  initial begin
    forever begin
      @(posedge clk_i);
      step();
    end
  end

  task automatic step();
    if (cfg == null) cfg = new();
    if (!rst_ni) begin
      pll_lock_o <= 1'b0;
      last_rate = rate_i;
      wait_cnt = 64'(cfg.initial_lock_cycles);
      cyc = 0;
      last_change_cyc = 0;
      last_lock_cyc = 0;
      rate_changes = 0;
    end else begin
      cyc++;
      tx_eq_seen = tx_eq_i;
      rx_eq_seen = rx_eq_i;
      if (rate_i !== last_rate) begin
        last_rate = rate_i;
        wait_cnt = 64'(cfg.relock_cycles);
        last_change_cyc = cyc;
        rate_changes++;
      end else if (wait_cnt > 0) begin
        wait_cnt--;
      end
      if (cfg.force_unlock || wait_cnt > 0) begin
        pll_lock_o <= 1'b0;
      end else begin
        if (!pll_lock_o) last_lock_cyc = cyc;
        pll_lock_o <= 1'b1;
      end
    end
  endtask
endmodule
