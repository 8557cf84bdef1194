// Configuration of one die's PLL model (dnb_fe_pll). The model reads it every link clock cycle.
//  - relock_cycles: after a change of the requested rate, pll_lock is low for this many cycles
//    (the PLL relock delay) and then high again.
//  - initial_lock_cycles: after reset, pll_lock rises after this many cycles.
//  - force_unlock: holds pll_lock low while set (a PLL that cannot lock).
class dnb_fe_pll_cfg;
  int unsigned relock_cycles;
  int unsigned initial_lock_cycles;
  bit          force_unlock;

  function new();
    relock_cycles = 200;
    initial_lock_cycles = 20;
    force_unlock = 1'b0;
  endfunction
endclass
