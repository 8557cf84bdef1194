// Test of the synchronizer cells between unrelated clocks: dnb_pulse_sync and
// dnb_handshake_sync for a fast source and slow destination, a slow source and fast destination,
// and nearly equal periods; dnb_reset_sync latency for STAGES 2, 3 and 4; dnb_reset_handshake
// with short resets of either side for a fast, a slow and a nearly equal other side. All run in
// parallel.
module tb_common_sync_cells;
  logic [11:0] done;

  tb_pulse_sync_bench #(
      .SRC_HALF_PS  (1000),
      .DST_HALF_PS  (3650),
      .DST_OFFSET_PS(377)
  ) u_pulse_fast_slow (
      .done_o(done[0])
  );

  tb_pulse_sync_bench #(
      .SRC_HALF_PS  (5000),
      .DST_HALF_PS  (1000),
      .DST_OFFSET_PS(613)
  ) u_pulse_slow_fast (
      .done_o(done[1])
  );

  tb_pulse_sync_bench #(
      .SRC_HALF_PS  (1000),
      .DST_HALF_PS  (1017),
      .DST_OFFSET_PS(91)
  ) u_pulse_near (
      .done_o(done[2])
  );

  tb_handshake_sync_bench #(
      .SRC_HALF_PS  (1000),
      .DST_HALF_PS  (3650),
      .DST_OFFSET_PS(377)
  ) u_hs_fast_slow (
      .done_o(done[3])
  );

  tb_handshake_sync_bench #(
      .SRC_HALF_PS  (5000),
      .DST_HALF_PS  (1000),
      .DST_OFFSET_PS(613)
  ) u_hs_slow_fast (
      .done_o(done[4])
  );

  tb_handshake_sync_bench #(
      .SRC_HALF_PS  (1000),
      .DST_HALF_PS  (1017),
      .DST_OFFSET_PS(91)
  ) u_hs_near (
      .done_o(done[5])
  );

  tb_reset_sync_bench #(
      .STAGES (2),
      .HALF_PS(1000)
  ) u_rst_s2 (
      .done_o(done[6])
  );

  tb_reset_sync_bench #(
      .STAGES (3),
      .HALF_PS(5000)
  ) u_rst_s3 (
      .done_o(done[7])
  );

  tb_reset_sync_bench #(
      .STAGES (4),
      .HALF_PS(1250)
  ) u_rst_s4 (
      .done_o(done[8])
  );

  tb_reset_handshake_bench #(
      .A_HALF_PS  (1000),
      .B_HALF_PS  (5000),
      .B_OFFSET_PS(377)
  ) u_rhs_fast_slow (
      .done_o(done[9])
  );

  tb_reset_handshake_bench #(
      .A_HALF_PS  (5000),
      .B_HALF_PS  (1000),
      .B_OFFSET_PS(613)
  ) u_rhs_slow_fast (
      .done_o(done[10])
  );

  tb_reset_handshake_bench #(
      .A_HALF_PS  (1000),
      .B_HALF_PS  (1017),
      .B_OFFSET_PS(91)
  ) u_rhs_near (
      .done_o(done[11])
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO common_sync_cells seed=%0d", seed);
    wait (&done);
    dnb_dv_pkg::dnb_dv_report::final_report("common_sync_cells");
    $finish;
  end
endmodule
