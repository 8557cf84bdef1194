// Test of the RAM wrappers dnb_tech_ram_1p and dnb_tech_ram_2p against array models, in sizes
// from the smallest legal one to arrays over 4,096 bits (which take the simulation model of the
// macro path), all run in parallel.
module tb_common_ram;
  localparam int unsigned NUM_CFG = 12;

  logic [NUM_CFG-1:0] done;

  tb_ram_1p_bench #(
      .WIDTH(8),
      .DEPTH(2)
  ) u_1p_8x2 (
      .done_o(done[0])
  );
  tb_ram_1p_bench #(
      .WIDTH(32),
      .DEPTH(16)
  ) u_1p_32x16 (
      .done_o(done[1])
  );
  tb_ram_1p_bench #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_1p_64x64 (
      .done_o(done[2])
  );
  tb_ram_1p_bench #(
      .WIDTH(39),
      .DEPTH(2048)
  ) u_1p_39x2048 (
      .done_o(done[3])
  );
  tb_ram_1p_bench #(
      .WIDTH(100),
      .DEPTH(130)
  ) u_1p_100x130 (
      .done_o(done[4])
  );
  tb_ram_1p_bench #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_1p_256x64 (
      .done_o(done[5])
  );
  tb_ram_2p_bench #(
      .WIDTH(8),
      .DEPTH(2)
  ) u_2p_8x2 (
      .done_o(done[6])
  );
  tb_ram_2p_bench #(
      .WIDTH(34),
      .DEPTH(64)
  ) u_2p_34x64 (
      .done_o(done[7])
  );
  tb_ram_2p_bench #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_2p_64x64 (
      .done_o(done[8])
  );
  tb_ram_2p_bench #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_2p_64x128 (
      .done_o(done[9])
  );
  tb_ram_2p_bench #(
      .WIDTH(70),
      .DEPTH(100)
  ) u_2p_70x100 (
      .done_o(done[10])
  );
  tb_ram_2p_bench #(
      .WIDTH(46),
      .DEPTH(200)
  ) u_2p_46x200 (
      .done_o(done[11])
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO common_ram seed=%0d", seed);
    wait (&done);
    dnb_dv_pkg::dnb_dv_report::final_report("common_ram");
    $finish;
  end
endmodule
