// dnb_flit_if: one flit per transfer inside the adapter, link clock, valid/ready (valid holds
// with stable payload until ready; receive-side users tie ready high and never stall).
//  - flit: FLIT_MAX_BYTES bytes; a 68-byte flit sits in the low 68 bytes, upper bytes zero.
//  - fmt: the format in force (dnb_pkg::fmt_e), constant while the link is ACTIVE.
//  - bad: receive side only. From the RX gearbox: the framing mark (a flit was lost before this
//    one). From the CRC checker: 0 (the retry receiver judges frame_bad and syndrome). Never
//    passed to the unpacker.
//  - frame_bad, syndrome: CRC checker output only: the framing mark, and the computed CRC XOR
//    the received CRC field (zero-extended at 68 bytes, zero in Raw), which the retry receiver
//    compares with the sequence term of a DATA flit. Unused elsewhere.
//  - replay: transmit side only, the flit is a replay read from the retry buffer.
interface dnb_flit_if #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned FLIT_BITS = 8 * dnb_cfg_pkg::flit_max_bytes(CFG);

  logic                                      valid;
  logic                                      ready;
  logic          [            FLIT_BITS-1:0] flit;
  dnb_pkg::fmt_e                             fmt;
  logic                                      bad;
  logic                                      replay;
  logic                                      frame_bad;
  logic          [dnb_pkg::CRC_MAX_BITS-1:0] syndrome;

  modport src(output valid, flit, fmt, bad, replay, input ready);
  modport dst(input valid, flit, fmt, bad, replay, output ready);
  // The CRC checker's output and the retry receiver's input carry the syndrome as well.
  modport chk_src(output valid, flit, fmt, bad, replay, frame_bad, syndrome, input ready);
  modport chk_dst(input valid, flit, fmt, bad, replay, frame_bad, syndrome, output ready);
  modport monitor(input valid, ready, flit, fmt, bad, replay, frame_bad, syndrome);
endinterface
