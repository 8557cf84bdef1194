// dnb_e2e_perf_rf_test: the performance section's target 10 at RF-control (part of
// dnb_env_pkg): 4 KB AXI writes in both directions through both dies' bridges, adapters and
// logical PHYs, at least 0.40 W beats per link cycle per direction. Each die queues +bursts=N
// writes at once (full strobes, every ready high, the partner SoC answering after 0 to 2
// cycles, register reset values unless +ack_threshold=, +ack_timeout= or +credit_timeout= set
// FLIT_TMR and ACK_TMR on both dies through APB after training). The window of each direction
// is perf_window's, opened when the partner's manager port has taken WIN_SKIP_RF writes.
// Beside the figure each direction's transmitter reports, over its window, from the RDI flit
// monitor and the probes: DATA, CTRL (and among them those whose ack moved) and IDLE flits
// sent, link cycles without a chunk on the RDI transmit side, and cycles with the retry buffer
// holding RETRY_DEPTH unacknowledged flits; and the mean number of flits in the retry buffer
// and of DATA flits sent on the RDI that no ack received on the RDI covers yet (the retry
// monitor's count), each also divided by the DATA flit rate: by Little's law the mean time a
// flit waits for its ack, from the buffer write and from the RDI. A figure below the target
// fails the run; one above
// the slot share of a 68-byte flit (64 of its 68 bytes of the 16 lane bytes per cycle) fails
// as a measurement error.
class dnb_e2e_perf_rf_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 256,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_perf_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  localparam int unsigned WIN_SKIP_RF = 15;
  localparam real TARGET = 0.40;
  localparam int unsigned FLIT_BYTES = 68;
  localparam int unsigned SLOT_AREA_BYTES = 64;

  // Per die, cumulative since the sampler started: link cycles, cycles with a chunk sent on
  // the RDI, cycles with the retry buffer full, and the sums over the cycles of the retry
  // buffer's occupancy and of the DATA flits unacknowledged on the RDI.
  longint unsigned n_cyc  [2];
  longint unsigned n_chunk[2];
  longint unsigned n_full [2];
  longint unsigned n_used [2];
  longint unsigned n_unack[2];
  // Per die and window end (0 open, 1 close): the counters above and the flit monitor's
  longint unsigned e_cyc  [2] [2];
  longint unsigned e_chunk[2] [2];
  longint unsigned e_full [2] [2];
  longint unsigned e_flits[2] [2];
  longint unsigned e_data [2] [2];
  longint unsigned e_ctrl [2] [2];
  longint unsigned e_ack  [2] [2];
  longint unsigned e_used [2] [2];
  longint unsigned e_unack[2] [2];

  function new();
    super.new();
    win_skip = WIN_SKIP_RF;
  endfunction

  // Direction d is die d's writes: die d's transmitter carries them.
  virtual function void window_edge(int unsigned d, bit closing);
    e_cyc[d][closing]   = n_cyc[d];
    e_chunk[d][closing] = n_chunk[d];
    e_full[d][closing]  = n_full[d];
    e_flits[d][closing] = env.probe[d].flit_tx;
    e_data[d][closing]  = env.probe[d].flit_tx_data;
    e_ctrl[d][closing]  = env.probe[d].flit_tx_ctrl;
    e_ack[d][closing]   = env.probe[d].flit_tx_ctrl_ack;
    e_used[d][closing]  = n_used[d];
    e_unack[d][closing] = n_unack[d];
  endfunction

  task sample_link();
    forever begin
      @(posedge ctrl.clk_i);
      for (int d = 0; d < 2; d++) begin
        n_cyc[d]++;
        if (env.probe[d].rdi_tx_chunk) n_chunk[d]++;
        if (env.probe[d].retry_used >= env.probe[d].retry_depth) n_full[d]++;
        n_used[d] += longint'(env.probe[d].retry_used);
        n_unack[d] += longint'(env.probe[d].mon_unacked);
      end
    end
  endtask

  // One field of FLIT_TMR or ACK_TMR on both dies: set to the plusarg's value when it is
  // given, then read back; returns the value in effect (die A's) and checks both dies agree
  // with it, and with the description's reset value when the plusarg is absent.
  task timer_field(string r, string f, string plusarg, output int unsigned value);
    int unsigned want;
    bit given = $value$plusargs({plusarg, "=%d"}, want);
    bit [31:0] v[2];
    dnb_ipxact_field x = field(r, f);
    if (x == null) return;
    if (!given) want = x.reset;
    for (int d = 0; d < 2; d++) begin
      if (given) begin
        rd(d, r, v[d]);
        wr(d, r, (v[d] & ~x.mask()) | fval(r, f, want));
      end
      rd(d, r, v[d]);
      rpt.check(fget(r, f, v[d]) == want, $sformatf(
                "die %0d: %s.%s reads %0d, expected %0d", d, r, f, fget(r, f, v[d]), want));
    end
    value = fget(r, f, v[0]);
  endtask

  virtual task body();
    real bpc;
    real unused_share;
    real bound;
    string why;
    string regs;
    longint unsigned opened;
    int unsigned ack_threshold;
    int unsigned ack_timeout;
    int unsigned credit_timeout;
    int unsigned n_writes = n_bursts;
    set_backpressure(100, 0);
    for (int d = 0; d < 2; d++) begin
      env.mgr_knobs[d].w_lead_pct = 0;
      env.mgr_knobs[d].sparse_pct = 0;  // full strobes, as the bandwidth budget counts
      env.sub_knobs[d].rsp_delay_max = 2;
      n_cyc[d] = 0;
      n_chunk[d] = 0;
      n_full[d] = 0;
      n_used[d] = 0;
      n_unack[d] = 0;
    end
    reset_and_train();
    rpt.check(env.probe[0].fmt == dnb_pkg::FMT_68 && env.probe[1].fmt == dnb_pkg::FMT_68,
              "perf at RF-control: the link did not train to 68-byte flits");
    timer_field("FLIT_TMR", "ACK_THRESHOLD", "ack_threshold", ack_threshold);
    timer_field("ACK_TMR", "ACK_TIMEOUT", "ack_timeout", ack_timeout);
    timer_field("ACK_TMR", "CREDIT_TIMEOUT", "credit_timeout", credit_timeout);
    regs = $sformatf(
        "ACK_THRESHOLD %0d, ACK_TIMEOUT %0d, CREDIT_TIMEOUT %0d",
        ack_threshold,
        ack_timeout,
        credit_timeout
    );
    fork
      sample_link();
    join_none
    for (int d = 0; d < 2; d++) queue_4k_writes(d, n_writes);
    perf_window(n_writes, bpc, unused_share, why, opened);
    $display("MEASURED top_perf_rf axi_write_beats_per_cycle %0.3f target %0.2f (%s; %s)", bpc,
             TARGET, why, regs);
    for (int d = 0; d < 2; d++) begin
      longint unsigned cyc = e_cyc[d][1] - e_cyc[d][0];
      longint unsigned data = e_data[d][1] - e_data[d][0];
      longint unsigned ctl = e_ctrl[d][1] - e_ctrl[d][0];
      longint unsigned idle = (e_flits[d][1] - e_flits[d][0]) - data - ctl;
      $display("%s",
               $sformatf(
                   {"MEASURED top_perf_rf link die %s (its writes' window, %0d cycles): %0d DATA ",
                    "flits, %0d CTRL flits (%0d with a new ack), %0d IDLE flits, %0d cycles ",
                    "without a chunk on the RDI, retry buffer full %0d cycles"},
                     d == 0 ? "A" : "B", cyc, data, ctl, e_ack[d][1] - e_ack[d][0], idle,
                     cyc - (e_chunk[d][1] - e_chunk[d][0]), e_full[d][1] - e_full[d][0]));
      if (cyc != 0 && data != 0) begin
        real used = real'(e_used[d][1] - e_used[d][0]) / real'(cyc);
        real unack = real'(e_unack[d][1] - e_unack[d][0]) / real'(cyc);
        real rate = real'(data) / real'(cyc);
        $display(
            "%s",
            $sformatf(
                {"MEASURED top_perf_rf acks die %s: retry buffer %0.2f flits on average (%0.1f ",
                 "cycles from the buffer write to the release), %0.2f DATA flits unacknowledged ",
                 "on the RDI (%0.1f cycles from the RDI to the ack's arrival on the RDI)"},
                  d == 0 ? "A" : "B", used, used / rate, unack, unack / rate));
      end
    end
    // The lane bytes per cycle less the header and CRC of each 68-byte flit, in W beats.
    bound = real'(raw_bytes) * real'(SLOT_AREA_BYTES) / real'(FLIT_BYTES) / real'(DW / 8);
    for (int d = 0; d < 2; d++) begin
      rpt.check(win_bpc[d] <= bound, $sformatf(
                "die %s: %0.3f W beats per cycle above the slot share %0.3f: a measurement error",
                d == 0 ? "A" : "B",
                win_bpc[d],
                bound
                ));
      rpt.check(win_bpc[d] >= TARGET, $sformatf(
                "performance target 10: die %s's W beats per cycle %0.3f below the target %0.2f",
                d == 0 ? "A" : "B",
                win_bpc[d],
                TARGET
                ));
    end
    wait_quiet(400000, "perf at RF-control");
  endtask
endclass
