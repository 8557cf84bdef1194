// Test bench package of the adapter loopback tests: two dnb_adapter instances back to back
// through an RDI channel model, with protocol layer models on both FDIs, a sideband message
// loopback and a model of the RDI state side. tb_lb_slot_t is one slot of an FDI item as the
// scoreboard expects it.
package tb_lb_pkg;
  import tb_crc_pkg::*;

  typedef struct {
    bit           hdr;    // header slot (else data)
    logic [127:0] data;
    int unsigned  cycle;  // FDI handshake cycle of the item
    bit           last;   // last slot of the item
  } tb_lb_slot_t;

  `include "tb_lb_scoreboard.svh"
  `include "tb_lb_fdi_driver.svh"
  `include "tb_lb_fdi_receiver.svh"
  `include "tb_lb_rdi_channel.svh"
  `include "tb_lb_ltsm_model.svh"
  `include "tb_lb_cred_latency.svh"
  `include "tb_lb_sb_link.svh"
  `include "tb_lb_env.svh"
  `include "tb_lb_test.svh"

endpackage
