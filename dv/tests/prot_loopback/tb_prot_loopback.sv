// tb_prot_loopback: two dies' protocol layers over the FDI loopback model exchange random AXI4
// reads and writes (all lengths and sizes, INCR and WRAP, narrow and sparse strobes, unaligned
// starts, several IDs, SLVERR from the partner's memory and EXOKAY for its exclusive reads, R
// interleaving across IDs) and stream packets (TDEST, TUSER, short TLAST beats and unsupported
// TKEEP patterns) in both directions with valid gaps and backpressure; the scoreboards of
// tb_prot_env compare every port with the reference model. Then, with the AXI clock at the
// link clock's frequency (phase offset), steady-state throughput phases in both directions at
// once: at Baseband-DFE 4 KB writes with full strobes, 4 KB writes with 20% of the beats
// partial-strobe, 4 KB reads, and a stream whose TDEST changes every beat; at RF-control
// (RFCTL=1: 68-byte flits, one per 4.25 cycles, credits in CTRL flits) 4 KB writes. Each
// prints a MEASURED line with its analytical bound and its target. The figures are the protocol
// layer's over the loopback model (no CRC, retry, lanes or channel), not the end-to-end ones.
module tb_prot_loopback #(
    parameter bit RFCTL = 1'b0
);
  import dnb_axi_agent_pkg::*;
  import tb_prot_pkg::*;
  import dnb_dv_pkg::*;

  localparam dnb_cfg_pkg::dnb_cfg_t CFG =
      RFCTL ? dnb_cfg_pkg::DNB_CFG_RFCTL : dnb_cfg_pkg::DNB_CFG_BBDFE;
  // Flit times: 68-byte flits over 16 lanes of 8 bits take 4.25 cycles each.
  localparam int unsigned FLIT_NUM = RFCTL ? 4 : 1;
  localparam int unsigned FLIT_DEN = RFCTL ? 17 : 1;
  // FDI to FDI: 14 cycles at Baseband-DFE (latency budget), about 24 at RF-control, where a
  // 68-byte flit spans 4.25 chunks at each gearbox (performance section, credit round trip).
  localparam int unsigned DELAY = RFCTL ? 24 : 14;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned BEATS_4K = 4096 / (DW / 8);

  tb_prot_bench #(
      .CFG          (CFG),
      .DELAY        (DELAY),
      .FLIT_NUM     (FLIT_NUM),
      .FLIT_DEN     (FLIT_DEN),
      .KEEP_CHECK_IN(1'b0),
      .NAME         ("prot_loopback")
  ) u_bench ();

  dnb_dv_report rpt;

  // Random phase: n bursts and n_pkt packets per die.
  task automatic random_phase(int unsigned n, int unsigned n_pkt);
    bit ok;
    for (int d = 0; d < 2; d++) begin
      u_bench.env.mk[d].id_count = 6;
      u_bench.env.mk[d].max_len = 20;
      u_bench.env.mk[d].valid_gap_pct = 25;
      u_bench.env.mk[d].ready_pct = 70;
      u_bench.env.mk[d].wrap_pct = 20;
      u_bench.env.mk[d].narrow_pct = 30;
      u_bench.env.mk[d].sparse_pct = 25;
      u_bench.env.mk[d].lock_pct = 5;
      u_bench.env.sk[d].ready_pct = 70;
      u_bench.env.sk[d].valid_gap_pct = 20;
      u_bench.env.sk[d].rsp_delay_max = 20;
      u_bench.env.sk[d].err_pct = 5;
      u_bench.env.sk[d].r_interleave_pct = 30;
      u_bench.env.src[d].valid_gap_pct = 30;
      u_bench.env.snk[d].ready_pct = 70;
      u_bench.env.sseq[d].bad_keep_pct = 5;
      u_bench.env.sseq[d].dest_count = 5;
      u_bench.env.traffic(d, n, n_pkt);
    end
    // Long bursts as well: a few of 256 beats.
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < 4; i++) begin
        dnb_axi_txn t = u_bench.env.seq[d].make(
            1'(i % 2), 8'(i), 48'h1000 * i, 8'd255, 3'd4 - 3'(i / 2), BURST_INCR
        );
        u_bench.env.mgr[d].send(t);
      end
    end
    u_bench.u_loop.ready_pct = 80;
    u_bench.u_loop.idle_pct  = 10;
    u_bench.wait_quiet(200000, ok);
    rpt.check(ok, "random phase: not every request answered or beat delivered");
  endtask

  // Throughput phases (performance section; the figures are the protocol layer's over the
  // loopback model, which has no CRC, retry, lanes or channel). Each queues its whole traffic at
  // once on both dies, with every ready high and no valid gaps, and counts units per AXI cycle,
  // at the link clock's frequency, where they leave the bridges: a die's W beats on the
  // partner's manager port, its R beats on its own subordinate port, its stream beats on the
  // partner's stream output. (The subordinate port's W acceptance runs ahead of that rate while
  // the write-data buffer, FIFOs and credit pool fill, by a few hundred beats at a few percent
  // of a beat per cycle, so a window there would count filling buffers unless the run were
  // several times longer.) The window lies inside the traffic, in steady state. For writes it
  // opens after WIN_SKIP writes have passed and closes OUTSTANDING + 2 writes before the end:
  // the first OUTSTANDING AW headers leave ahead of their data, and after the last AW the W
  // beats flow without AW items between them, so only the writes in between see one AW item
  // per write, as the bound counts; each phase queues OUTSTANDING + WRITES_4K writes. For
  // reads and the stream it opens at WIN_LO percent of the units and closes at WIN_HI percent.
  // The analytical bound is the lower of two rates. The item rate (interfaces section, FDI: each
  // class moves one item per cycle): without LEAD_ITEMS every header is an item of its own and
  // a W beat with any strobe bit clear is preceded by STRB_ITEMS strobe items (formats
  // section); with LEAD_ITEMS a message header and the WS slots ride in the item of their
  // first beat, so at best one item per beat. The slot rate: the loopback model's slots per
  // cycle against the slots a unit takes in the flits (WS slots, an AW or AR per 4 KB, an R or
  // SH header per at most 8 beats of one ID or TDEST, and the other direction's B or AR
  // sharing the flits). A measured figure above its bound (by more than one unit over the
  // window) is a measurement error and fails the test. Each figure is printed as a MEASURED
  // line with its bound and the target; a figure below its target fails the test.
  localparam int unsigned WIN_LO = 30;
  localparam int unsigned WIN_HI = 80;
  localparam int unsigned WIN_SKIP = 8;
  localparam int unsigned WRITES_4K = RFCTL ? 24 : 64;
  localparam int unsigned NOUT = CFG.OUTSTANDING;
  localparam int unsigned BS = dnb_cfg_pkg::beat_slots(CFG);
  localparam int unsigned FS = dnb_cfg_pkg::flit_slots(CFG);
  localparam int unsigned STRB_ITEMS = dnb_cfg_pkg::strb_slots(CFG);
  localparam int unsigned GROUP_BEATS = 8;
  localparam int unsigned CREDIT_TIMEOUT = 64;
  localparam bit HDR_CREDITS = dnb_cfg_pkg::fmt256_supported(CFG);
  localparam bit LEAD_ITEMS = 1'b1;

  typedef enum int {
    KIND_WRITE,
    KIND_READ,
    KIND_STREAM
  } kind_e;

  // Units so far on die d.
  function automatic longint unsigned unit_count(kind_e kind, int d);
    case (kind)
      KIND_WRITE: return u_bench.env.mon_m[1-d].w_beats;
      KIND_READ: return longint'(u_bench.env.asb[d].n_r);
      default: return longint'(u_bench.env.ssb[d].n_out);
    endcase
  endfunction

  // Data slots per cycle the loopback model carries per direction, at most: FLIT_NUM flits of
  // FS slots per FLIT_DEN cycles, less one flit time per CTRL flit where credits travel in
  // CTRL flits (at least one per CREDIT_TIMEOUT cycles plus a flit time while counts change).
  function automatic real slot_rate();
    real flit_time = real'(FLIT_DEN) / real'(FLIT_NUM);
    real r = real'(FS) / flit_time;
    if (!HDR_CREDITS) r = r * (1.0 - flit_time / (real'(CREDIT_TIMEOUT) + flit_time));
    return r;
  endfunction

  // Queue the traffic of one phase on both dies; returns the units per die and, for writes,
  // the partial-strobe beats per die. partial_pct percent of the W beats get a strobe with some
  // lane clear, spread evenly (beat g of a die is partial when g * partial_pct / 100 steps), so
  // that every window of the phase has that share to within one beat.
  function automatic void queue_phase(kind_e kind, int unsigned n, int unsigned partial_pct,
                                      output longint unsigned total,
                                      output longint unsigned partial[2]);
    total = 0;
    for (int d = 0; d < 2; d++) begin
      partial[d] = 0;
      u_bench.env.mk[d].sparse_pct = 0;
      for (int unsigned i = 0; i < n; i++) begin
        if (kind == KIND_STREAM) begin
          // One beat per TDEST in turn: four interleaved packets of 8 beats each.
          for (int unsigned k = 0; k < BEATS_4K; k++) begin
            dnb_axis_beat b = new();
            for (int unsigned w = 0; w < MAX_DATA_BITS / 32; w++) b.data[32*w+:32] = $urandom;
            b.keep = '1;
            b.dest = 8'(k % 4);
            b.user = 8'($urandom);
            b.last = (k / 4) % 8 == 7;
            u_bench.env.src[d].send(b);
          end
        end else begin
          dnb_axi_txn t = u_bench.env.seq[d].make(
              kind == KIND_WRITE,
              8'(i % 4),
              (48'(d) << 32) + 48'h100000 + 48'h1000 * (i % 32),
              8'(BEATS_4K - 1),
              3'($clog2(
                  DW / 8
              )),
              BURST_INCR
          );
          if (kind == KIND_WRITE) begin
            foreach (t.strb[k]) begin
              longint unsigned g = longint'(i) * BEATS_4K + k;
              if ((g + 1) * partial_pct / 100 != g * partial_pct / 100) begin
                bit [MAX_STRB_BITS-1:0] m = t.lane_mask(k, DW / 8);
                for (int unsigned b = 0; b < DW / 8; b++) if ($urandom_range(1) == 0) m[b] = 1'b0;
                if (m == t.lane_mask(k, DW / 8)) m[0] = 1'b0;
                t.strb[k] = m;
              end
              if (t.strb[k] != t.lane_mask(k, DW / 8)) partial[d]++;
            end
          end
          u_bench.env.mgr[d].send(t);
        end
      end
      total = longint'(n) * BEATS_4K;
    end
  endfunction

  // Analytical bound of a phase, in units per cycle per die; p is the share of partial beats.
  function automatic real bound(kind_e kind, real p, output string why);
    real beats = real'(BEATS_4K);
    real items;
    real slots;
    real b_item;
    real b_link;
    case (kind)
      KIND_WRITE: begin
        // Per 4 KB write: AW, the beats with STRB_ITEMS WS slots per partial beat; the B of
        // the other direction's write shares the flits.
        items = LEAD_ITEMS ? beats : 1.0 + beats * (1.0 + p * real'(STRB_ITEMS));
        slots = 1.0 + beats * (real'(BS) + p * real'(STRB_ITEMS)) + 1.0;
      end
      KIND_READ: begin
        // Per 4 KB read: one R header per 8 beats with the beats; the AR of the other
        // direction's read shares the flits.
        items = LEAD_ITEMS ? beats : beats * (1.0 + 1.0 / real'(GROUP_BEATS));
        slots = beats * (real'(BS) + 1.0 / real'(GROUP_BEATS)) + 1.0;
      end
      default: begin
        // TDEST changes every beat: one SH header per beat.
        items = LEAD_ITEMS ? beats : beats * 2.0;
        slots = beats * (real'(BS) + 1.0);
      end
    endcase
    b_item = beats / items;
    b_link = slot_rate() * beats / slots;
    why = $sformatf("item rate %0.3f, slot rate %0.3f", b_item, b_link);
    return b_item < b_link ? b_item : b_link;
  endfunction

  task automatic throughput_phase(string name, kind_e kind, int unsigned n,
                                  int unsigned partial_pct, real target);
    bit ok;
    longint unsigned total;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned partial[2];
    longint unsigned base[2];
    longint unsigned c0[2];
    longint unsigned u0[2];
    longint unsigned c1[2];
    longint unsigned u1[2];
    bit started[2];
    bit ended[2];
    real rate[2];
    real p;
    real bnd;
    real worst;
    string why;
    for (int d = 0; d < 2; d++) begin
      u_bench.env.mk[d].valid_gap_pct = 0;
      u_bench.env.mk[d].ready_pct = 100;
      u_bench.env.mk[d].w_lead_pct = 0;
      u_bench.env.sk[d].ready_pct = 100;
      u_bench.env.sk[d].valid_gap_pct = 0;
      u_bench.env.sk[d].rsp_delay_max = 2;
      u_bench.env.sk[d].err_pct = 0;
      u_bench.env.sk[d].r_interleave_pct = 0;
      u_bench.env.src[d].valid_gap_pct = 0;
      u_bench.env.snk[d].ready_pct = 100;
      base[d] = unit_count(kind, d);
      started[d] = 0;
      ended[d] = 0;
    end
    u_bench.u_loop.ready_pct = 100;
    u_bench.u_loop.idle_pct  = 0;
    queue_phase(kind, n, partial_pct, total, partial);
    if (kind == KIND_WRITE) begin
      lo = longint'(WIN_SKIP) * BEATS_4K;
      hi = longint'(n - NOUT - 2) * BEATS_4K;
    end else begin
      lo = total * WIN_LO / 100;
      hi = total * WIN_HI / 100;
    end
    rpt.check(hi > lo + 4 * BEATS_4K, $sformatf("%s: window of %0d units", name, hi - lo));
    while (!(ended[0] && ended[1])) begin
      @(posedge u_bench.aclk);
      for (int d = 0; d < 2; d++) begin
        longint unsigned u = unit_count(kind, d) - base[d];
        if (!started[d] && u >= lo) begin
          started[d] = 1;
          c0[d] = u_bench.acyc;
          u0[d] = u;
        end
        if (started[d] && !ended[d] && u >= hi) begin
          ended[d] = 1;
          c1[d] = u_bench.acyc;
          u1[d] = u;
        end
      end
    end
    p = real'(partial[0] + partial[1]) / real'(2 * total);
    bnd = bound(kind, p, why);
    worst = 2.0;
    for (int d = 0; d < 2; d++) begin
      rate[d] = real'(u1[d] - u0[d]) / real'(c1[d] - c0[d]);
      if (rate[d] < worst) worst = rate[d];
      rpt.check(c1[d] > c0[d] + 100, $sformatf(
                "%s die %0d: measurement window of %0d cycles", name, d, c1[d] - c0[d]));
      // One unit, and for partial strobes the WS items of one beat, of counting granularity.
      rpt.check(real'(u1[d] - u0[d]) <= bnd * real'(c1[d] - c0[d]) + 1.0 + real'(STRB_ITEMS),
                $sformatf(
                "%s die %0d: %0d units in %0d cycles, above the bound %0.3f (%s)",
                name,
                d,
                u1[d] - u0[d],
                c1[d] - c0[d],
                bnd,
                why
                ));
      rpt.info($sformatf(
               "%s die %0d: %0d units in %0d cycles (window from %0d to %0d of %0d)",
               name,
               d,
               u1[d] - u0[d],
               c1[d] - c0[d],
               lo,
               hi,
               total
               ));
    end
    // A figure from a run whose scoreboards failed would not be the bridges' throughput.
    if (dnb_dv_report::total_errors == 0) begin
      string extra = "";
      if (kind == KIND_WRITE) extra = $sformatf("; %0.1f%% of beats partial-strobe", 100.0 * p);
      $display("MEASURED prot_loopback%s %s %0.3f (die 0 %0.3f, die 1 %0.3f) bound %0.3f (%s)%s%s",
               RFCTL ? "_rfctl" : "", name, worst, rate[0], rate[1], bnd, why,
               $sformatf(" target %0.2f %s", target, worst >= target ? "met" : "MISSED"), extra);
      rpt.check(worst >= target, $sformatf("%s %0.3f below the target %0.2f", name, worst, target));
    end else begin
      rpt.error($sformatf("%s not measured: the run already has errors", name));
    end
    u_bench.wait_quiet(100000, ok);
    rpt.check(ok, $sformatf("%s: not every request answered or beat delivered", name));
  endtask

  initial begin
    rpt = new("prot_loopback");
    u_bench.wait_ready();
    u_bench.link_up = 1'b1;
    repeat (20) @(posedge u_bench.lclk);
    random_phase(RFCTL ? 150 : 300, RFCTL ? 40 : 80);
    // ERR_PROTO for the unsupported TKEEP patterns sent (events may merge, so at least one).
    for (int d = 0; d < 2; d++) begin
      if (u_bench.env.ssb[d].n_bad_keep != 0) begin
        rpt.check(u_bench.n_err_proto[d] != 0, $sformatf(
                  "die %0d: %0d unsupported TKEEP beats and no ERR_PROTO",
                  d,
                  u_bench.env.ssb[d].n_bad_keep
                  ));
      end
    end
    // Same frequency for the measurement, offset in phase.
    u_bench.aclk_half_ps = 1000;
    repeat (10) @(posedge u_bench.aclk);
    if (RFCTL) begin
      throughput_phase("axi_write_4k_beats_per_cycle", KIND_WRITE, NOUT + WRITES_4K, 0, 0.40);
    end else begin
      throughput_phase("axi_write_4k_full_beats_per_cycle", KIND_WRITE, NOUT + WRITES_4K, 0, 0.97);
      throughput_phase("axi_write_4k_partial20_beats_per_cycle", KIND_WRITE, NOUT + WRITES_4K, 20,
                       0.97);
      throughput_phase("axi_read_4k_beats_per_cycle", KIND_READ, 64, 0, 0.95);
      throughput_phase("stream_tdest_per_beat_beats_per_cycle", KIND_STREAM, 64, 0, 0.95);
    end
    u_bench.env.final_check();
    u_bench.u_loop.rpt.summary();
    rpt.summary();
    u_bench.done = 1'b1;
    dnb_dv_report::final_report("prot_loopback");
    $finish;
  end
endmodule
