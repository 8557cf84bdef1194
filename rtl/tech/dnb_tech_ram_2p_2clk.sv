// dnb_tech_ram_2p_2clk: two-port synchronous RAM with a write clock and a read clock (one
// clock or two unrelated clocks), technology wrapper.
//
// Function: WIDTH x DEPTH words; one write (we_i, on wr_clk_i) and one registered read (re_i,
//   on rd_clk_i) per cycle of each clock. No reset; contents and rdata_o undefined until used.
// Latency: read data on rdata_o one rd_clk_i cycle after re_i; rdata_o holds until the next
//   read (the macros must hold their read data; READ_HOLD adds a hold register in front of
//   macros that do not, common cells section, RAM read data). With one clock on both ports, a
//   read and a write of one address in one cycle return the old word. With two clocks the
//   caller never reads a word in the write clock cycle that writes it (a crossing FIFO reads a
//   word only after its write pointer has crossed).
// Handshakes: none; the caller keeps both addresses below DEPTH (asserted in the checker).
// Implementation: in simulation a flop array standing in for a macro (with DNB_MACRO_X_UNREAD
//   it drives X after a cycle without a read, as such a macro may). In synthesis, the ASAP7
//   fakeregfile macros (write and registered read port on separate clocks) where
//   dnb_tech_pkg::use_macros says so, else a flop array with a registered read. The macro size
//   follows dnb_tech_pkg::best_macro; a grid COLS wide and ROWS deep, the upper address bits
//   select the row written and the row read, and the row of a read is registered on rd_clk_i
//   to steer its data one cycle later. Address and enable reach the macro pins through the row
//   decode only.
module dnb_tech_ram_2p_2clk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    // Hold register on the read data, for macros whose read data is not held (default off).
    parameter bit READ_HOLD = dnb_tech_pkg::RAM_READ_HOLD,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // Write port (wr_clk_i domain)
    input  logic                wr_clk_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   WIDTH-1:0] wdata_i,
    // Read port (rd_clk_i domain)
    input  logic                rd_clk_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   WIDTH-1:0] rdata_o
);

  if (WIDTH < 1) begin : g_chk_width
    $error("dnb_tech_ram_2p_2clk: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_chk_depth
    $error("dnb_tech_ram_2p_2clk: DEPTH must be at least 2");
  end

`ifdef SYNTHESIS
  localparam bit UseMacros = dnb_tech_pkg::use_macros(1'b1, WIDTH, DEPTH);
  // Flops hold their read data: the hold register is for macros only.
  localparam bit AddHold = READ_HOLD && UseMacros;
`else
  localparam bit UseMacros = 1'b0;
  // The simulation array stands in for a macro.
  localparam bit AddHold = READ_HOLD;
`endif

  logic [WIDTH-1:0] ram_rdata;

  if (UseMacros) begin : g_macro
    localparam int unsigned MacroSel = dnb_tech_pkg::best_macro(1'b1, WIDTH, DEPTH);
    localparam int unsigned MacroWords = dnb_tech_pkg::macro_words(1'b1, MacroSel);
    localparam int unsigned MacroBits = dnb_tech_pkg::macro_bits(1'b1, MacroSel);
    localparam int unsigned MacroAddrBits = $clog2(MacroWords);
    localparam int unsigned Cols = (WIDTH + MacroBits - 1) / MacroBits;
    localparam int unsigned Rows = (DEPTH + MacroWords - 1) / MacroWords;
    localparam int unsigned PadBits = Cols * MacroBits - WIDTH;
    localparam int unsigned RowBits = (Rows > 1) ? AddrBits - MacroAddrBits : 1;

    logic [Cols*MacroBits-1:0]                     wdata_padded;
    logic [          Rows-1:0][Cols*MacroBits-1:0] row_rdata;
    logic [ MacroAddrBits-1:0]                     macro_waddr;
    logic [ MacroAddrBits-1:0]                     macro_raddr;
    logic [       RowBits-1:0]                     wr_row_sel;
    logic [       RowBits-1:0]                     rd_row_sel;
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
      assign macro_waddr = waddr_i[MacroAddrBits-1:0];
      assign macro_raddr = raddr_i[MacroAddrBits-1:0];
    end else begin : g_addr_extend
      assign macro_waddr = {{(MacroAddrBits - AddrBits) {1'b0}}, waddr_i};
      assign macro_raddr = {{(MacroAddrBits - AddrBits) {1'b0}}, raddr_i};
    end

    if (Rows > 1) begin : g_row_sel
      assign wr_row_sel = waddr_i[AddrBits-1:MacroAddrBits];
      assign rd_row_sel = raddr_i[AddrBits-1:MacroAddrBits];
    end else begin : g_row_single
      assign wr_row_sel = 1'b0;
      assign rd_row_sel = 1'b0;
    end

    // The row of the last read steers ram_rdata until the next read.
    always_ff @(posedge rd_clk_i) begin
      if (re_i) begin
        rd_row_q <= rd_row_sel;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (wr_row_sel == RowBits'(row));
      assign row_re = re_i && (rd_row_sel == RowBits'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        dnb_tech_ram_2p_macro #(
            .WORDS(MacroWords),
            .BITS (MacroBits)
        ) u_tile (
            .wr_clk_i(wr_clk_i),
            .we_i    (row_we),
            .waddr_i (macro_waddr),
            .wdata_i (wdata_padded[col*MacroBits+:MacroBits]),
            .rd_clk_i(rd_clk_i),
            .re_i    (row_re),
            .raddr_i (macro_raddr),
            .rdata_o (row_rdata[row][col*MacroBits+:MacroBits])
        );
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge wr_clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Non-blocking update: with one clock, a read of the word being written returns the old
    // word. With two clocks this register takes mem_q from the write clock: the caller's
    // protocol keeps the word stable for the path (bounded in the SDC).
`ifdef DNB_MACRO_X_UNREAD
    // Simulation of a macro that drives X on its read data after a cycle without a read.
    always_ff @(posedge rd_clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end else begin
        rdata_q <= 'x;
      end
    end
`else
    always_ff @(posedge rd_clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end
`endif

    assign ram_rdata = rdata_q;
  end

  if (AddHold) begin : g_hold
    dnb_tech_ram_hold #(
        .WIDTH(WIDTH)
    ) u_hold (
        .clk_i      (rd_clk_i),
        .re_i       (re_i),
        .ram_rdata_i(ram_rdata),
        .rdata_o    (rdata_o)
    );
  end else begin : g_no_hold
    assign rdata_o = ram_rdata;
  end

endmodule
