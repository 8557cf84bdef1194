// One configuration of the retry engine test: two sides, each a dnb_retry_tx (transmit side),
// a dnb_crc_check and a dnb_retry_rx (receive side), joined through two lossy flit channels (one
// per direction, tb_flit_channel) that drop, corrupt, remove and delay flits, so that side 0's
// transmitter sends to side 1's receiver and side 1's transmitter carries the acks back. The
// unpacker is modelled (tb_unpacker_model): it extracts the partner's acks of delivered flits.
// Every format the configuration carries runs in turn on a fresh environment (tb_retry_env)
// with the scenarios of tb_retry_test, each after a reset. +fmt_only=N (a dnb_pkg::fmt_e
// value) runs that format alone, for debugging.
module tb_retry_bench #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG  = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter string                 NAME = "bbdfe"
) (
    output logic done_o  // this configuration has finished
);
  import tb_retry_pkg::*;

  localparam int unsigned FLIT_BYTES = dnb_cfg_pkg::flit_max_bytes(CFG);
  localparam int unsigned FLIT_BITS = 8 * FLIT_BYTES;
  localparam int unsigned MAX_BITS = 2048;
  localparam int unsigned N_FMTS = dnb_cfg_pkg::fmt256_supported(CFG) ? 3 : 2;
  localparam int unsigned MAX_CYCLES = 2000000;

  logic clk;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  tb_retry_side_if side[2] (.clk(clk));

  for (genvar s = 0; s < 2; s++) begin : g_side
    dnb_flit_if #(.CFG(CFG)) src_if ();  // packer model to the retry transmitter
    dnb_flit_if #(.CFG(CFG)) out_if ();  // retry transmitter to the channel
    dnb_flit_if #(.CFG(CFG)) rx_if ();  // channel to the CRC check
    dnb_flit_if #(.CFG(CFG)) chk_if ();  // CRC check to the retry receiver
    dnb_ack_if ack_if ();
    dnb_rxdec_if dec_if ();

    assign src_if.valid        = side[s].src_valid;
    assign src_if.flit         = side[s].src_flit[FLIT_BITS-1:0];
    assign src_if.fmt          = side[s].fmt;
    assign src_if.bad          = 1'b0;
    assign src_if.replay       = 1'b0;
    assign side[s].src_ready   = src_if.ready;

    assign out_if.ready        = side[s].out_ready;
    assign side[s].out_valid   = out_if.valid;
    assign side[s].out_replay  = out_if.replay;
    assign side[s].out_flit    = MAX_BITS'(out_if.flit);

    assign rx_if.valid         = side[s].rx_valid;
    assign rx_if.flit          = side[s].rx_flit[FLIT_BITS-1:0];
    assign rx_if.fmt           = side[s].fmt;
    assign rx_if.bad           = 1'b0;
    assign rx_if.replay        = 1'b0;

    assign side[s].dec_valid   = dec_if.valid;
    assign side[s].dec_deliver = dec_if.deliver;
    assign side[s].dec_reject  = dec_if.reject;

    assign side[s].ack_due     = ack_if.ack_due;
    assign side[s].ack_seq     = ack_if.ack_seq;
    assign side[s].nak_due     = ack_if.nak_due;
    assign side[s].ack_sent    = ack_if.ack_sent;
    assign side[s].nak_sent    = ack_if.nak_sent;
    assign ack_if.rx_ack_valid = side[s].rx_ack_valid;
    assign ack_if.rx_ack_seq   = side[s].rx_ack_seq;
    assign ack_if.rx_nak_valid = side[s].rx_nak_valid;
    assign ack_if.rx_nak_seq   = side[s].rx_nak_seq;

    dnb_retry_tx #(
        .CFG(CFG)
    ) u_retry_tx (
        .clk_i           (clk),
        .rst_ni          (side[s].rst_n),
        .in              (src_if),
        .out             (out_if),
        .ack             (ack_if),
        .cred_i          (side[s].cred),
        .fmt_i           (side[s].fmt),
        .replay_timeout_i(side[s].replay_timeout),
        .replay_max_i    (side[s].replay_max),
        .link_reset_i    (side[s].link_reset),
        .replay_all_i    (side[s].replay_all),
        .buf_empty_o     (side[s].buf_empty),
        .used_o          (side[s].used),
        .escalate_o      (side[s].escalate),
        .replay_o        (side[s].replay),
        .flit_tx_o       (side[s].flit_tx)
    );

    dnb_crc_check #(
        .CFG(CFG)
    ) u_crc_chk (
        .clk_i (clk),
        .rst_ni(side[s].rst_n),
        .in    (rx_if),
        .out   (chk_if)
    );

    dnb_retry_rx #(
        .CFG(CFG)
    ) u_retry_rx (
        .clk_i           (clk),
        .rst_ni          (side[s].rst_n),
        .chk             (chk_if),
        .dec             (dec_if),
        .ack             (ack_if),
        .fmt_i           (side[s].fmt),
        .ack_threshold_i (side[s].ack_threshold),
        .ack_timeout_i   (side[s].ack_timeout),
        .replay_timeout_i(side[s].replay_timeout),
        .link_reset_i    (side[s].link_reset),
        .crc_err_o       (side[s].crc_err),
        .seq_err_o       (side[s].seq_err),
        .flit_rx_o       (side[s].flit_rx)
    );
  end

  dnb_dv_watchdog #(
      .MAX_CYCLES(MAX_CYCLES),
      .NAME      ("adapter_retry")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done_o)
  );

  tb_retry_env  env;
  tb_retry_test test;

  // One environment step per cycle, for whichever environment is current.
  initial begin
    forever begin
      @(posedge clk);
      if (env != null) env.step();
    end
  end

  initial begin
    dnb_pkg::fmt_e fmts[3];
    int unsigned fmt_only;
    if (!$value$plusargs("fmt_only=%d", fmt_only)) fmt_only = 4;
    done_o = 1'b0;
    side[0].rst_n = 1'b0;
    side[1].rst_n = 1'b0;
    side[0].link_reset = 1'b1;
    side[1].link_reset = 1'b1;
    fmts[0] = dnb_pkg::FMT_RAW;
    fmts[1] = dnb_pkg::FMT_68;
    fmts[2] = dnb_pkg::FMT_256;
    for (int i = N_FMTS - 1; i >= 0; i--) begin
      if (fmt_only < 4 && fmts[i] != dnb_pkg::fmt_e'(fmt_only)) continue;
      env = new(
          $sformatf(
              "retry %s %s", NAME, fmts[i].name()
          ),
          side[0],
          side[1],
          fmts[i],
          FLIT_BYTES,
          CFG.RETRY_DEPTH
      );
      test = new(env, $sformatf("%s %s", NAME, fmts[i].name()));
      test.run();
      test.final_check();
    end
    done_o = 1'b1;
  end
endmodule
