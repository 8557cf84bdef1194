// Configurations of the PHY pair tests by name: the two shipped configurations and the
// variants the pair tests build from them (each passes the elaboration checks of dnb_cfg_pkg):
//  - "RFCTL_M4": RF-control with four modules (4 x 16 data lanes + 2 spares each, 64-byte
//    RDI chunks, one per cycle at 4 GT/s).
//  - "RFCTL_M2": RF-control with two modules (2 x 16 lanes, 32-byte RDI chunks).
//  - "RFCTL_R2": RF-control lanes at MAX_RATE 2 (8 GT/s, 16-bit lane words, 32-byte chunks),
//    the partner of a MAX_RATE 1 die in the mixed-rate pair.
//  - "RFCTL_R3": RF-control lanes at MAX_RATE 3 (16 GT/s, 32-bit lane words, 64-byte chunks,
//    the 64-byte flit datapath's width).
// Any other name is passed to dnb_cfg_pkg::cfg_by_name ("BBDFE", "RFCTL").
package tb_phy_cfg_pkg;

  function automatic dnb_cfg_pkg::dnb_cfg_t cfg_by_name(string name);
    dnb_cfg_pkg::dnb_cfg_t c = dnb_cfg_pkg::DNB_CFG_RFCTL;
    case (name)
      "RFCTL_M4": c.NUM_MODULES = 4;
      "RFCTL_M2": c.NUM_MODULES = 2;
      "RFCTL_R2": begin
        c.MAX_RATE = 2;
        c.LANE_WORD_BITS = 16;
      end
      "RFCTL_R3": begin
        c.MAX_RATE = 3;
        c.LANE_WORD_BITS = 32;
      end
      default: c = dnb_cfg_pkg::cfg_by_name(name);
    endcase
    return c;
  endfunction

endpackage
