// dnb_e2e_ready_dep_test: mixed reads and writes with a SoC model whose ready on one channel
// waits on another channel, as AXI4 permits (part of dnb_env_pkg). AXI4 orders nothing between
// the read and write channels, so a manager may make RREADY wait for BVALID, or BREADY for
// RVALID, and a subordinate may make ARREADY wait for the write data of a write it has taken;
// the link must still answer every request once. Modes (the factory sets one):
//  - r_after_b: die A's manager holds RREADY low from each AW handshake until it sees a BVALID
//    (while writes are outstanding);
//  - b_after_r: die A's manager holds BREADY low from each AR handshake until it sees an RVALID
//    (while reads are outstanding);
//  - ar_after_w: die B's subordinate holds ARREADY low while a write whose AW it took waits for
//    its last W beat; die A's write data comes with gaps, so AWs arrive ahead of their data.
// Die A sends +bursts=N writes and N reads, die B a quarter of that; the traffic must drain
// within +dep_max=N link cycles (the scoreboard checks every response and its data), and the
// dependency must have held a valid response or request at least once (else the run fails).
class dnb_e2e_ready_dep_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  string mode;  // r_after_b, b_after_r or ar_after_w
  longint unsigned held;  // cycles in which the dependency held a valid waiting

  function new(string m);
    super.new();
    mode = m;
    held = 0;
  endfunction

  // Counts the AXI cycles in which the mode's dependency keeps a ready low under a valid.
  task count_held();
    forever begin
      @(posedge env.s_vif[0].clk_i);
      case (mode)
        "r_after_b": if (env.s_vif[0].r_valid && env.mgr_drv[0].r_wait()) held++;
        "b_after_r": if (env.s_vif[0].b_valid && env.mgr_drv[0].b_wait()) held++;
        default: begin
          if (env.sub_drv[1].vif.ar_valid && env.sub_drv[1].aw_q.size() != 0) held++;
        end
      endcase
    end
  endtask

  virtual task body();
    int unsigned max_cycles;
    if (!$value$plusargs("dep_max=%d", max_cycles)) max_cycles = 200000;
    set_backpressure(80, 10);
    case (mode)
      "r_after_b": env.mgr_knobs[0].r_ready_wait_b = 1;
      "b_after_r": env.mgr_knobs[0].b_ready_wait_r = 1;
      "ar_after_w": begin
        env.sub_knobs[1].ar_ready_wait_wlast = 1;
        env.mgr_knobs[0].w_gap_pct = 40;
        env.mgr_knobs[0].w_lead_pct = 0;
      end
      default: rpt.error({"ready_dep: unknown mode ", mode});
    endcase
    reset_and_train();
    fork
      count_held();
    join_none
    queue_random(0, n_bursts, n_bursts, 0);
    queue_random(1, n_bursts / 4, n_bursts / 4, 0);
    wait_quiet(max_cycles, mode);
    rpt.info($sformatf("%s: the dependency held a valid for %0d cycles", mode, held));
    rpt.check(held != 0, $sformatf("%s: the dependency never held a valid", mode));
  endtask
endclass
