// dnb_tech_ram_hold: read-data hold register behind a RAM macro whose read data is not held.
//
// Function: rdata_o is the RAM's read data in the cycle after a read (re_i) and the word of
//   the last read in every other cycle, so the RAM wrappers keep their promise that the read
//   data holds until the next read even on a macro that drives X (or anything) on its read
//   port after a cycle without a read. The wrappers instantiate it only with READ_HOLD.
// Latency: none added; a multiplexer after the macro's output on the read path, and one
//   register of WIDTH bits loaded in the cycle after each read (its enable is the registered
//   read enable).
// Handshakes: none. No reset: the registered read enable is defined from the first cycle
//   after the first clock, and the held word is undefined until the first read, as the RAM's.
module dnb_tech_ram_hold #(
    parameter int unsigned WIDTH = 32
) (
    // Read clock of the RAM
    input  logic             clk_i,
    // Read enable of the RAM (the cycle of the read)
    input  logic             re_i,
    // Read data of the RAM (valid in the cycle after a read)
    input  logic [WIDTH-1:0] ram_rdata_i,
    // Read data, held until the next read
    output logic [WIDTH-1:0] rdata_o
);

  if (WIDTH < 1) begin : g_chk_width
    $error("dnb_tech_ram_hold: WIDTH must be at least 1");
  end

  logic             read_q;
  logic [WIDTH-1:0] hold_q;

  always_ff @(posedge clk_i) begin
    read_q <= re_i;
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      hold_q <= ram_rdata_i;
    end
  end

  assign rdata_o = read_q ? ram_rdata_i : hold_q;

endmodule
