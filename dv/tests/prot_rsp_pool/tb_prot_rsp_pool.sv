// tb_prot_rsp_pool: requests and responses draw from separate credit pools (formats section,
// credits), so a full request queue never blocks the response that would drain it.
// Die 1's SoC takes no request on its manager port (all readies low) until its own requests
// to die 0 have been answered. Die 0 sends long writes to die 1 until die 1's request pool is
// full and die 0's request credits are used up; die 1 then sends reads and writes to die 0,
// whose responses travel in the response class from die 0 while die 0's request class is
// stalled. Checks: die 0's request class is out of credits while die 1's requests are answered
// (the loopback model's counts), every die 1 request is answered within the time limit with
// the right data, die 0's stream packets still arrive; then die 1's SoC takes requests and all
// of die 0's writes complete.
module tb_prot_rsp_pool;
  import dnb_axi_agent_pkg::*;
  import tb_prot_pkg::*;
  import dnb_dv_pkg::*;

  localparam dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned BS = dnb_cfg_pkg::beat_slots(CFG);
  localparam int unsigned POOL = CFG.CREDIT_SLOTS;

  tb_prot_bench #(
      .CFG (CFG),
      .NAME("prot_rsp_pool")
  ) u_bench ();

  dnb_dv_report rpt;

  // Request slots die 0 has sent and not had returned.
  function automatic int unsigned req_unreturned();
    return int'(12'(u_bench.u_loop.sent_cnt[0][dnb_pkg::CL_REQ] -
                    u_bench.u_loop.given[0][dnb_pkg::CL_REQ]));
  endfunction

  initial begin
    bit ok;
    int unsigned low;
    dnb_axis_beat q[$];
    rpt = new("prot_rsp_pool");
    u_bench.wait_ready();
    u_bench.link_up = 1'b1;
    repeat (20) @(posedge u_bench.lclk);
    u_bench.env.sub[1].accept = 0;
    // Die 0: long writes, more than die 1's request pool holds.
    for (int i = 0; i < 40; i++) begin
      u_bench.env.mgr[0].send(u_bench.env.seq[0].make(
                              1'b1, 8'(i % 4), 48'h1000 * i, 8'd15, 3'($clog2(DW / 8)), BURST_INCR
                              ));
    end
    ok = 0;
    for (int t = 0; t < 5000 && !ok; t++) begin
      @(posedge u_bench.lclk);
      ok = req_unreturned() + BS > POOL;
    end
    rpt.check(
        ok, $sformatf(
        "die 0 request credits not used up: %0d of %0d slots unreturned", req_unreturned(), POOL));
    // Die 1: reads and writes to die 0, and die 0 keeps sending stream packets to die 1.
    for (int i = 0; i < 16; i++) begin
      u_bench.env.mgr[1].send(u_bench.env.seq[1].next(1'(i % 2)));
    end
    for (int i = 0; i < 10; i++) u_bench.env.sseq[0].packet(q);
    foreach (q[i]) u_bench.env.src[0].send(q[i]);
    ok  = 0;
    low = POOL;
    for (int t = 0; t < 20000 && !ok; t++) begin
      @(posedge u_bench.aclk);
      ok = u_bench.env.mgr[1].idle() && u_bench.env.asb[1].unanswered() == 0 &&
           u_bench.env.src[0].idle() && u_bench.env.ssb[0].exp_q.size() == 0;
      if (req_unreturned() < low) low = req_unreturned();
    end
    rpt.check(ok, "die 1's requests (or die 0's stream) blocked behind die 0's full request pool");
    rpt.check(low + BS > POOL, $sformatf(
              "die 0's request class was not stalled throughout (%0d)", low));
    rpt.check(u_bench.env.asb[0].n_b == 0, "die 0 writes answered while die 1's SoC was stalled");
    // Die 1's SoC takes requests again: everything drains.
    u_bench.env.sub[1].accept = 1;
    u_bench.wait_quiet(100000, ok);
    rpt.check(ok, "die 0's writes not all answered after die 1's SoC resumed");
    u_bench.env.final_check();
    u_bench.u_loop.rpt.summary();
    rpt.summary();
    u_bench.done = 1'b1;
    dnb_dv_report::final_report("prot_rsp_pool");
    $finish;
  end
endmodule
