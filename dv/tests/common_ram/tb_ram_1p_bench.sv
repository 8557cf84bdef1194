// One configuration of the one-port RAM test: dnb_tech_ram_1p against an array model.
// Random reads, writes and idle cycles, with a write burst first so that most reads find a word.
// A read returns the word one cycle later and rdata_o holds it through idle cycles until the
// next access; after a write rdata_o is undefined and is not checked. Reads of never-written
// words are not checked (the RAM has no reset).
module tb_ram_1p_bench #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned CYCLES = 8000
) (
    output logic done_o  // this configuration has finished
);
  import dnb_dv_pkg::*;

  localparam int unsigned ADDR_BITS = $clog2(DEPTH);

  logic                 clk;
  logic                 req;
  logic                 we;
  logic [ADDR_BITS-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  dnb_tech_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  dnb_dv_watchdog #(
      .MAX_CYCLES(CYCLES + 2 * DEPTH + 1000),
      .NAME      ("common_ram")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done_o)
  );

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  dnb_dv_report             rpt;
  logic         [WIDTH-1:0] model           [DEPTH];
  bit                       written         [DEPTH];
  // Expected rdata_o while it must hold a read word.
  bit                       exp_known;
  logic         [WIDTH-1:0] exp_data;
  int unsigned              n_reads_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] w;
    logic [     31:0] r;
    r = '0;
    for (int b = 0; b < WIDTH; b++) begin
      if (b % 32 == 0) r = $urandom;
      w[b] = r[b%32];
    end
    return w;
  endfunction

  initial begin
    logic [ADDR_BITS-1:0] a;
    int unsigned kind;
    rpt = new($sformatf("ram_1p WIDTH=%0d DEPTH=%0d (%0d bits)", WIDTH, DEPTH, WIDTH * DEPTH));
    done_o = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    exp_known = 1'b0;
    exp_data = '0;
    n_reads_checked = 0;
    for (int i = 0; i < DEPTH; i++) written[i] = 1'b0;
    for (int unsigned cyc = 0; cyc < CYCLES + DEPTH; cyc++) begin
      @(posedge clk);
      // rdata_o of the cycle that ends here: the word of the last read, if no write came since.
      if (exp_known) begin
        rpt.check(rdata == exp_data, $sformatf("rdata_o=%h, expected %h", rdata, exp_data));
        n_reads_checked++;
      end
      // Apply the access sampled at this edge to the model.
      if (req && we) begin
        model[addr] = wdata;
        written[addr] = 1'b1;
        exp_known = 1'b0;
      end else if (req) begin
        exp_known = written[addr];
        exp_data  = model[addr];
      end
      // Next access: a write burst over the first DEPTH cycles, then a random mix.
      a = ADDR_BITS'($urandom_range(DEPTH - 1, 0));
      kind = $urandom_range(99, 0);
      if (cyc < DEPTH) kind = 0;
      req <= (kind < 80);
      we <= (kind < 35);
      addr <= a;
      wdata <= random_word();
    end
    req <= 1'b0;
    @(posedge clk);
    rpt.check(n_reads_checked > CYCLES / 4, $sformatf("too few checked reads: %0d", n_reads_checked
              ));
    rpt.summary();
    done_o = 1'b1;
  end
endmodule
