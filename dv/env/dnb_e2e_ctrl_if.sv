// dnb_e2e_ctrl_if: what the end-to-end test drives in its bench: the reset of both dies (all
// four reset inputs of each die together, as the integration section requires) and the end of
// the test for the watchdog.
interface dnb_e2e_ctrl_if (
    input logic clk_i  // link clock
);
  logic rst_n;  // reset of both dies, active low
  logic done;  // the test has finished
endinterface
