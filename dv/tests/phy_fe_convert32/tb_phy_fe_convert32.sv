// Self-test of the mainband channel model (dnb_fe_lane_channel) with 32-bit lane words (16 GT/s,
// MAX_RATE 3) on one side or both, each case a tb_fe_conv_case with the expectations of its
// header: 32 to 8 bits and 8 to 32 at rate 1 (4 GT/s), 32 to 16 and 16 to 32 at rate 2
// (8 GT/s), and 32 to 32 at rate 3 (a word every cycle) and rate 0 (a word every 8th cycle)
// with a stuck bit above bit 15 on one received lane.
module tb_phy_fe_convert32;
  logic clk;
  logic rst_n;
  logic start;
  logic [5:0] done;
  bit watchdog_done;

  initial begin
    clk = 1'b0;
    forever #1000ps clk = ~clk;
  end

  dnb_dv_watchdog #(
      .MAX_CYCLES(20000),
      .NAME      ("phy_fe_convert32")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(watchdog_done)
  );

  tb_fe_conv_case #(
      .TX_W(32),
      .RX_W(8),
      .RATE(1),
      .NAME("w32_to_8")
  ) u_32_8 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .done_o (done[0])
  );

  tb_fe_conv_case #(
      .TX_W(8),
      .RX_W(32),
      .RATE(1),
      .NAME("w8_to_32")
  ) u_8_32 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .done_o (done[1])
  );

  tb_fe_conv_case #(
      .TX_W(32),
      .RX_W(16),
      .RATE(2),
      .NAME("w32_to_16")
  ) u_32_16 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .done_o (done[2])
  );

  tb_fe_conv_case #(
      .TX_W(16),
      .RX_W(32),
      .RATE(2),
      .NAME("w16_to_32")
  ) u_16_32 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .done_o (done[3])
  );

  tb_fe_conv_case #(
      .TX_W     (32),
      .RX_W     (32),
      .RATE     (3),
      .STUCK_BIT(27),
      .NAME     ("w32_rate3")
  ) u_32_r3 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .done_o (done[4])
  );

  tb_fe_conv_case #(
      .TX_W     (32),
      .RX_W     (32),
      .RATE     (0),
      .STUCK_BIT(20),
      .NAME     ("w32_rate0")
  ) u_32_r0 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .done_o (done[5])
  );

  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (&done);
    watchdog_done = 1'b1;
    dnb_dv_pkg::dnb_dv_report::final_report("phy_fe_convert32");
    $finish;
  end
endmodule
