// One clock pair of the pulse synchronizer test (dnb_pulse_sync).
// The source sends single-cycle pulses at random times, only while src_busy_o is low. Checked:
// src_busy_o is high in the cycle after each pulse; every pulse gives exactly one single-cycle
// dst_pulse_o, none is spurious; dst_pulse_o rises 2 to 3 destination cycles after the source
// edge that took the pulse (counted in destination rising edges after that source edge).
module tb_pulse_sync_bench #(
    parameter int unsigned SRC_HALF_PS   = 1000,
    parameter int unsigned DST_HALF_PS   = 3650,
    parameter int unsigned DST_OFFSET_PS = 377,
    parameter int unsigned PULSES        = 400
) (
    output logic done_o  // this clock pair has finished
);
  import dnb_dv_pkg::*;

  logic src_clk;
  logic src_rst_n;
  logic src_pulse;
  logic src_busy;
  logic dst_clk;
  logic dst_rst_n;
  logic dst_pulse;

  dnb_pulse_sync u_dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_pulse_i(src_pulse),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_pulse_o(dst_pulse),
      .src_busy_o (src_busy)
  );

  // Enough source cycles for every pulse to cross and come back at the slower clock.
  localparam int unsigned SLOW_RATIO = (DST_HALF_PS + SRC_HALF_PS - 1) / SRC_HALF_PS + 1;

  dnb_dv_watchdog #(
      .MAX_CYCLES(PULSES * (SLOW_RATIO * 8 + 40) + 2000),
      .NAME      ("common_sync_cells")
  ) u_watchdog (
      .clk_i (src_clk),
      .done_i(done_o)
  );

  initial begin
    src_clk = 1'b0;
    forever #(SRC_HALF_PS * 1ps) src_clk = ~src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    #(DST_OFFSET_PS * 1ps);
    forever #(DST_HALF_PS * 1ps) dst_clk = ~dst_clk;
  end

  dnb_dv_report rpt;
  // Pulses sent and not yet received: source edge time and destination edges counted since.
  time          pend_time    [$];
  int unsigned  pend_edges   [$];
  int unsigned  n_sent;
  int unsigned  n_received;
  bit           dst_checking;

  always begin
    @(posedge dst_clk);
    if (dst_checking) begin
      for (int i = 0; i < pend_time.size(); i++) begin
        if (pend_time[i] < $time) pend_edges[i]++;
      end
      if (dst_pulse) begin
        if (pend_time.size() == 0) begin
          rpt.error("dst_pulse_o without a pulse sent (spurious or repeated)");
        end else begin
          // Sampled here, so it rose at the previous destination edge.
          rpt.check(
              pend_edges[0] - 1 >= 2 && pend_edges[0] - 1 <= 3, $sformatf(
              "dst_pulse_o rose %0d destination edges after the pulse, spec 2..3", pend_edges[0] - 1
              ));
          void'(pend_time.pop_front());
          void'(pend_edges.pop_front());
          n_received++;
        end
      end
    end
  end

  initial begin
    bit pulse_now;
    rpt = new($sformatf("pulse_sync src %0dps dst %0dps", 2 * SRC_HALF_PS, 2 * DST_HALF_PS));
    done_o = 1'b0;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    src_pulse = 1'b0;
    n_sent = 0;
    n_received = 0;
    dst_checking = 1'b0;
    repeat (4) @(posedge dst_clk);
    repeat (4) @(posedge src_clk);
    dst_checking = 1'b1;
    @(posedge dst_clk);
    dst_rst_n <= 1'b1;
    @(posedge src_clk);
    src_rst_n <= 1'b1;
    repeat (2) @(posedge src_clk);
    while (n_sent < PULSES) begin
      @(posedge src_clk);
      pulse_now = src_pulse;
      if (pulse_now) begin
        pend_time.push_back($time);
        pend_edges.push_back(0);
        n_sent++;
      end
      // A pulse is sent only while busy is low; after a pulse busy is high by the next edge.
      src_pulse <= !pulse_now && !src_busy && ($urandom_range(99, 0) < 40);
      if (pulse_now) begin
        @(posedge src_clk);
        rpt.check(src_busy, "src_busy_o low in the cycle after a pulse");
        src_pulse <= 1'b0;
      end
    end
    src_pulse <= 1'b0;
    while (src_busy || pend_time.size() != 0) @(posedge src_clk);
    repeat (8) @(posedge dst_clk);
    rpt.check(n_received == n_sent, $sformatf("%0d pulses sent, %0d received", n_sent, n_received));
    rpt.check(n_sent == PULSES, "not every pulse was sent");
    rpt.summary();
    done_o = 1'b1;
  end
endmodule
