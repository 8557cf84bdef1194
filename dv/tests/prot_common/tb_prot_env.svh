// tb_prot_env: environment of the protocol layer tests (part of tb_prot_pkg): for each of the
// two dies an AXI4 manager agent on its subordinate port (random bursts from dnb_axi_seq), a
// memory-backed subordinate agent on its manager port, a stream source and sink, monitors on
// all four ports, and per direction an AXI4 and a stream scoreboard.
// Direction d runs from die d's subordinate port and stream input to die 1-d's manager port
// and stream output (and its responses back).
// run(): one process at every rising edge of the AXI clock: monitors sample, drivers drive,
// then the scoreboards drain the monitors' queues (so the order within a cycle is fixed).
class tb_prot_env #(
    parameter int unsigned IDW  = 8,
    parameter int unsigned TAGW = 6,
    parameter int unsigned AW   = 48,
    parameter int unsigned DW   = 1024
);
  typedef virtual dnb_axi_vif #(
      .ID_BITS  (IDW),
      .ADDR_BITS(AW),
      .DATA_BITS(DW)
  ) s_vif_t;
  typedef virtual dnb_axi_vif #(
      .ID_BITS  (TAGW),
      .ADDR_BITS(AW),
      .DATA_BITS(DW)
  ) m_vif_t;
  typedef virtual dnb_axis_vif #(.DATA_BITS(DW)) t_vif_t;

  dnb_axi_mgr_driver #(IDW, AW, DW)  mgr       [2];
  dnb_axi_sub_driver #(TAGW, AW, DW) sub       [2];
  dnb_axi_monitor #(IDW, AW, DW)     mon_s     [2];
  dnb_axi_monitor #(TAGW, AW, DW)    mon_m     [2];
  dnb_axis_src_driver #(DW)          src       [2];
  dnb_axis_sink_driver #(DW)         snk       [2];
  dnb_axis_monitor #(DW)             smon_in   [2];
  dnb_axis_monitor #(DW)             smon_out  [2];
  dnb_axi_knobs                      mk        [2];  // manager side knobs per die
  dnb_axi_knobs                      sk        [2];  // subordinate (memory) side knobs per die
  dnb_axi_seq                        seq       [2];
  dnb_axi_mem                        mem       [2];
  dnb_axis_seq                       sseq      [2];
  tb_prot_axi_sb                     asb       [2];
  tb_prot_stream_sb                  ssb       [2];
  s_vif_t                            s_vif     [2];
  longint unsigned                   cyc;
  int unsigned                       bus_bytes;

  function new(s_vif_t s0, s_vif_t s1, m_vif_t m0, m_vif_t m1, t_vif_t ti0, t_vif_t ti1,
               t_vif_t to0, t_vif_t to1, int unsigned outstanding);
    m_vif_t m_vif[2];
    t_vif_t ti[2];
    t_vif_t to[2];
    s_vif[0] = s0;
    s_vif[1] = s1;
    m_vif[0] = m0;
    m_vif[1] = m1;
    ti[0] = ti0;
    ti[1] = ti1;
    to[0] = to0;
    to[1] = to1;
    bus_bytes = DW / 8;
    cyc = 0;
    for (int d = 0; d < 2; d++) begin
      mk[d] = new();
      mk[d].max_outstanding = outstanding;
      sk[d] = new();
      seq[d] = new(mk[d], bus_bytes);
      seq[d].knobs.addr_base = 48'(d) << 32;
      mem[d] = new();
      mgr[d] = new(s_vif[d], mk[d]);
      sub[d] = new(m_vif[d], sk[d], mem[d]);
      mon_s[d] = new(s_vif[d], $sformatf("die%0d.s_axi", d));
      mon_m[d] = new(m_vif[d], $sformatf("die%0d.m_axi", d));
      src[d] = new(ti[d]);
      snk[d] = new(to[d]);
      smon_in[d] = new(ti[d]);
      smon_out[d] = new(to[d]);
      sseq[d] = new(bus_bytes);
      asb[d] = new($sformatf("axi_%0d_to_%0d", d, 1 - d), bus_bytes, outstanding);
      ssb[d] = new($sformatf("stream_%0d_to_%0d", d, 1 - d), bus_bytes);
    end
  endfunction

  // Drain the monitors into the scoreboards.
  function void sb_step();
    for (int d = 0; d < 2; d++) begin
      while (mon_s[d].wr_q.size() != 0) asb[d].req_write(mon_s[d].wr_q.pop_front());
      while (mon_s[d].ar_q.size() != 0) asb[d].req_read(mon_s[d].ar_q.pop_front());
      while (smon_in[d].q.size() != 0) ssb[d].beat_in(smon_in[d].q.pop_front());
    end
    for (int d = 0; d < 2; d++) begin
      int e = 1 - d;
      while (mon_m[e].wr_q.size() != 0) asb[d].rsp_write(mon_m[e].wr_q.pop_front());
      while (mon_m[e].ar_q.size() != 0) asb[d].rsp_read(mon_m[e].ar_q.pop_front());
      while (mon_m[e].b_q.size() != 0) asb[d].rsp_b(mon_m[e].b_q.pop_front());
      while (mon_m[e].r_q.size() != 0) asb[d].rsp_r(mon_m[e].r_q.pop_front());
      while (mon_s[d].b_q.size() != 0) asb[d].req_b(mon_s[d].b_q.pop_front());
      while (mon_s[d].r_q.size() != 0) asb[d].req_r(mon_s[d].r_q.pop_front());
      while (smon_out[e].q.size() != 0) ssb[d].beat_out(smon_out[e].q.pop_front());
    end
  endfunction

  function void cycle();
    cyc++;
    for (int d = 0; d < 2; d++) begin
      mon_s[d].sample();
      mon_m[d].sample();
      smon_in[d].sample();
      smon_out[d].sample();
    end
    for (int d = 0; d < 2; d++) begin
      mgr[d].cycle();
      sub[d].cycle();
      src[d].cycle();
      snk[d].cycle();
    end
    sb_step();
  endfunction

  task run();
    forever begin
      @(posedge s_vif[0].clk_i);
      cycle();
    end
  endtask

  // Queue n random bursts (reads and writes at random) and n_pkt stream packets on die d.
  function void traffic(int d, int unsigned n, int unsigned n_pkt);
    dnb_axis_beat q[$];
    for (int unsigned i = 0; i < n; i++) mgr[d].send(seq[d].next(1'($urandom_range(1))));
    for (int unsigned i = 0; i < n_pkt; i++) sseq[d].packet(q);
    foreach (q[i]) src[d].send(q[i]);
  endfunction

  // Every driver has finished and every response and stream beat arrived.
  function bit quiet();
    for (int d = 0; d < 2; d++) begin
      if (!mgr[d].idle() || !src[d].idle() || !sub[d].idle()) return 0;
      if (asb[d].unanswered() != 0 || ssb[d].pending() != 0) return 0;
    end
    return 1;
  endfunction

  function void final_check();
    for (int d = 0; d < 2; d++) begin
      asb[d].final_check();
      ssb[d].final_check();
    end
  endfunction
endclass
