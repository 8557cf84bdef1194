// Clocks, resets and the control fields of the two dies of the PHY pair test bench, driven by
// the bench (clocks) and by the test environment (resets, ctrl). Die 0 is die A, die 1 die B.
interface tb_pair_if;
  logic               lclk;
  logic               sbclk;
  logic               lrst_n;
  logic               sbrst_n;
  dnb_pkg::dnb_ctrl_t ctrl    [2];
endinterface
