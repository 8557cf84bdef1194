// Test bench package of the CRC unit: the bit-serial CRC reference model (also used by the
// retry engine's test bench).
package tb_crc_pkg;

  `include "tb_crc_model.svh"

endpackage
