// dnb_e2e_flit_rx_good_test: CNT_FLIT_RX counts flits received good only (registers
// section: "flits received good"; part of dnb_env_pkg). An idle link with REPLAY_MAX 0 on
// both dies; die B's counters cleared with no flit near the access (sent by die A or
// passing die B's monitors); CTRL.IDLE_FILL set on die A, so die A sends IDLE flits back to
// back; three of them corrupted on die B's RDI receive side (dnb_e2e_rdi_corrupt), spaced;
// IDLE_FILL cleared again. Die B's CNT_FLIT_RX, read with no flit near the read, must equal
// the flits die A sent since the clear (the flit monitor on die A's RDI, dnb_e2e_flit_mon)
// less the three corrupted ones. Also checked: every flit die A sent reached die B (die B's
// receive monitor counted as many, good and bad), die B's monitor found exactly the three
// bad ones, and die B's CNT_CRC_ERR reads 3.
class dnb_e2e_flit_rx_good_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_counters_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  localparam int unsigned N_BAD = 3;

  // Asks for the next IDLE flit die B receives to be corrupted; waits up to max_cycles.
  task corrupt_idle(int unsigned max_cycles, output bit ok);
    int unsigned n0 = dnb_e2e_corrupt_pkg::done[1][dnb_e2e_corrupt_pkg::CK_IDLE];
    int unsigned waited = 0;
    dnb_e2e_corrupt_pkg::req[1][dnb_e2e_corrupt_pkg::CK_IDLE] = n0 + 1;
    while (dnb_e2e_corrupt_pkg::done[1][dnb_e2e_corrupt_pkg::CK_IDLE] == n0 &&
           waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    ok = dnb_e2e_corrupt_pkg::done[1][dnb_e2e_corrupt_pkg::CK_IDLE] != n0;
    dnb_e2e_corrupt_pkg::req[1][dnb_e2e_corrupt_pkg::CK_IDLE] =
        dnb_e2e_corrupt_pkg::done[1][dnb_e2e_corrupt_pkg::CK_IDLE];
    rpt.check(ok, $sformatf("no IDLE flit reached die B to be corrupted in %0d cycles", max_cycles
              ));
  endtask

  virtual task body();
    bit [31:0] v;
    bit [31:0] ctrl_a;
    bit [31:0] cnt;
    bit ok;
    longint unsigned a_tx0;
    longint unsigned b_rx0;
    longint unsigned b_bad0;
    longint unsigned sent;
    longint unsigned b_rx;
    longint unsigned b_bad;
    int unsigned made;
    set_backpressure(100, 0);
    reset_and_train();
    for (int d = 0; d < 2; d++) begin
      rd_field(d, "REPLAY", "REPLAY_TIMEOUT", v);
      wr(d, "REPLAY", fval("REPLAY", "REPLAY_TIMEOUT", v) | fval("REPLAY", "REPLAY_MAX", 0));
    end
    wait_lclk(3000);
    // Die B's counters cleared with no flit passing die A's transmit monitor or die B's
    // monitors near the access (so none is in flight across it).
    ok = 0;
    for (int i = 0; i < MON_TRIES && !ok; i++) begin
      longint unsigned s0[3] = '{env.probe[0].flit_tx, env.probe[1].flit_rx, env.probe[1].flit_tx};
      wait_lclk(MON_MARGIN);
      wr(1, "CNT_CLR", fval("CNT_CLR", "CLEAR", 1));
      wait_lclk(MON_MARGIN);
      ok = s0[0] == env.probe[0].flit_tx && s0[1] == env.probe[1].flit_rx &&
          s0[2] == env.probe[1].flit_tx;
    end
    rpt.check(ok, $sformatf("no CNT_CLR of die B without a flit near it in %0d tries", MON_TRIES));
    a_tx0  = env.probe[0].flit_tx;
    b_rx0  = env.probe[1].flit_rx;
    b_bad0 = env.probe[1].flit_rx_bad;
    rd(0, "CTRL", ctrl_a);
    wr(0, "CTRL", ctrl_a | fval("CTRL", "IDLE_FILL", 1));
    wait_lclk(300);
    made = 0;
    for (int k = 0; k < N_BAD; k++) begin
      corrupt_idle(2000, ok);
      if (ok) made++;
      wait_lclk(400);
    end
    wr(0, "CTRL", ctrl_a & ~fval("CTRL", "IDLE_FILL", 1));
    wait_lclk(3000);
    // Die B's CNT_FLIT_RX with no flit passing its monitors near the read.
    ok = 0;
    for (int i = 0; i < MON_TRIES && !ok; i++) begin
      longint unsigned s0[2] = '{env.probe[1].flit_rx, env.probe[1].flit_tx};
      wait_lclk(MON_MARGIN);
      rd(1, "CNT_FLIT_RX", cnt);
      wait_lclk(MON_MARGIN);
      ok = s0[0] == env.probe[1].flit_rx && s0[1] == env.probe[1].flit_tx;
    end
    rpt.check(ok, $sformatf("no read of CNT_FLIT_RX without a flit near it in %0d tries", MON_TRIES
              ));
    sent  = env.probe[0].flit_tx - a_tx0;
    b_rx  = env.probe[1].flit_rx - b_rx0;
    b_bad = env.probe[1].flit_rx_bad - b_bad0;
    rpt.info($sformatf(
             {
               "die A sent %0d flits (its RDI monitor), die B's monitor received %0d good and ",
               "%0d bad, %0d corrupted; die B CNT_FLIT_RX = %0d"
             },
             sent,
             b_rx,
             b_bad,
             made,
             cnt
             ));
    rpt.check(
        made == N_BAD && b_bad == 64'(N_BAD), $sformatf(
        "%0d IDLE flits corrupted, die B's monitor found %0d bad, %0d expected", made, b_bad, N_BAD
        ));
    rpt.check(b_rx + b_bad == sent, $sformatf(
              "die A sent %0d flits, die B's monitor received %0d", sent, b_rx + b_bad));
    rpt.check(sent > 100, $sformatf("only %0d flits sent with IDLE_FILL", sent));
    rpt.check(cnt == 32'(sent - 64'(N_BAD)), $sformatf(
              "die B CNT_FLIT_RX = %0d, expected %0d: %0d flits sent less %0d corrupted",
              cnt,
              sent - 64'(N_BAD),
              sent,
              N_BAD
              ));
    check_cnt(1, "CNT_CRC_ERR", N_BAD, "corrupted IDLE flits");
    traffic(n_bursts, "after the corrupted IDLE flits");
  endtask
endclass
