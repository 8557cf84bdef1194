// dnb_crc_check_chk: assertions for dnb_crc_check, bound from dnb_adapter_bind.
//
// Checks: out.valid exactly one cycle after in.valid (no backpressure, no loss); bad is 0
//   (the verdict is the retry receiver's); a Raw flit has no syndrome and no framing mark; at
//   68 bytes the syndrome fits the 16-bit CRC; outputs are never unknown after reset.
// Latency and handshakes: none; input-only module.
module dnb_crc_check_chk (
    // Clock and reset of the checked CRC check
    input logic                                      clk_i,
    input logic                                      rst_ni,
    // Input and the check result
    input logic                                      in_valid,
    input logic                                      out_valid,
    input dnb_pkg::fmt_e                             out_fmt,
    input logic                                      out_bad,
    input logic                                      out_frame_bad,
    input logic          [dnb_pkg::CRC_MAX_BITS-1:0] out_syndrome
);
  a_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 out_valid == $past(in_valid))
  else $error("dnb_crc_check: out.valid not one cycle after in.valid");

  a_bad_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> !out_bad)
  else $error("dnb_crc_check: bad set (the check leaves the verdict to the retry receiver)");

  a_raw_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && (out_fmt == dnb_pkg::FMT_RAW) |-> !out_frame_bad && (out_syndrome == '0))
  else $error("dnb_crc_check: a Raw flit with a syndrome or a framing mark");

  a_syndrome16 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && (out_fmt == dnb_pkg::FMT_68) |->
      (out_syndrome[dnb_pkg::CRC_MAX_BITS-1:dnb_pkg::CRC16_BITS] == '0))
  else $error("dnb_crc_check: a 68-byte syndrome wider than the CRC-16");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> !$isunknown(
      {out_bad, out_frame_bad, out_syndrome}
  ))
  else $error("dnb_crc_check: unknown check result");
endmodule
