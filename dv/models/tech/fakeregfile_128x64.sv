// fakeregfile_128x64: simulation model of the ASAP7 two-port register-file macro of this name
// (128 words x 64 bits), for simulating a synthesized netlist; synthesis uses the platform's LEF
// and Liberty.
//
// Function: one write port (wclk, wen_in, waddr_in, wdata_in, per-bit wmask_in: a 1 writes the
//   bit) and one read port (rclk, ren_in, raddr_in, rdata_out). No reset.
// Latency: read data on rdata_out one rclk cycle after ren_in; rdata_out holds while ren_in is
//   low (with DNB_MACRO_X_UNREAD defined it is X then, as in the platform's model). With one
//   clock on both ports, a read of the word being written returns the old word.
// Handshakes: none.
module fakeregfile_128x64 (
    // Write port
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    // Read port
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[0:127];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

`ifdef DNB_MACRO_X_UNREAD
  // The platform's own model: X on the read data after a cycle without a read.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end
`else
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end
`endif

endmodule
