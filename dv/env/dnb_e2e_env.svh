// dnb_e2e_env: the end-to-end environment of two dies back to back (part of dnb_env_pkg).
// Per die: an AXI4 manager agent on the subordinate port (s_axi), an AXI4 subordinate agent
// with a memory on the manager port (m_axi), a stream source (s_axis) and sink (m_axis), a
// monitor on each of the four ports, an APB requester and the covergroups on the die's probe.
// Two scoreboards, one per direction, feed the reference model from the monitors.
// run() steps every component once per AXI clock edge in a fixed order: monitors sample,
// drivers drive (nonblocking), scoreboards compare.
class dnb_e2e_env #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
);
  typedef virtual dnb_axi_vif #(
      .ID_BITS  (IDW),
      .ADDR_BITS(AW),
      .DATA_BITS(DW)
  ) sub_vif_t;
  typedef virtual dnb_axi_vif #(
      .ID_BITS  (MIDW),
      .ADDR_BITS(AW),
      .DATA_BITS(DW)
  ) mgr_vif_t;
  typedef virtual dnb_axis_vif #(
      .DATA_BITS(DW),
      .DEST_BITS(DESTW),
      .USER_BITS(USERW)
  ) axis_vif_t;
  typedef virtual dnb_apb_vif apb_vif_t;
  typedef virtual dnb_e2e_probe_if probe_t;
  typedef dnb_axi_mgr_driver#(
      .IDW(IDW),
      .AW (AW),
      .DW (DW)
  ) mgr_drv_t;
  typedef dnb_axi_sub_driver#(
      .IDW(MIDW),
      .AW (AW),
      .DW (DW)
  ) sub_drv_t;
  typedef dnb_axi_monitor#(
      .IDW(IDW),
      .AW (AW),
      .DW (DW)
  ) sub_mon_t;
  typedef dnb_axi_monitor#(
      .IDW(MIDW),
      .AW (AW),
      .DW (DW)
  ) mgr_mon_t;
  typedef dnb_axis_src_driver#(
      .DW(DW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) src_drv_t;
  typedef dnb_axis_sink_driver#(
      .DW(DW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) sink_drv_t;
  typedef dnb_axis_monitor#(
      .DW(DW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) axis_mon_t;
  typedef dnb_e2e_scoreboard#(
      .IDW(IDW),
      .AW(AW),
      .DW(DW),
      .MIDW(MIDW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) sb_t;

  dnb_dv_pkg::dnb_dv_report rpt;
  // Per die, index 0 = die A, 1 = die B.
  dnb_axi_knobs             mgr_knobs[2];  // traffic on the subordinate port (the die's requests)
  dnb_axi_knobs             sub_knobs[2];  // timing of the SoC behind the manager port
  dnb_axi_seq               seq      [2];
  dnb_axis_seq              sseq     [2];
  dnb_axi_mem               mem      [2];
  mgr_drv_t                 mgr_drv  [2];
  sub_drv_t                 sub_drv  [2];
  sub_mon_t                 sub_mon  [2];
  mgr_mon_t                 mgr_mon  [2];
  src_drv_t                 src_drv  [2];
  sink_drv_t                sink_drv [2];
  axis_mon_t                src_mon  [2];
  axis_mon_t                sink_mon [2];
  dnb_apb_master            apb      [2];
  dnb_e2e_cov               cov      [2];
  probe_t                   probe    [2];
  sb_t                      sb       [2];  // sb[0]: A to B, sb[1]: B to A
  sub_vif_t                 s_vif    [2];
  longint unsigned          cyc;

  function new(dnb_dv_pkg::dnb_dv_report r, sub_vif_t s_axi[2], mgr_vif_t m_axi[2],
               axis_vif_t s_axis[2], axis_vif_t m_axis[2], apb_vif_t apb_vif[2], probe_t probes[2],
               int unsigned max_rate);
    rpt = r;
    cyc = 0;
    for (int d = 0; d < 2; d++) begin
      string die = (d == 0) ? "A" : "B";
      mgr_knobs[d] = new();
      sub_knobs[d] = new();
      seq[d] = new(mgr_knobs[d], DW / 8);
      sseq[d] = new(DW / 8);
      mem[d] = new();
      s_vif[d] = s_axi[d];
      mgr_drv[d] = new(s_axi[d], mgr_knobs[d]);
      sub_drv[d] = new(m_axi[d], sub_knobs[d], mem[d]);
      sub_mon[d] = new(s_axi[d], {die, ".s_axi"});
      mgr_mon[d] = new(m_axi[d], {die, ".m_axi"});
      src_drv[d] = new(s_axis[d]);
      sink_drv[d] = new(m_axis[d]);
      src_mon[d] = new(s_axis[d]);
      sink_mon[d] = new(m_axis[d]);
      apb[d] = new(apb_vif[d], rpt, {die, ".apb"});
      probe[d] = probes[d];
      cov[d] = new(probes[d], max_rate);
    end
    sb[0] = new("A->B", rpt, sub_mon[0], mgr_mon[1], src_mon[0], sink_mon[1]);
    sb[1] = new("B->A", rpt, sub_mon[1], mgr_mon[0], src_mon[1], sink_mon[0]);
  endfunction

  // One AXI clock edge.
  function void step();
    cyc++;
    for (int d = 0; d < 2; d++) begin
      sub_mon[d].sample();
      mgr_mon[d].sample();
      src_mon[d].sample();
      sink_mon[d].sample();
    end
    for (int d = 0; d < 2; d++) begin
      mgr_drv[d].cycle();
      sub_drv[d].cycle();
      src_drv[d].cycle();
      sink_drv[d].cycle();
    end
    sb[0].step();
    sb[1].step();
  endfunction

  task run();
    fork
      forever begin
        @(posedge s_vif[0].clk_i);
        step();
      end
      forever begin
        @(posedge probe[0].clk_i);
        cov[0].sample();
        cov[1].sample();
      end
    join_none
  endtask

  // Every driver idle and both directions drained.
  function bit quiet();
    for (int d = 0; d < 2; d++) begin
      if (!mgr_drv[d].idle() || !sub_drv[d].idle() || !src_drv[d].idle()) return 0;
    end
    return sb[0].drained() && sb[1].drained();
  endfunction

  // One line per die of the state a hang report needs.
  function void dump();
    for (int d = 0; d < 2; d++) begin
      rpt.info($sformatf(
               {
                 "die %s: LTSM %s LSM %s link_up %0b credits %0d/%0d/%0d; manager ",
                 "driver queued aw %0d w %0d ar %0d, out wr %0d rd %0d; subordinate ",
                 "driver aw %0d w %0d b %0d r %0d; stream src queued %0d"
               },
               d == 0 ? "A" : "B",
               probe[d].ltsm_state.name(),
               probe[d].lsm_state.name(),
               probe[d].link_up,
               probe[d].credits[0],
               probe[d].credits[1],
               probe[d].credits[2],
               mgr_drv[d].aw_q.size(),
               mgr_drv[d].w_q.size(),
               mgr_drv[d].ar_q.size(),
               mgr_drv[d].wr_out,
               mgr_drv[d].rd_out,
               sub_drv[d].aw_q.size(),
               sub_drv[d].wd_q.size(),
               sub_drv[d].b_q.size(),
               sub_drv[d].r_q.size(),
               src_drv[d].q.size()
               ));
    end
  endfunction

  // Die d alone was reset: its manager-port SoC model forgets the requests it held, and the
  // monitor of that port what it had seen. The requests' sources are answered by the link loss.
  // The reference model of the direction into die d forgets the requests it had seen arrive
  // there: the reset SoC never answers them (their sources get SLVERR instead), so a later
  // response for one of their tags answers a request made after the reset.
  function void flush_manager(int unsigned d);
    dnb_e2e_model into_d = sb[1-d].model;  // sb[0] is A to B, sb[1] B to A
    into_d.wr_at_tag.delete();
    into_d.rd_at_tag.delete();
    into_d.wr_drop_at_tag.delete();
    into_d.rd_drop_at_tag.delete();
    into_d.wr_tag_id.delete();
    into_d.rd_tag_id.delete();
    sub_drv[d].aw_q.delete();
    sub_drv[d].wd_q.delete();
    sub_drv[d].ws_q.delete();
    sub_drv[d].b_q.delete();
    sub_drv[d].r_q.delete();
    sub_drv[d].r_beat.delete();
    sub_drv[d].r_open_valid = 0;
    mgr_mon[d].wr_q.delete();
    mgr_mon[d].ar_q.delete();
    mgr_mon[d].b_q.delete();
    mgr_mon[d].r_q.delete();
    mgr_mon[d].aw_pend.delete();
    mgr_mon[d].wd_q.delete();
    mgr_mon[d].ws_q.delete();
    mgr_mon[d].wl_q.delete();
  endfunction

  // Drop everything queued in the drivers and in flight in the scoreboards (a reset).
  function void flush();
    for (int d = 0; d < 2; d++) begin
      mgr_drv[d].aw_q.delete();
      mgr_drv[d].w_q.delete();
      mgr_drv[d].ar_q.delete();
      mgr_drv[d].aw_shown.delete();
      mgr_drv[d].w_lead_ok.delete();
      mgr_drv[d].w_beat   = 0;
      mgr_drv[d].wr_out   = 0;
      mgr_drv[d].rd_out   = 0;
      mgr_drv[d].wr_taken = 0;
      mgr_drv[d].rd_taken = 0;
      sub_drv[d].aw_q.delete();
      sub_drv[d].wd_q.delete();
      sub_drv[d].ws_q.delete();
      sub_drv[d].b_q.delete();
      sub_drv[d].r_q.delete();
      sub_drv[d].r_beat.delete();
      sub_drv[d].r_open_valid = 0;
      src_drv[d].q.delete();
    end
    sb[0].flush();
    sb[1].flush();
  endfunction
endclass
