// dnb_flit_if: one flit per transfer inside the adapter, link clock, valid/ready (valid holds
// with stable payload until ready; receive-side users tie ready high and never stall).
//  - flit: FLIT_MAX_BYTES bytes; a 68-byte flit sits in the low 68 bytes, upper bytes zero.
//  - fmt: the format in force (dnb_pkg::fmt_e), constant while the link is ACTIVE.
//  - bad: receive side only, the flit failed its CRC check or framing (set by the CRC checker,
//    consumed by the retry engine; never passed to the unpacker).
//  - replay: transmit side only, the flit is a replay read from the retry buffer.
interface dnb_flit_if #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned FLIT_BITS = 8 * dnb_cfg_pkg::flit_max_bytes(CFG);

  logic                          valid;
  logic                          ready;
  logic          [FLIT_BITS-1:0] flit;
  dnb_pkg::fmt_e                 fmt;
  logic                          bad;
  logic                          replay;

  modport src(output valid, flit, fmt, bad, replay, input ready);
  modport dst(input valid, flit, fmt, bad, replay, output ready);
  modport monitor(input valid, ready, flit, fmt, bad, replay);
endinterface
