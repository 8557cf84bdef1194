// tb_prot_pkg: shared classes of the protocol layer tests (dv/tests/prot_*): the AXI4 and
// stream scoreboards with their reference model (and the stream scoreboard across a link loss),
// the exclusive access model, and the two-die environment.
package tb_prot_pkg;
  import dnb_dv_pkg::*;
  import dnb_axi_agent_pkg::*;

  `include "tb_prot_axi_sb.svh"
  `include "tb_prot_stream_sb.svh"
  `include "tb_prot_stream_loss_sb.svh"
  `include "tb_prot_excl_model.svh"
  `include "tb_prot_env.svh"
endpackage
