// dnb_e2e_soc_test: random traffic both ways against SoC models that use what AXI4 permits
// (part of dnb_env_pkg): each die's manager-port SoC answers SLVERR and DECERR in address
// windows chosen per run, interleaves R beats of different IDs, and delays responses at random
// so that other IDs' responses overtake them (never within an ID); each die's subordinate-port
// SoC mixes FIXED bursts (aligned and unaligned) and exclusive pairs into its random reads and
// writes (dnb_e2e_soc_cfg; its +soc_* plusargs override this test's defaults). The protocol
// section carries FIXED unchanged with the implied strobes of the formats section, passes the
// responses' codes and LOCK, and keeps same-ID order; the reference models predict each
// response code from the windows and from a model of the exclusive monitors (dnb_e2e_model).
// Before the random traffic, per window a read and a write whose burst crosses the window's
// edge (a read then mixes OKAY and error beats). Checks:
//  - every response code at the destination and at the source as predicted, every source
//    response checked against a prediction;
//  - every request answered exactly once (a B per write, one RLAST per read, nothing left),
//    same-ID order (the model's per-ID queues, and the AXI checkers on every port);
//  - the run did what it is for: SLVERR and DECERR answers, reads mixing OKAY and error beats,
//    EXOKAY exclusive writes, R beats interleaved at a manager port, responses overtaking
//    older requests of other IDs, FIXED bursts sent (each where its setting is on);
//  - everything drains within +soc_max=N link cycles.
class dnb_e2e_soc_test #(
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
  localparam int unsigned SB = DW / 8;

  int unsigned n_b_code[4];  // B responses on both subordinate ports, by code
  int unsigned n_r_code[4];  // R beats on both subordinate ports, by code
  int unsigned n_mixed;  // reads at a subordinate port whose beats mix codes
  int unsigned n_interleave;  // R beats at a manager port while another ID's burst is open
  int unsigned n_fixed;  // FIXED bursts sent
  int unsigned n_fixed_unaligned;
  int unsigned n_edge;  // directed bursts across a window's edge

  function new();
    super.new();
    soc.slverr_win = 2;
    soc.decerr_win = 1;
    soc.interleave = 30;
    soc.delay_max = 16;
    soc.stall = 10;
    soc.stall_max = 200;
    soc.fixed = 15;
    soc.fixed_unaligned = 30;
    soc.excl = 10;
    soc.excl_pair = 50;
    n_b_code = '{0, 0, 0, 0};
    n_r_code = '{0, 0, 0, 0};
    n_mixed = 0;
    n_interleave = 0;
    n_fixed = 0;
    n_fixed_unaligned = 0;
    n_edge = 0;
  endfunction

  // Response codes on die d's subordinate port and R interleaving on its manager port, at each
  // AXI clock edge.
  task watch(int unsigned d);
    bit [3:0] codes[int unsigned];  // ID -> codes seen in its open read (source port)
    bit open[int unsigned];  // ID -> an R burst of that ID is open (manager port)
    forever begin
      @(posedge env.s_vif[0].clk_i);
      if (env.s_vif[d].b_valid && env.s_vif[d].b_ready) n_b_code[env.s_vif[d].b_resp]++;
      if (env.s_vif[d].r_valid && env.s_vif[d].r_ready) begin
        int unsigned id = int'(env.s_vif[d].r_id);
        n_r_code[env.s_vif[d].r_resp]++;
        if (!codes.exists(id)) codes[id] = '0;
        codes[id][env.s_vif[d].r_resp] = 1'b1;
        if (env.s_vif[d].r_last) begin
          if (!$onehot(codes[id])) n_mixed++;
          codes.delete(id);
        end
      end
      if (env.sub_drv[d].vif.r_valid && env.sub_drv[d].vif.r_ready) begin
        int unsigned id = int'(env.sub_drv[d].vif.r_id);
        if (open.size() > (open.exists(id) ? 1 : 0)) n_interleave++;
        if (env.sub_drv[d].vif.r_last) open.delete(id);
        else open[id] = 1'b1;
      end
    end
  endtask

  // A full-width INCR read and write of 4 beats from die s across an edge of each window of
  // the partner's SoC, two beats on each side (an edge whose burst would cross a 4 KB boundary
  // is skipped: INCR stays in its page).
  function void queue_edges(int unsigned s);
    dnb_axi_err_map m = soc.err_map[1-s];
    bit [2:0] size = 3'($clog2(SB));
    for (int i = 0; i < m.size(); i++) begin
      bit [MAX_ADDR_BITS-1:0] start;
      if (in_page(m.lo[i] - MAX_ADDR_BITS'(2 * SB))) start = m.lo[i] - MAX_ADDR_BITS'(2 * SB);
      else if (in_page(m.hi[i] + 1 - MAX_ADDR_BITS'(2 * SB))) begin
        start = m.hi[i] + 1 - MAX_ADDR_BITS'(2 * SB);
      end else continue;
      env.mgr_drv[s].send(env.seq[s].make(1, MAX_ID_BITS'(i % 4), start, 8'd3, size, BURST_INCR));
      env.mgr_drv[s].send(env.seq[s].make(0, MAX_ID_BITS'(i % 4), start, 8'd3, size, BURST_INCR));
      n_edge += 2;
    end
  endfunction

  // Four full-width beats from a stay inside one 4 KB page (and a does not wrap below 0).
  function bit in_page(bit [MAX_ADDR_BITS-1:0] a);
    bit [MAX_ADDR_BITS-1:0] top = a + MAX_ADDR_BITS'(4 * SB) - 1;
    return top > a && (a >> 12) == (top >> 12);
  endfunction

  // Random reads and writes of die s, alternating, so that an exclusive write can complete a
  // pair whose read came before it; stream packets beside them.
  function void queue_mixed(int unsigned s, int unsigned n);
    for (int unsigned i = 0; i < 2 * n; i++) begin
      dnb_axi_txn t = env.seq[s].next(i[0] == 1'b0);
      if (t.burst == BURST_FIXED) begin
        n_fixed++;
        if ((t.addr & MAX_ADDR_BITS'(t.size_bytes() - 1)) != 0) n_fixed_unaligned++;
      end
      env.mgr_drv[s].send(t);
    end
    for (int unsigned i = 0; i < n / 8; i++) begin
      dnb_axis_beat q[$];
      env.sseq[s].packet(q);
      foreach (q[k]) env.src_drv[s].send(q[k]);
    end
  endfunction

  virtual task body();
    int unsigned max_cycles;
    int unsigned n_b_total;
    int unsigned n_rlast;
    int unsigned n_req;
    if (!$value$plusargs("soc_max=%d", max_cycles)) max_cycles = 400000;
    set_backpressure(80, 15);
    reset_and_train();
    fork
      watch(0);
      watch(1);
    join_none
    for (int unsigned s = 0; s < 2; s++) begin
      queue_edges(s);
      queue_mixed(s, n_bursts);
    end
    wait_quiet(max_cycles, "soc");
    n_b_total = 0;
    n_rlast = 0;
    n_req = 0;
    for (int unsigned k = 0; k < 2; k++) begin
      dnb_e2e_model m = env.sb[k].model;
      rpt.check(m.n_b == m.n_wr && m.n_rlast == m.n_rd && m.outstanding() == 0, $sformatf(
                "%s: %0d B for %0d writes, %0d RLAST for %0d reads, %0d unanswered",
                m.name,
                m.n_b,
                m.n_wr,
                m.n_rlast,
                m.n_rd,
                m.outstanding()
                ));
      rpt.check(m.n_rsp_checked == m.n_b + m.n_r && m.n_rsp_checked != 0, $sformatf(
                "%s: %0d of %0d responses (B and R beats) checked against a prediction",
                m.name,
                m.n_rsp_checked,
                m.n_b + m.n_r
                ));
      n_b_total += m.n_b;
      n_rlast += m.n_rlast;
      n_req += m.n_wr + m.n_rd;
    end
    $display("%s",
             $sformatf(
                 {"MEASURED top_soc %s requests %0d B %0d RLAST %0d; B OKAY %0d EXOKAY %0d ",
                  "SLVERR %0d DECERR %0d; R beats OKAY %0d EXOKAY %0d SLVERR %0d DECERR %0d; ",
                  "mixed reads %0d; edge bursts %0d; interleaved R beats %0d; overtakes %0d; ",
                  "FIXED %0d (unaligned %0d)"}, cfg_name, n_req, n_b_total, n_rlast, n_b_code[0],
                   n_b_code[1], n_b_code[2], n_b_code[3], n_r_code[0], n_r_code[1], n_r_code[2],
                   n_r_code[3], n_mixed, n_edge, n_interleave,
                   env.sb[0].model.n_overtake + env.sb[1].model.n_overtake, n_fixed,
                   n_fixed_unaligned));
    if (soc.slverr_win > 0) begin
      rpt.check(n_b_code[RESP_SLVERR] != 0 && n_r_code[RESP_SLVERR] != 0,
                "no SLVERR B and R answer although SLVERR windows are set");
    end
    if (soc.decerr_win > 0) begin
      rpt.check(n_b_code[RESP_DECERR] != 0 && n_r_code[RESP_DECERR] != 0,
                "no DECERR B and R answer although DECERR windows are set");
    end
    if (n_edge != 0) rpt.check(n_mixed != 0, "no read mixed OKAY and error beats");
    if (soc.excl > 0 && soc.excl_pair > 0) begin
      rpt.check(n_b_code[RESP_EXOKAY] != 0 && n_r_code[RESP_EXOKAY] != 0,
                "no exclusive pair succeeded (EXOKAY read and write)");
    end
    if (soc.interleave > 0) begin
      rpt.check(n_interleave != 0, "no R beats interleaved at a manager port");
    end
    if (soc.stall > 0) begin
      rpt.check(env.sb[0].model.n_overtake + env.sb[1].model.n_overtake != 0,
                "no response overtook an older request of another ID");
    end
    if (soc.fixed > 0) rpt.check(n_fixed != 0, "no FIXED burst sent");
    if (soc.fixed_unaligned > 0) rpt.check(n_fixed_unaligned != 0, "no unaligned FIXED burst sent");
  endtask
endclass
