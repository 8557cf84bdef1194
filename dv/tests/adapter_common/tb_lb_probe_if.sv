// Probe of one die's flit packer output in the adapter hang tests: the packer-to-retry
// transmitter flit interface inside dnb_adapter (adapter section, packer), which the packer's
// partial-flit bound is stated on; the bench connects it by hierarchical reference. The flit
// is zero-extended to the widest flit (2,048 bits).
interface tb_lb_probe_if (
    input logic clk  // link clock
);
  logic          pack_valid;  // packer flit offered
  logic          pack_ready;  // taken by the retry transmitter
  logic [2047:0] pack_flit;
endinterface
