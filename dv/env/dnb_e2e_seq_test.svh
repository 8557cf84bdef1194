// dnb_e2e_seq_test: the SEQ interrupt at the top (part of dnb_env_pkg; errors section,
// ERR_SEQ). Only the 256-byte format carries the seq field, so the test needs Baseband-DFE's
// 256-byte flits (one flit per RDI chunk). Under random AXI and stream traffic from die A,
// the bench's RDI rewrite (dnb_e2e_rdi_rewrite) gives K DATA flits that die B receives, one
// at a time and spaced, a wrong seq field (seq ^ 8'h5A) and a CRC field that matches the
// receiver's count (computed from the formats section's CRC-32C, SEQ_TERM included), as a
// transmitter that writes a wrong field would send them. Checked on die B, for the first:
// ERR_FIRST valid with the SEQ code of the registers section (INT_STATUS bit 2: CRC is 1, SEQ
// 2) in LTSM state ACTIVE, INT_STATUS.SEQ set, irq with the bit enabled, W1C clearing it;
// after all K: CNT_SEQ_ERR = K on die B, CNT_REPLAY = K on die A (the flit is handled as a CRC
// error: dropped, nak, replay), every DATA flit the rewrite looked at checked against the
// bench's CRC first, and nothing lost, duplicated or reordered (reference model).
class dnb_e2e_seq_test #(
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
  localparam int unsigned K = 3;  // rewritten flits
  localparam bit [3:0] SPEC_ERR_SEQ = 4'd2;  // registers section: INT_STATUS bit / code

  // Asks for one rewrite on die B and waits until it was made.
  task rewrite_one(string what);
    int unsigned n0 = dnb_e2e_inject_pkg::seq_done[1];
    int unsigned waited = 0;
    dnb_e2e_inject_pkg::seq_req[1] = n0 + 1;
    while (dnb_e2e_inject_pkg::seq_done[1] == n0 && waited < 50000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(dnb_e2e_inject_pkg::seq_done[1] == n0 + 1, $sformatf(
              "%s: no DATA flit to rewrite at die B within %0d cycles", what, waited));
    rpt.info($sformatf(
             "%s: die B received a DATA flit with seq field 0x%02h for 0x%02h, CRC matching",
             what,
             dnb_e2e_inject_pkg::seq_new[1],
             dnb_e2e_inject_pkg::seq_orig[1]
             ));
  endtask

  virtual task body();
    bit [31:0] v;
    bit [31:0] bit_v;
    set_backpressure(90, 10);
    reset_and_train();
    rd(1, "STATUS", v);
    if (fget("STATUS", "FORMAT", v) != 32'(dnb_spec_consts_pkg::SPEC_FMT_256)) begin
      rpt.error($sformatf("SEQ: STATUS 0x%08h, the link is not in the 256-byte format", v));
      return;
    end
    wr(1, "INT_STATUS", 32'hFFFF_FFFF);
    wr(1, "ERR_CLR", fval("ERR_CLR", "CLEAR", 1));
    wr(1, "CNT_CLR", fval("CNT_CLR", "CLEAR", 1));
    wr(0, "CNT_CLR", fval("CNT_CLR", "CLEAR", 1));
    rd(1, "ERR_FIRST", v);
    rpt.check(fget("ERR_FIRST", "VALID", v) == 0, $sformatf("ERR_FIRST 0x%08h after ERR_CLR", v));
    queue_random(0, n_bursts, n_bursts, n_bursts / 4);
    queue_random(1, n_bursts / 4, n_bursts / 4, 0);
    wait_lclk(500);
    rewrite_one("rewrite 1");
    wait_lclk(200);
    rd(1, "ERR_FIRST", v);
    rpt.check(
        fget("ERR_FIRST", "VALID", v) == 1 && fget("ERR_FIRST", "CODE", v
        ) == 32'(SPEC_ERR_SEQ) && fget("ERR_FIRST", "LTSM_STATE", v
        ) == 32'(dnb_spec_consts_pkg::SPEC_LT_ACTIVE), $sformatf(
        "die B ERR_FIRST 0x%08h: expected code %0d (SEQ) in LTSM state ACTIVE", v, SPEC_ERR_SEQ));
    bit_v = fval("INT_STATUS", "SEQ", 1);
    rd(1, "INT_STATUS", v);
    rpt.check((v & bit_v) != 0, $sformatf("die B INT_STATUS 0x%08h without SEQ", v));
    wr(1, "INT_ENABLE", bit_v);
    wait_lclk(20);
    rpt.check(env.probe[1].irq == 1'b1, "die B irq low with INT_ENABLE.SEQ set");
    wr(1, "INT_STATUS", bit_v);
    rd(1, "INT_STATUS", v);
    rpt.check((v & bit_v) == 0, $sformatf("die B INT_STATUS 0x%08h: SEQ not cleared by W1C", v));
    wait_lclk(20);
    rpt.check(env.probe[1].irq == 1'b0, "die B irq still high after INT_STATUS.SEQ was cleared");
    wr(1, "INT_ENABLE", 32'h0);
    for (int k = 1; k < K; k++) begin
      wait_lclk(2000);
      rewrite_one($sformatf("rewrite %0d", k + 1));
    end
    wait_quiet(400000, "traffic across the SEQ errors");
    rd(1, "CNT_SEQ_ERR", v);
    rpt.check(v == K, $sformatf("die B CNT_SEQ_ERR %0d, expected %0d", v, K));
    rd(0, "CNT_REPLAY", v);
    rpt.check(v == K, $sformatf("die A CNT_REPLAY %0d, expected %0d (one per SEQ error)", v, K));
    rd(1, "CNT_CRC_ERR", v);
    rpt.info($sformatf("die B CNT_CRC_ERR %0d", v));
    rpt.check(dnb_e2e_inject_pkg::seq_bad_orig[1] == 0, $sformatf(
              "%0d DATA flits at die B failed the bench's CRC before the rewrite",
              dnb_e2e_inject_pkg::seq_bad_orig[1]
              ));
    traffic(n_bursts / 2, "after the SEQ errors");
  endtask
endclass
