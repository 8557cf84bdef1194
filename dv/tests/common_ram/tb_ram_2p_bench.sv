// One configuration of the two-port RAM test: dnb_tech_ram_2p against an array model.
// Random writes and reads on both ports, often to the same address in the same cycle. Read data
// is checked one cycle after re_i; a read and a write of the same address in the same cycle
// return the old word. Reads of never-written words are not checked (the RAM has no reset).
module tb_ram_2p_bench #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned CYCLES = 8000
) (
    output logic done_o  // this configuration has finished
);
  import dnb_dv_pkg::*;

  localparam int unsigned ADDR_BITS = $clog2(DEPTH);

  logic                 clk;
  logic                 we;
  logic [ADDR_BITS-1:0] waddr;
  logic [    WIDTH-1:0] wdata;
  logic                 re;
  logic [ADDR_BITS-1:0] raddr;
  logic [    WIDTH-1:0] rdata;

  dnb_tech_ram_2p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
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
  bit                       exp_known;
  logic         [WIDTH-1:0] exp_data;
  int unsigned              n_reads_checked;
  int unsigned              n_collisions;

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
    logic [ADDR_BITS-1:0] wa;
    logic [ADDR_BITS-1:0] ra;
    rpt = new($sformatf("ram_2p WIDTH=%0d DEPTH=%0d (%0d bits)", WIDTH, DEPTH, WIDTH * DEPTH));
    done_o = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    exp_known = 1'b0;
    exp_data = '0;
    n_reads_checked = 0;
    n_collisions = 0;
    for (int i = 0; i < DEPTH; i++) written[i] = 1'b0;
    for (int unsigned cyc = 0; cyc < CYCLES + DEPTH; cyc++) begin
      @(posedge clk);
      if (exp_known) begin
        rpt.check(rdata == exp_data, $sformatf("rdata_o=%h, expected %h", rdata, exp_data));
        n_reads_checked++;
      end
      // The read sees the array before this edge's write (old word on a collision).
      exp_known = re && written[raddr];
      exp_data  = model[raddr];
      if (re && we && raddr == waddr && written[raddr]) n_collisions++;
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
      wa = ADDR_BITS'($urandom_range(DEPTH - 1, 0));
      ra = ($urandom_range(3, 0) == 0) ? wa : ADDR_BITS'($urandom_range(DEPTH - 1, 0));
      we <= (cyc < DEPTH) || ($urandom_range(99, 0) < 50);
      re <= (cyc >= DEPTH / 2) && ($urandom_range(99, 0) < 70);
      waddr <= wa;
      raddr <= ra;
      wdata <= random_word();
    end
    we <= 1'b0;
    re <= 1'b0;
    @(posedge clk);
    rpt.check(n_reads_checked > CYCLES / 4, $sformatf("too few checked reads: %0d", n_reads_checked
              ));
    rpt.check(n_collisions > 0, "no same-address read and write");
    rpt.info($sformatf(
             "checked reads=%0d same-address read+write=%0d", n_reads_checked, n_collisions));
    rpt.summary();
    done_o = 1'b1;
  end
endmodule
