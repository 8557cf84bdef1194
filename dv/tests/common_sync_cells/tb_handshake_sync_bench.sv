// One clock pair of the handshake synchronizer test (dnb_handshake_sync).
// The source offers random values with random gaps, holding each until src_ready_o; the
// destination applies random backpressure. Checked: every value accepted at the source appears
// once at the destination, in order, none extra; dst_valid_o holds with stable dst_data_o until
// dst_ready_i.
module tb_handshake_sync_bench #(
    parameter int unsigned SRC_HALF_PS   = 1000,
    parameter int unsigned DST_HALF_PS   = 3650,
    parameter int unsigned DST_OFFSET_PS = 377,
    parameter int unsigned VALUES        = 300
) (
    output logic done_o  // this clock pair has finished
);
  import dnb_dv_pkg::*;

  localparam int unsigned WIDTH = 40;
  localparam int unsigned SLOW_RATIO = (DST_HALF_PS + SRC_HALF_PS - 1) / SRC_HALF_PS + 1;

  logic             src_clk;
  logic             src_rst_n;
  logic             src_valid;
  logic             src_ready;
  logic [WIDTH-1:0] src_data;
  logic             dst_clk;
  logic             dst_rst_n;
  logic             dst_valid;
  logic             dst_ready;
  logic [WIDTH-1:0] dst_data;

  dnb_handshake_sync #(
      .WIDTH(WIDTH)
  ) u_dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_ready_i(dst_ready),
      .dst_data_o (dst_data)
  );

  dnb_dv_watchdog #(
      .MAX_CYCLES(VALUES * (SLOW_RATIO * 16 + 60) + 2000),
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

  dnb_dv_report             rpt;
  logic         [WIDTH-1:0] sent_q       [$];
  int unsigned              n_sent;
  int unsigned              n_received;
  bit                       dst_checking;
  logic                     prev_stall;
  logic         [WIDTH-1:0] prev_data;

  always begin
    @(posedge dst_clk);
    if (dst_checking && dst_rst_n) begin
      if (prev_stall) begin
        rpt.check(dst_valid, "dst_valid_o dropped before dst_ready_i");
        rpt.check(dst_data == prev_data, $sformatf(
                  "dst_data_o changed from %h to %h while stalled", prev_data, dst_data));
      end
      if (dst_valid && dst_ready) begin
        if (sent_q.size() == 0) begin
          rpt.error($sformatf("value %h received but not sent", dst_data));
        end else begin
          rpt.check(dst_data == sent_q[0], $sformatf("received %h, expected %h", dst_data, sent_q[0]
                    ));
          void'(sent_q.pop_front());
        end
        n_received++;
      end
      prev_stall = dst_valid && !dst_ready;
      prev_data  = dst_data;
      dst_ready <= ($urandom_range(99, 0) < 50);
    end else begin
      prev_stall = 1'b0;
      dst_ready <= 1'b0;
    end
  end

  initial begin
    rpt = new($sformatf("handshake_sync src %0dps dst %0dps", 2 * SRC_HALF_PS, 2 * DST_HALF_PS));
    done_o = 1'b0;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    src_valid = 1'b0;
    src_data = '0;
    n_sent = 0;
    n_received = 0;
    dst_checking = 1'b0;
    prev_stall = 1'b0;
    prev_data = '0;
    repeat (4) @(posedge dst_clk);
    repeat (4) @(posedge src_clk);
    dst_checking = 1'b1;
    @(posedge dst_clk);
    dst_rst_n <= 1'b1;
    @(posedge src_clk);
    src_rst_n <= 1'b1;
    repeat (2) @(posedge src_clk);
    while (n_sent < VALUES) begin
      @(posedge src_clk);
      if (src_valid && src_ready) begin
        sent_q.push_back(src_data);
        n_sent++;
      end
      if (!src_valid || src_ready) begin
        src_valid <= (n_sent < VALUES) && ($urandom_range(99, 0) < 60);
        src_data  <= {8'($urandom), 32'($urandom)};
      end
    end
    src_valid <= 1'b0;
    while (sent_q.size() != 0) @(posedge src_clk);
    repeat (8) @(posedge dst_clk);
    rpt.check(n_received == n_sent, $sformatf("%0d values sent, %0d received", n_sent, n_received));
    rpt.check(!dst_valid, "dst_valid_o high after the last value");
    rpt.summary();
    done_o = 1'b1;
  end
endmodule
