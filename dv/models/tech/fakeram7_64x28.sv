// fakeram7_64x28: simulation model of the ASAP7 one-port RAM macro of this name (64 words x
// 28 bits), for simulating a synthesized netlist; synthesis uses the platform's LEF and Liberty.
//
// Function: one access per clock while ce_in is high: a write (we_in high) stores wd_in, a read
//   (we_in low) loads the word at addr_in into rd_out. No write mask and no reset.
// Latency: read data on rd_out one cycle after the read. rd_out holds while ce_in is low (the
//   usual behaviour of a compiled SRAM; the platform gives no behaviour) and is X after a write.
//   With DNB_MACRO_X_UNREAD defined it is X after every cycle without a read instead.
// Handshakes: none.
module fakeram7_64x28 (
    // Clock
    input  logic        clk,
    // Access port
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);

  logic [27:0] mem[0:63];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

`ifdef DNB_MACRO_X_UNREAD
  // A macro without the hold: X on the read data after a cycle without a read.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end
`else
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
`endif

endmodule
