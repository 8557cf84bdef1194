// dnb_tech_ram_2p_macro: one ASAP7 two-port register-file macro, chosen by its size.
//
// Function: instantiates fakeregfile_<WORDS>x<BITS> with the macro's own port names (wclk,
//   wen_in, waddr_in, wdata_in, wmask_in, rclk, ren_in, raddr_in, rdata_out, from the
//   platform's Liberty and LEF files). The write port runs on wr_clk_i, the read port on
//   rd_clk_i (one clock or two unrelated clocks); the write mask is tied to all ones (whole-word
//   writes). Used only by dnb_tech_ram_2p_2clk under SYNTHESIS.
// Latency: read data on rdata_o one rd_clk_i cycle after re_i.
// Handshakes: none; we_i and re_i enable the accesses.
module dnb_tech_ram_2p_macro #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS = 64,
    localparam int unsigned AddrBits = $clog2(WORDS)
) (
    // Write port
    input  logic                wr_clk_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [    BITS-1:0] wdata_i,
    // Read port
    input  logic                rd_clk_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [    BITS-1:0] rdata_o
);

  localparam int unsigned SizeKey = WORDS * 1000 + BITS;
  localparam logic [BITS-1:0] FullMask = {BITS{1'b1}};

  case (SizeKey)
    32046: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (wr_clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (FullMask),
          .rclk     (rd_clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
    64064: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (wr_clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (FullMask),
          .rclk     (rd_clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
    128064: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (wr_clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (FullMask),
          .rclk     (rd_clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
    default:
    begin : g_chk_size
      $error("dnb_tech_ram_2p_macro: no ASAP7 two-port macro of this WORDS x BITS");
    end
  endcase

endmodule
