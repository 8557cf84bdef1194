// Test bench package of the retry engine test: flit fields, scoreboard, packer model, unpacker
// model, transmitter monitor, lossy channel, environment and scenarios.
package tb_retry_pkg;
  import tb_crc_pkg::*;

  `include "tb_retry_flit.svh"
  `include "tb_retry_scoreboard.svh"
  `include "tb_retry_source.svh"
  `include "tb_unpacker_model.svh"
  `include "tb_retry_tx_monitor.svh"
  `include "tb_flit_channel.svh"
  `include "tb_retry_env.svh"
  `include "tb_retry_test.svh"

endpackage
