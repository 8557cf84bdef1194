// dnb_e2e_excl_test: exclusive pairs of three IDs while a fourth ID streams ordinary reads,
// from die A to die B's SoC and its exclusive monitor (part of dnb_env_pkg). Three IDs compete
// for the EXCL_TAGS pinned tags (protocol section, exclusive pairs), so a pin can pass to
// another ID between a read and its write. Per round, +bursts=N rounds: four ordinary reads of
// ID 0, then per ID 1 to 3 an exclusive read (INCR, at most 128 bytes, aligned to its total)
// of its own 128-byte region and the exclusive write that completes it (the manager issues
// the write once its read has completed). Checks, from the AMBA AXI rules and the protocol
// section (LOCK passes unchanged and the partner's monitor decides):
//  - every R beat of an exclusive read is EXOKAY (die B's monitor supports exclusives), or
//    OKAY where the read was sent as an ordinary one after waiting its bound for a pin
//    (exclusive fallback: all of the read's beats, and its ID's write then fails with OKAY);
//    every ordinary one OKAY; every exclusive write is EXOKAY or OKAY (an exclusive may fail);
//  - each region of die B's memory holds the write's strobed bytes where its write got EXOKAY,
//    and its former contents where it got OKAY;
//  - at least one exclusive write gets EXOKAY: the last exclusive read of the test keeps its
//    pin, since no exclusive read follows to take it;
//  - everything drains within +excl_max=N link cycles (the scoreboard checks each response).
class dnb_e2e_excl_test #(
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
  localparam int unsigned EXCL_IDS = 3;  // IDs 1 to 3 issue exclusive pairs
  localparam int unsigned REGION = 128;  // bytes per exclusive region

  dnb_axi_txn excl_wr[int unsigned][$];  // ID -> its exclusive writes, in order
  bit [1:0] b_resp[int unsigned][$];  // ID -> BRESP seen on die A's port, in order
  int unsigned n_exokay;
  int unsigned n_okay;
  int unsigned n_r_excl;  // R beats of exclusive reads
  int unsigned n_r_plain;  // R beats of ordinary reads
  int unsigned n_r_fallback;  // R beats of exclusive reads answered OKAY (exclusive fallback)
  bit fell_back[int unsigned][$];  // ID -> per exclusive read, answered OKAY
  bit r_first[int unsigned];  // ID -> the next R beat starts a read

  function new();
    super.new();
    n_exokay = 0;
    n_okay = 0;
    n_r_excl = 0;
    n_r_plain = 0;
    n_r_fallback = 0;
  endfunction

  // Start of the region of ID id in round k.
  function bit [MAX_ADDR_BITS-1:0] region(int unsigned id, int unsigned k);
    return MAX_ADDR_BITS'(32'h0010_0000 * id + REGION * k);
  endfunction

  // Responses on die A's subordinate port, sampled at each AXI clock edge.
  task watch_responses();
    forever begin
      @(posedge env.s_vif[0].clk_i);
      if (env.s_vif[0].r_valid && env.s_vif[0].r_ready) begin
        int unsigned id = int'(env.s_vif[0].r_id);
        bit [1:0] r = env.s_vif[0].r_resp;
        if (id >= 1 && id <= EXCL_IDS) begin
          // The beats of one read agree: EXOKAY, or OKAY on all of them after a fallback.
          if (!r_first.exists(id)) r_first[id] = 1'b1;
          n_r_excl++;
          if (r == RESP_OKAY) n_r_fallback++;
          if (r_first[id]) begin
            fell_back[id].push_back(r == RESP_OKAY);
          end else begin
            rpt.check((r == RESP_OKAY) == fell_back[id][$], $sformatf(
                      "exclusive read of ID %0d: RRESP %0d differs from its first beat's", id, r));
          end
          rpt.check(r == RESP_EXOKAY || r == RESP_OKAY, $sformatf(
                    "exclusive read of ID %0d: RRESP %0d", id, r));
          r_first[id] = env.s_vif[0].r_last;
        end else begin
          n_r_plain++;
          rpt.check(r == RESP_OKAY, $sformatf("ordinary read of ID %0d: RRESP %0d", id, r));
        end
      end
      if (env.s_vif[0].b_valid && env.s_vif[0].b_ready) begin
        int unsigned id = int'(env.s_vif[0].b_id);
        bit [1:0] r = env.s_vif[0].b_resp;
        b_resp[id].push_back(r);
        if (r == RESP_EXOKAY) n_exokay++;
        else if (r == RESP_OKAY) n_okay++;
        else rpt.error($sformatf("exclusive write of ID %0d: BRESP %0d", id, r));
      end
    end
  endtask

  // Region contents against the write's outcome (prior: the bytes before the test).
  function void check_region(dnb_axi_txn w, bit [1:0] resp, bit [7:0] prior[$]);
    int unsigned errs = 0;
    for (int unsigned k = 0; k < w.beats(); k++) begin
      bit [MAX_ADDR_BITS-1:0] base = w.beat_addr(k) & ~MAX_ADDR_BITS'(SB - 1);
      int unsigned lo;
      int unsigned hi;
      w.lanes(k, SB, lo, hi);
      for (int unsigned b = lo; b <= hi; b++) begin
        bit [MAX_ADDR_BITS-1:0] a = base + MAX_ADDR_BITS'(b);
        int unsigned off = int'(a - w.addr);
        bit [7:0] exp = prior[off];
        if (resp == RESP_EXOKAY && w.strb[k][b]) exp = w.data[k][8*b+:8];
        if (env.mem[1].read_byte(a) != exp) errs++;
      end
    end
    rpt.check(errs == 0, $sformatf(
              "exclusive write %s answered %0d: %0d bytes of die B's memory differ",
              w.req_str(),
              resp,
              errs
              ));
  endfunction

  virtual task body();
    int unsigned max_cycles;
    int unsigned rounds = n_bursts;
    bit [7:0] prior[int unsigned][$];  // write serial -> region bytes before the test
    if (!$value$plusargs("excl_max=%d", max_cycles)) max_cycles = 200000;
    set_backpressure(80, 10);
    env.mgr_knobs[0].lock_pct = 0;
    reset_and_train();
    fork
      watch_responses();
    join_none
    for (int unsigned k = 0; k < rounds; k++) begin
      for (int unsigned i = 0; i < 4; i++) begin
        dnb_axi_txn r = env.seq[0].next(0);
        r.id   = '0;
        r.lock = 1'b0;
        env.mgr_drv[0].send(r);
      end
      for (int unsigned id = 1; id <= EXCL_IDS; id++) begin
        dnb_axi_txn r = env.seq[0].excl_read(MAX_ID_BITS'(id));
        dnb_axi_txn w;
        r.addr = region(id, k);
        w = env.seq[0].excl_write(r);
        for (int unsigned b = 0; b < REGION; b++) begin
          prior[w.serial].push_back(env.mem[1].read_byte(r.addr + MAX_ADDR_BITS'(b)));
        end
        excl_wr[id].push_back(w);
        env.mgr_drv[0].send(r);
        env.mgr_drv[0].send(w);
      end
    end
    wait_quiet(max_cycles, "excl");
    for (int unsigned id = 1; id <= EXCL_IDS; id++) begin
      rpt.check(b_resp[id].size() == excl_wr[id].size(), $sformatf(
                "ID %0d: %0d B responses for %0d exclusive writes",
                id,
                b_resp[id].size(),
                excl_wr[id].size()
                ));
      foreach (excl_wr[id][j]) begin
        if (j < b_resp[id].size()) begin
          check_region(excl_wr[id][j], b_resp[id][j], prior[excl_wr[id][j].serial]);
          // A write after a fallback read finds no pin: an ordinary tag, no monitor entry.
          if (j < fell_back[id].size() && fell_back[id][j]) begin
            rpt.check(b_resp[id][j] == RESP_OKAY, $sformatf(
                      "ID %0d: exclusive write %0d after a fallback read answered %0d",
                      id,
                      j,
                      b_resp[id][j]
                      ));
          end
        end
      end
    end
    $display(
        "MEASURED top_excl %s exclusive_writes EXOKAY %0d OKAY %0d fallback_beats %0d (%0d rounds)",
        cfg_name, n_exokay, n_okay, n_r_fallback, rounds);
    rpt.check(n_exokay != 0, "no exclusive write succeeded (the last pair keeps its pin)");
    rpt.check(n_r_plain != 0 && n_r_excl != 0, "no R beat seen of ordinary or exclusive reads");
    rpt.check(env.sub_drv[1].n_excl_ok == n_exokay, $sformatf(
              "die B's monitor passed %0d exclusive writes, die A's port saw %0d EXOKAY",
              env.sub_drv[1].n_excl_ok,
              n_exokay
              ));
  endtask
endclass
