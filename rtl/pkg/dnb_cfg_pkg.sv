// dnb_cfg_pkg: configuration structure of Danube-D2D, the two shipped configurations, the
// derived widths and the elaboration-time parameter checks.
// Every unit takes one parameter `CFG` of type dnb_cfg_t and derives its widths from it through
// the functions below, so that widths cannot drift between units.
// No logic, no latency.
package dnb_cfg_pkg;

  // One configuration of the block. Field meanings are in the architecture section of the
  // specification (parameters and configurations).
  typedef struct packed {
    int unsigned PKG_ADVANCED;      // 1: 2.5D package (64-lane modules), 0: 2D
    int unsigned NUM_MODULES;       // 1, 2 or 4
    int unsigned LANES;             // data lanes per module: 16 or 64
    int unsigned SPARES;            // spare lanes per module
    int unsigned MAX_RATE;          // highest rate index: 1 = 4, 2 = 8, 3 = 16 GT/s
    int unsigned LANE_WORD_BITS;    // bits per lane per link clock at MAX_RATE
    int unsigned FDI_BYTES;         // flit datapath width: 64 or 256
    int unsigned AXI_DATA_BITS;     // AXI4 data width
    int unsigned AXI_ADDR_BITS;     // AXI4 address width
    int unsigned AXI_ID_BITS;       // AXI4 ID width of the subordinate port
    int unsigned STREAM_DATA_BITS;  // AXI4-Stream data width
    int unsigned STREAM_DEST_BITS;  // TDEST width
    int unsigned STREAM_USER_BITS;  // TUSER width per beat
    int unsigned RETRY_DEPTH;       // retry buffer depth in flits
    int unsigned OUTSTANDING;       // outstanding reads and writes, each way
    int unsigned DESKEW_DEPTH;      // deskew FIFO depth in lane words
    int unsigned CREDIT_SLOTS;      // receive buffer per credit class, in 16-byte slots
  } dnb_cfg_t;

  // Baseband-DFE: two modules of 64 lanes plus 4 spares at 8 GT/s, 256-byte flits.
  localparam dnb_cfg_t DNB_CFG_BBDFE = '{
      PKG_ADVANCED: 1,
      NUM_MODULES: 2,
      LANES: 64,
      SPARES: 4,
      MAX_RATE: 2,
      LANE_WORD_BITS: 16,
      FDI_BYTES: 256,
      AXI_DATA_BITS: 1024,
      AXI_ADDR_BITS: 48,
      AXI_ID_BITS: 8,
      STREAM_DATA_BITS: 1024,
      STREAM_DEST_BITS: 8,
      STREAM_USER_BITS: 8,
      RETRY_DEPTH: 64,
      OUTSTANDING: 64,
      DESKEW_DEPTH: 16,
      CREDIT_SLOTS: 512
  };

  // RF-control: one module of 16 lanes plus 2 spares at 4 GT/s, 64-byte flit datapath. Its
  // 128-slot pools cover the credit round trip of 68-byte flits (performance section: about
  // 119 cycles at 0.94 slots per cycle).
  localparam dnb_cfg_t DNB_CFG_RFCTL = '{
      PKG_ADVANCED: 0,
      NUM_MODULES: 1,
      LANES: 16,
      SPARES: 2,
      MAX_RATE: 1,
      LANE_WORD_BITS: 8,
      FDI_BYTES: 64,
      AXI_DATA_BITS: 256,
      AXI_ADDR_BITS: 48,
      AXI_ID_BITS: 8,
      STREAM_DATA_BITS: 256,
      STREAM_DEST_BITS: 8,
      STREAM_USER_BITS: 8,
      RETRY_DEPTH: 16,
      OUTSTANDING: 8,
      DESKEW_DEPTH: 8,
      CREDIT_SLOTS: 128
  };

  // Shipped configuration by name, for tools that set a top-level parameter from the command
  // line: "BBDFE" (Baseband-DFE) or "RFCTL" (RF-control). Another name gives an all-zero
  // configuration, which fails every elaboration check.
  function automatic dnb_cfg_t cfg_by_name(string name);
    if (name == "BBDFE") return DNB_CFG_BBDFE;
    if (name == "RFCTL") return DNB_CFG_RFCTL;
    return '0;
  endfunction

  localparam int unsigned SLOT_BITS = 128;  // one flit slot: 16 bytes
  localparam int unsigned SLOT_BYTES = 16;
  localparam int unsigned SEQ_BITS = 8;  // flit sequence number
  localparam int unsigned CRED_CNT_BITS = 12;  // cumulative credit count, modulo 4096
  localparam int unsigned RATE_BITS = 2;  // rate index of the ladder
  localparam int unsigned MAX_MODULES = 4;  // widest module count of any configuration

  // Derived values ------------------------------------------------------------------------------
  function automatic int unsigned phy_lanes(dnb_cfg_t c);
    return c.LANES + c.SPARES;
  endfunction

  function automatic int unsigned rdi_bytes(dnb_cfg_t c);
    return c.NUM_MODULES * c.LANES * c.LANE_WORD_BITS / 8;
  endfunction

  function automatic int unsigned lane_word_bytes(dnb_cfg_t c);
    return c.LANE_WORD_BITS / 8;
  endfunction

  function automatic int unsigned beat_slots(dnb_cfg_t c);
    return c.AXI_DATA_BITS / SLOT_BITS;
  endfunction

  // Widest flit this configuration carries: 256 bytes with a 256-byte datapath, else 68.
  function automatic int unsigned flit_max_bytes(dnb_cfg_t c);
    return (c.FDI_BYTES == 256) ? 256 : 68;
  endfunction

  function automatic bit fmt256_supported(dnb_cfg_t c);
    return c.FDI_BYTES == 256;
  endfunction

  // Slots of the widest flit: 15 in the 256-byte flit, 4 in the 68-byte flit.
  function automatic int unsigned flit_slots(dnb_cfg_t c);
    return (c.FDI_BYTES == 256) ? 15 : 4;
  endfunction

  // Tags of each direction kept for exclusive pairs (an exclusive read and its write take the
  // same tag value), besides the OUTSTANDING tags that serve ordinary IDs: tags 0 to
  // OUTSTANDING-1 are ordinary, OUTSTANDING to OUTSTANDING+EXCL_TAGS-1 the pins.
  localparam int unsigned EXCL_TAGS = 2;

  // AXI clock cycles an exclusive read of an ID without a pin may wait for one in the tracker's
  // request register; after them it is sent as an ordinary read (ARLOCK 0, answered OKAY).
  localparam int unsigned EXCL_WAIT = 1024;

  // Tags of each direction: OUTSTANDING ordinary ones and EXCL_TAGS pins, so that OUTSTANDING
  // requests of distinct IDs are in flight each way.
  function automatic int unsigned tag_count(dnb_cfg_t c);
    return c.OUTSTANDING + EXCL_TAGS;
  endfunction

  // Width of a tag: the manager port's AXI ID and the low bits of a header's 8-bit tag field.
  function automatic int unsigned tag_bits(dnb_cfg_t c);
    return $clog2(tag_count(c));
  endfunction

  function automatic int unsigned strb_slots(dnb_cfg_t c);
    return (c.AXI_DATA_BITS / 8 + 119) / 120;
  endfunction

  function automatic bit is_pow2(int unsigned v);
    return (v != 0) && ((v & (v - 1)) == 0);
  endfunction

  // Elaboration-time checks: returns 0 when every rule holds. Units call it as
  //   if (dnb_cfg_pkg::cfg_errors(CFG) != 0) begin : g_cfg_err $error(...); end
  // and also evaluate cfg_rule() per rule to print which one failed.
  localparam int unsigned NUM_CFG_RULES = 18;

  // The receive gearbox's flit-size rules (adapter section), mirrored here so that this check
  // rejects every configuration a unit rejects.
  function automatic bit gearbox_ok(dnb_cfg_t c, bit chunk_queue_rule);
    int unsigned fmax;
    int unsigned ring_flit;
    bit          bypass_ok;
    bit          small_flits;
    fmax        = flit_max_bytes(c);
    bypass_ok   = (fmax == rdi_bytes(c));
    ring_flit   = bypass_ok ? 68 : fmax;
    small_flits = (ring_flit / 4 <= rdi_bytes(c) / 4);
    if (chunk_queue_rule) begin
      return !(small_flits && ((ring_flit != 68) || (fmt256_supported(c) && !bypass_ok)));
    end
    return !(!small_flits && (68 / 4 <= rdi_bytes(c) / 4));
  endfunction

  function automatic bit cfg_rule(dnb_cfg_t c, int unsigned r);
    case (r)
      0: return c.NUM_MODULES inside {1, 2, 4};
      1: return c.LANES inside {16, 64};
      2: return (c.LANES == 64) == (c.PKG_ADVANCED == 1);
      3: return c.SPARES >= 1 && c.SPARES <= c.LANES / 8;
      4: return c.MAX_RATE inside {1, 2, 3};
      5: return c.LANE_WORD_BITS == (4 << c.MAX_RATE);
      6: return c.FDI_BYTES inside {64, 256};
      7: return (rdi_bytes(c) % 4 == 0) && (rdi_bytes(c) <= c.FDI_BYTES);
      8:
      return (c.AXI_DATA_BITS == c.STREAM_DATA_BITS) && (c.AXI_DATA_BITS inside {256, 512, 1024})
                && (c.AXI_DATA_BITS / 8 <= c.FDI_BYTES);
      9: return c.AXI_ADDR_BITS >= 32 && c.AXI_ADDR_BITS <= 48;
      10: return is_pow2(c.RETRY_DEPTH) && c.RETRY_DEPTH >= 8 && c.RETRY_DEPTH <= 64;
      11: return is_pow2(c.OUTSTANDING) && c.OUTSTANDING >= 4 && c.OUTSTANDING <= 64;
      12: return is_pow2(c.DESKEW_DEPTH) && c.DESKEW_DEPTH >= 4 && c.DESKEW_DEPTH <= 32;
      13:
      return is_pow2(
          c.CREDIT_SLOTS
      ) && c.CREDIT_SLOTS >= 4 * beat_slots(
          c
      ) + 16 && c.CREDIT_SLOTS <= 2048;
      14: return c.NUM_MODULES * phy_lanes(c) <= 256;
      15: return gearbox_ok(c, 1'b1);
      16: return gearbox_ok(c, 1'b0);
      // 32-bit lane words at 16 GT/s: NUM_MODULES * LANES * 4 bytes per link clock on the RDI
      // (64 per 16-lane module), which must fit the flit datapath.
      17: return (c.MAX_RATE != 3) || (rdi_bytes(c) <= c.FDI_BYTES);
      default: return 1'b1;
    endcase
  endfunction

  function automatic int unsigned cfg_errors(dnb_cfg_t c);
    int unsigned n = 0;
    for (int unsigned r = 0; r < NUM_CFG_RULES; r++) begin
      if (!cfg_rule(c, r)) n++;
    end
    return n;
  endfunction

endpackage
