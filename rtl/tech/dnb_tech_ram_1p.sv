// dnb_tech_ram_1p: one-port synchronous RAM, technology wrapper.
//
// Function: WIDTH x DEPTH words, one access per cycle: a read (req_i, !we_i) or a write
//   (req_i, we_i). No reset; the contents and rdata_o are undefined until written or read.
// Latency: read data on rdata_o one cycle after the read; rdata_o then holds while there is
//   no access (the macros must hold it; READ_HOLD adds a hold register in front of macros that
//   do not, and then rdata_o holds until the next read). After a write rdata_o is undefined
//   (the macros have no write-through); the simulation model drives X there so that a design
//   relying on it shows up in simulation, and with DNB_MACRO_X_UNREAD defined also after a
//   cycle without an access, as a macro without the hold may.
// Handshakes: none; the caller keeps addr_i below DEPTH (asserted in the checker).
// Implementation: in simulation a flop array. In synthesis, a grid of ASAP7 fakeram7 one-port
//   macros where dnb_tech_pkg::use_macros says so (always above 4096 bits), else a flop array.
//   The macro size is dnb_tech_pkg::best_macro (least area within a bound on the macro count),
//   the grid is COLS macros wide and ROWS macros deep, and the upper address bits select the
//   row (the row of a read is registered to steer the read data one cycle later).
module dnb_tech_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    // Hold register on the read data, for macros whose read data is not held (default off).
    parameter bit READ_HOLD = dnb_tech_pkg::RAM_READ_HOLD,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // Clock
    input  logic                clk_i,
    // Access port: enable, write enable, address, write data, read data
    input  logic                req_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   WIDTH-1:0] wdata_i,
    output logic [   WIDTH-1:0] rdata_o
);

  if (WIDTH < 1) begin : g_chk_width
    $error("dnb_tech_ram_1p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_chk_depth
    $error("dnb_tech_ram_1p: DEPTH must be at least 2");
  end

`ifdef SYNTHESIS
  // Macros above the flow's plain-memory limit, or where they take less area (dnb_tech_pkg).
  localparam bit UseMacros = dnb_tech_pkg::use_macros(1'b0, WIDTH, DEPTH);
  // Flops hold their read data: the hold register is for macros only.
  localparam bit AddHold = READ_HOLD && UseMacros;
`else
  localparam bit UseMacros = 1'b0;
  // The simulation array stands in for a macro.
  localparam bit AddHold = READ_HOLD;
`endif

  logic [WIDTH-1:0] ram_rdata;

  if (UseMacros) begin : g_macro
    localparam int unsigned MacroSel = dnb_tech_pkg::best_macro(1'b0, WIDTH, DEPTH);
    localparam int unsigned MacroWords = dnb_tech_pkg::macro_words(1'b0, MacroSel);
    localparam int unsigned MacroBits = dnb_tech_pkg::macro_bits(1'b0, MacroSel);
    localparam int unsigned MacroAddrBits = $clog2(MacroWords);
    localparam int unsigned Cols = (WIDTH + MacroBits - 1) / MacroBits;
    localparam int unsigned Rows = (DEPTH + MacroWords - 1) / MacroWords;
    localparam int unsigned PadBits = Cols * MacroBits - WIDTH;
    localparam int unsigned RowBits = (Rows > 1) ? AddrBits - MacroAddrBits : 1;

    logic [Cols*MacroBits-1:0]                     wdata_padded;
    logic [          Rows-1:0][Cols*MacroBits-1:0] row_rdata;
    logic [ MacroAddrBits-1:0]                     macro_addr;
    logic [       RowBits-1:0]                     row_sel;
    logic [       RowBits-1:0]                     rd_row_q;

    if (PadBits > 0) begin : g_pad
      logic [PadBits-1:0] rdata_pad_unused;

      assign wdata_padded = {{PadBits{1'b0}}, wdata_i};
      assign {rdata_pad_unused, ram_rdata} = row_rdata[rd_row_q];
    end else begin : g_nopad
      assign wdata_padded = wdata_i;
      assign ram_rdata = row_rdata[rd_row_q];
    end

    if (AddrBits >= MacroAddrBits) begin : g_addr_slice
      assign macro_addr = addr_i[MacroAddrBits-1:0];
    end else begin : g_addr_extend
      assign macro_addr = {{(MacroAddrBits - AddrBits) {1'b0}}, addr_i};
    end

    if (Rows > 1) begin : g_row_sel
      assign row_sel = addr_i[AddrBits-1:MacroAddrBits];
    end else begin : g_row_single
      assign row_sel = 1'b0;
    end

    // The row of the last read steers ram_rdata until the next read, like the macros' outputs.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rd_row_q <= row_sel;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_ce;

      assign row_ce = req_i && (row_sel == RowBits'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        dnb_tech_ram_1p_macro #(
            .WORDS(MacroWords),
            .BITS (MacroBits)
        ) u_tile (
            .clk_i  (clk_i),
            .ce_i   (row_ce),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_padded[col*MacroBits+:MacroBits]),
            .rdata_o(row_rdata[row][col*MacroBits+:MacroBits])
        );
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    // The macros have no write-through: after a write the read data is undefined, and the
    // simulation model shows it as X so that a design relying on it fails in simulation.
`ifdef SYNTHESIS
    localparam bit XAfterWrite = 1'b0;
`else
    localparam bit XAfterWrite = 1'b1;
`endif

`ifdef DNB_MACRO_X_UNREAD
    // Simulation of a macro that drives X on its read data after a cycle without a read.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end else begin
        rdata_q <= 'x;
      end
    end

    logic unused_x_after_write;
    assign unused_x_after_write = XAfterWrite;
`else
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end else if (XAfterWrite && req_i && we_i) begin
        rdata_q <= 'x;
      end
    end
`endif

    assign ram_rdata = rdata_q;
  end

  if (AddHold) begin : g_hold
    dnb_tech_ram_hold #(
        .WIDTH(WIDTH)
    ) u_hold (
        .clk_i      (clk_i),
        .re_i       (req_i && !we_i),
        .ram_rdata_i(ram_rdata),
        .rdata_o    (rdata_o)
    );
  end else begin : g_no_hold
    assign rdata_o = ram_rdata;
  end

endmodule
