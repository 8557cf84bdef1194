// dnb_tech_ram_1p_macro: one ASAP7 one-port RAM macro, chosen by its size.
//
// Function: instantiates fakeram7_<WORDS>x<BITS> with the macro's own port names (clk,
//   ce_in, we_in, addr_in, wd_in, rd_out, from the platform's Liberty and LEF files). Used only
//   by dnb_tech_ram_1p under SYNTHESIS, as one tile of a larger array.
// Latency: read data on rdata_o one cycle after ce_i with we_i low. The macro has no write
//   mask and gives no defined read data after a write.
// Handshakes: none; ce_i enables the access.
module dnb_tech_ram_1p_macro #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS = 256,
    localparam int unsigned AddrBits = $clog2(WORDS)
) (
    // Macro clock
    input  logic                clk_i,
    // Access: enable, write enable, address, write data, read data
    input  logic                ce_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [    BITS-1:0] wdata_i,
    output logic [    BITS-1:0] rdata_o
);

  // The size pair selects the macro; an unknown pair stops elaboration.
  localparam int unsigned SizeKey = WORDS * 1000 + BITS;

  case (SizeKey)
    64256: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    256256: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    128064: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    256032: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    256034: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    2048039: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    64021: begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    64025: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    64028: begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_chk_size
      $error("dnb_tech_ram_1p_macro: no ASAP7 one-port macro of this WORDS x BITS");
    end
  endcase

endmodule
