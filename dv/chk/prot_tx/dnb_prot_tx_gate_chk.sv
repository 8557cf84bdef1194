// dnb_prot_tx_gate_chk: credit assertions for dnb_prot_tx_gate, bound from dnb_prot_tx_bind.
//
// Checks per class: an item moves to the FDI output register only with the credits for all
//   its slots (1 for a header item, BEAT_SLOTS plus its lead count for a beat item) and only
//   with the link up; a beat item's lead count within the class's maximum; the count never
//   exceeds CREDIT_SLOTS; a return never exceeds the credits in use, so the partner's pool is
//   never overrun; with the link down the counts are home and nothing is offered. B items (RSP
//   only) take no credit, load only with the link up and never together with an R item, and
//   a waiting B item is loaded whenever the output register is free and the R head item
//   cannot go (no R item waiting for credits holds it back).
// Latency and handshakes: none; input-only module.
module dnb_prot_tx_gate_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned Pool = CFG.CREDIT_SLOTS,
    localparam int unsigned CountBits = $clog2(Pool + 1),
    localparam int unsigned TakeBits = $clog2(
        dnb_cfg_pkg::beat_slots(CFG) + dnb_pkg::MAX_LEAD_SLOTS + 1
    ),
    localparam int unsigned LW = dnb_pkg::LEAD_COUNT_BITS,
    localparam int unsigned CB = dnb_cfg_pkg::CRED_CNT_BITS
) (
    input logic                          clk_l_i,
    input logic                          rst_l_ni,
    input logic                          link_up,
    input logic [NCL-1:0]                load,
    input logic [NCL-1:0]                fifo_hdr,
    input logic [NCL-1:0][       LW-1:0] fifo_lead_count,
    input logic [NCL-1:0][ TakeBits-1:0] take,
    input logic [NCL-1:0][CountBits-1:0] avail,
    input logic [NCL-1:0][       CB-1:0] give_q,
    input logic [NCL-1:0]                out_valid_q,
    input logic [NCL-1:0]                load_b,
    input logic                          r_ok_rsp,
    input logic                          out_free_rsp,
    input logic                          b_valid
);
  localparam int unsigned BS = dnb_cfg_pkg::beat_slots(CFG);

  for (genvar c = 0; c < NCL; c++) begin : g_class
    localparam int LS = int'(dnb_pkg::class_lead_slots(c));

    a_take_paid :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni)
      load[c] |-> (int'(take[c]) == (fifo_hdr[c] ? 1 : int'(BS) + int'(fifo_lead_count[c]))) &&
                  (int'(take[c]) <= int'(avail[c])))
    else $error("dnb_prot_tx_gate: class %0d item sent without credits for its slots", c);

    a_lead_max :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni)
      load[c] && !fifo_hdr[c] |-> (int'(fifo_lead_count[c]) <= LS))
    else $error("dnb_prot_tx_gate: class %0d beat item with %0d lead slots", c, fifo_lead_count[c]);

    a_take_only_loaded :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni) !load[c] |-> (take[c] == '0))
    else $error("dnb_prot_tx_gate: class %0d credits taken without an item", c);

    a_load_link :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni) load[c] |-> link_up)
    else $error("dnb_prot_tx_gate: class %0d item loaded with the link down", c);

    a_b_free :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni)
      load_b[c] |-> link_up && !load[c] && (take[c] == '0) && (c == int'(dnb_pkg::CL_RSP)))
    else $error("dnb_prot_tx_gate: class %0d B item took credits or shared a load", c);

    if (c == int'(dnb_pkg::CL_RSP)) begin : g_b
      a_b_not_behind_r :
      assert property (@(posedge clk_l_i) disable iff (!rst_l_ni)
        link_up && b_valid && out_free_rsp && !r_ok_rsp |-> load_b[c])
      else $error("dnb_prot_tx_gate: B item held back while the R item cannot go");
    end

    a_avail_in_pool :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni) int'(avail[c]) <= int'(Pool))
    else $error("dnb_prot_tx_gate: class %0d credit count above the pool", c);

    a_give_in_use :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni)
      link_up |-> (int'(give_q[c]) + int'(avail[c]) <= int'(Pool)))
    else $error("dnb_prot_tx_gate: class %0d partner returned more credits than in use", c);

    a_down_idle :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni) !link_up && !$past(
        link_up
    ) |-> !out_valid_q[c] && (int'(avail[c]) == int'(Pool)))
    else $error("dnb_prot_tx_gate: class %0d not cleared while the link is down", c);
  end

endmodule
