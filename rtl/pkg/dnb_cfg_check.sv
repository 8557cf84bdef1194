// dnb_cfg_check: elaboration-time check of a Danube-D2D configuration, one message per rule.
// Instantiated (with no ports) by every unit's top module and by dnb_d2d_top.
// No logic, no latency.
module dnb_cfg_check #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) ();
  import dnb_cfg_pkg::*;

  if (!cfg_rule(CFG, 0)) begin : g_modules
    $error("dnb_cfg: NUM_MODULES must be 1, 2 or 4");
  end
  if (!cfg_rule(CFG, 1)) begin : g_lanes
    $error("dnb_cfg: LANES must be 16 or 64");
  end
  if (!cfg_rule(CFG, 2)) begin : g_pkg
    $error("dnb_cfg: LANES must be 64 exactly when PKG_ADVANCED is 1");
  end
  if (!cfg_rule(CFG, 3)) begin : g_spares
    $error("dnb_cfg: SPARES must be from 1 to LANES/8");
  end
  if (!cfg_rule(CFG, 4)) begin : g_rate
    $error("dnb_cfg: MAX_RATE must be 1 (4 GT/s), 2 (8 GT/s) or 3 (16 GT/s)");
  end
  if (!cfg_rule(CFG, 5)) begin : g_word
    $error("dnb_cfg: LANE_WORD_BITS must be 4 << MAX_RATE (2 bits per lane per clock per GT/s)");
  end
  if (!cfg_rule(CFG, 6)) begin : g_fdi
    $error("dnb_cfg: FDI_BYTES must be 64 or 256");
  end
  if (!cfg_rule(CFG, 7)) begin : g_rdi
    $error("dnb_cfg: RDI_BYTES must be a multiple of 4 and at most FDI_BYTES");
  end
  if (!cfg_rule(CFG, 8)) begin : g_axi
    $error("dnb_cfg: AXI and stream data widths must be equal, 256/512/1024, <= FDI_BYTES*8");
  end
  if (!cfg_rule(CFG, 9)) begin : g_addr
    $error("dnb_cfg: AXI_ADDR_BITS must be from 32 to 48");
  end
  if (!cfg_rule(CFG, 10)) begin : g_retry
    $error("dnb_cfg: RETRY_DEPTH must be a power of two from 8 to 64");
  end
  if (!cfg_rule(CFG, 11)) begin : g_outst
    $error("dnb_cfg: OUTSTANDING must be a power of two from 4 to 64");
  end
  if (!cfg_rule(CFG, 12)) begin : g_deskew
    $error("dnb_cfg: DESKEW_DEPTH must be a power of two from 4 to 32");
  end
  if (!cfg_rule(CFG, 13)) begin : g_credit
    $error("dnb_cfg: CREDIT_SLOTS must be a power of two, >= 4*BEAT_SLOTS+16, <= 2048");
  end
  if (!cfg_rule(CFG, 14)) begin : g_lane_sel
    $error("dnb_cfg: NUM_MODULES*PHY_LANES must be at most 256 (8-bit LANE_SEL)");
  end
  if (!cfg_rule(CFG, 15)) begin : g_gearbox_chunk
    $error("dnb_cfg: 256-byte flits on RDI chunks between 68 and 256 bytes are unsupported");
  end
  if (!cfg_rule(CFG, 16)) begin : g_gearbox_acc
    $error("dnb_cfg: 68-byte flits must be larger than an RDI chunk or fit the chunk queue");
  end
  if (!cfg_rule(CFG, 17)) begin : g_rate16
    // 16 GT/s carries 32-bit lane words: a 16-lane module alone fills a 64-byte datapath.
    $error("dnb_cfg: MAX_RATE 3 (32-bit lane words) needs NUM_MODULES*LANES*4 <= FDI_BYTES");
  end
endmodule
