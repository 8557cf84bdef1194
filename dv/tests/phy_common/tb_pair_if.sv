// Clocks, resets and the control fields of the two dies of the PHY pair test bench, driven by
// the bench (clocks) and by the test environment (resets, ctrl). Die 0 is die A, die 1 die B.
// lrst_n and sbrst_n reset both dies and the device models; die_rst_n[d] resets die d alone
// (both its clock domains), for a partner that restarts while the other die keeps running;
// die_lrst_n[d] resets die d's link clock domain alone.
interface tb_pair_if;
  logic               lclk;
  logic               sbclk;
  logic               lrst_n;
  logic               sbrst_n;
  logic               die_rst_n [2];
  logic               die_lrst_n[2];
  dnb_pkg::dnb_ctrl_t ctrl      [2];
endinterface
