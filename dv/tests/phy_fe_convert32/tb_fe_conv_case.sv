// One case of the 32-bit front-end conversion test: a dnb_fe_lane_channel from a side of TX_W-bit
// lane words to one of RX_W-bit words at rate RATE, checked against what the model's header
// specifies: each lane is a bit stream, bit j of a word sent j-th, cut into received words from
// the first bit after the forwarded clock locked (so from a sent word boundary), one received
// word every max(1, RX_W / (4 << RATE)) cycles. The sender offers a word every
// max(1, TX_W / (4 << RATE)) cycles (the transmitter's cadence at that rate). With STUCK_BIT
// below RX_W, received lane 1 has that bit stuck at one (the model's stuck mask, 32 bits wide).
// Runs when start_i rises; done_o when its checks are over; errors go to its own report.
module tb_fe_conv_case #(
    parameter int unsigned TX_W = 32,
    parameter int unsigned RX_W = 8,
    parameter int unsigned RATE = 1,
    parameter int unsigned STUCK_BIT = 64,
    parameter string NAME = "conv"
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o
);
  localparam int unsigned PL = 3;
  localparam int unsigned N = 120;  // words sent per lane
  localparam int unsigned BPC = 4 << RATE;  // line bits per lane per cycle
  localparam int unsigned TX_PERIOD = (TX_W > BPC) ? TX_W / BPC : 1;
  localparam int unsigned RX_PERIOD = (RX_W > BPC) ? RX_W / BPC : 1;

  dnb_dv_pkg::dnb_dv_report                 rpt;
  dnb_fe_pkg::dnb_fe_lane_cfg               cfg;

  logic                                     tx_valid;
  logic                       [PL*TX_W-1:0] tx_lane;
  logic                       [   TX_W-1:0] tx_vld;
  logic                       [        0:0] rx_wv;
  logic                       [PL*RX_W-1:0] rx_lane;
  logic                       [   RX_W-1:0] rx_vld;
  logic                       [   RX_W-1:0] rx_trk;
  logic                       [        0:0] rx_lock;

  dnb_fe_lane_channel #(
      .NUM_MODULES (1),
      .PHY_LANES   (PL),
      .WORD_BITS   (TX_W),
      .RX_MODULES  (1),
      .RX_WORD_BITS(RX_W)
  ) u_ch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tx_word_valid_i(tx_valid),
      .tx_lane_i      (tx_lane),
      .tx_vld_i       (tx_vld),
      .tx_trk_i       ({(TX_W / 2) {2'b10}}),
      .tx_en_i        (1'b1),
      .tx_rate_i      (2'(RATE)),
      .tx_pll_lock_i  (1'b1),
      .rx_rate_i      (2'(RATE)),
      .rx_pll_lock_i  (1'b1),
      .rx_clk_trk_i   (1'b0),
      .rx_word_valid_o(rx_wv),
      .rx_lane_o      (rx_lane),
      .rx_vld_o       (rx_vld),
      .rx_trk_o       (rx_trk),
      .rx_clk_lock_o  (rx_lock)
  );

  bit sent [PL] [$];
  bit got  [PL] [$];
  bit vsent[ $];
  bit vgot [ $];

  // The received stream must equal the sent stream from a sent word boundary on (the words
  // before the forwarded clock locked are lost).
  function automatic void match(bit s[$], bit g[$], string what);
    int unsigned off;
    bit ok = 1'b0;
    for (off = 0; off + g.size() <= s.size(); off += TX_W) begin
      ok = 1'b1;
      for (int unsigned i = 0; i < g.size() && ok; i++) if (g[i] != s[off+i]) ok = 1'b0;
      if (ok) break;
    end
    rpt.check(g.size() >= N * TX_W / 2 && ok, $sformatf(
              "%s: %0d received bits are not the sent stream from a word boundary", what, g.size()
              ));
  endfunction

  initial begin
    rpt = new(NAME);
    cfg = new();
    u_ch.set_cfg(cfg);
    if (STUCK_BIT < RX_W) cfg.set_stuck_bit(0, 1, STUCK_BIT, 1'b1);
    done_o   = 1'b0;
    tx_valid = 1'b0;
    tx_lane  = '0;
    tx_vld   = '0;
    wait (start_i);
    fork
      for (int unsigned t = 0; t < N * TX_PERIOD; t++) begin
        @(negedge clk_i);
        tx_valid = (t % TX_PERIOD == 0);
        if (tx_valid) begin
          for (int unsigned k = 0; k < PL; k++) begin
            tx_lane[k*TX_W+:TX_W] = TX_W'({$urandom, $urandom});
            for (int unsigned j = 0; j < TX_W; j++) sent[k].push_back(tx_lane[k*TX_W+j]);
          end
          tx_vld = TX_W'($urandom);
          for (int unsigned j = 0; j < TX_W; j++) vsent.push_back(tx_vld[j]);
        end
        if (t == N * TX_PERIOD - 1) begin
          @(negedge clk_i);
          tx_valid = 1'b0;
        end
      end
      begin
        int unsigned cyc = 0;
        int unsigned last = 0;
        int unsigned words = 0;
        int unsigned gap_bad = 0;
        int unsigned stuck_bad = 0;
        forever begin
          @(posedge clk_i);
          cyc++;
          if (rx_wv[0]) begin
            if (words > 2 && cyc - last != RX_PERIOD) gap_bad++;
            last = cyc;
            words++;
            for (int unsigned k = 0; k < PL; k++) begin
              // The stuck lane is checked for its stuck bit, not against the stream.
              if (STUCK_BIT < RX_W && k == 1) begin
                if (rx_lane[k*RX_W+STUCK_BIT] !== 1'b1) stuck_bad++;
              end else begin
                for (int unsigned j = 0; j < RX_W; j++) got[k].push_back(rx_lane[k*RX_W+j]);
              end
            end
            for (int unsigned j = 0; j < RX_W; j++) vgot.push_back(rx_vld[j]);
            rpt.check(rx_trk == {(RX_W / 2) {2'b10}}, $sformatf(
                      "track lane word %0h, expected alternating ones", rx_trk));
          end
          if (cyc == N * TX_PERIOD + 40) begin
            rpt.check(words >= N * TX_W / RX_W / 2, $sformatf("%0d words received", words));
            rpt.check(gap_bad == 0, $sformatf(
                      "%0d received words off the %0d-cycle cadence", gap_bad, RX_PERIOD));
            rpt.check(stuck_bad == 0, $sformatf("%0d words without the stuck bit", stuck_bad));
            break;
          end
        end
      end
    join
    for (int unsigned k = 0; k < PL; k++) begin
      if (!(STUCK_BIT < RX_W && k == 1)) match(sent[k], got[k], $sformatf("lane %0d", k));
    end
    match(vsent, vgot, "valid lane");
    rpt.summary();
    done_o = 1'b1;
  end
endmodule
