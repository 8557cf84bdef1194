// dnb_e2e_ctrl_if: what the end-to-end test drives in its bench: the reset of both dies, or of
// one die alone (all four reset inputs of a die together, as the integration section
// requires), or of one die's AXI clock domain alone (its arst_ni only), the reset of the bench's
// AXI protocol checkers of a die, and the end of the test for the watchdog.
interface dnb_e2e_ctrl_if (
    input logic clk_i  // link clock
);
  logic rst_n;  // reset of both dies, active low
  logic [1:0] die_rst_n;  // reset of die A (bit 0) or die B (bit 1) alone, active low
  logic [1:0] axi_rst_n;  // reset of the AXI clock domain of die A (bit 0) or B alone
  // The AXI and AXI4-Stream checkers of die A (bit 0) or B enter reset with this as well as
  // with the die's synchronized AXI reset: a test whose SoC drops its valids in the cycle its
  // reset request asserts (AMBA AXI4 allows ARESETn to assert asynchronously) lowers it with
  // the request, so that the checkers' hold rules stop there.
  logic [1:0] chk_rst_n;
  // Set for die A (bit 0) or B: that die's AXI and AXI4-Stream checkers take the AXI reset
  // request (arst_ni) itself instead of the die's synchronized AXI reset, so that they check
  // a port driven from the first edge after the request's release, as AMBA AXI4 allows.
  logic [1:0] chk_on_request;
  logic done;  // the test has finished
endinterface
