// dnb_flit_unpacker_chk: assertions for dnb_flit_unpacker, bound from dnb_adapter_bind.
//
// Checks: the retry receiver decides exactly the flit held in stage 1 (pipeline alignment);
//   slots reach the FDI only from a delivered DATA flit, per class at most FLIT_SLOTS and in
//   all classes together exactly the flit's non-empty slots (slot-map consistency); a
//   partner credit count never moves by more than the largest pool a partner may advertise,
//   2,048 slots (a count is cumulative and the partner's pool bounds it; dnb_adapter_chk checks
//   the partner's own pool) and never changes without a delivered flit; an ack and a nak are
//   never extracted from the same flit.
// Latency and handshakes: none; input-only module.
module dnb_flit_unpacker_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned FS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned IW = $clog2(FS + 1),
    localparam int unsigned CB = dnb_cfg_pkg::CRED_CNT_BITS,
    localparam int unsigned POOL_MAX = 2048  // largest pool in the parameter exchange
) (
    // Clock and resets of the checked unpacker
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   link_reset_i,
    // Stage 1 and the retry receiver's decision
    input logic                   s1_valid_q,
    input logic                   dec_valid,
    input logic                   take,
    input logic                   take_data,
    input logic [NCL-1:0][IW-1:0] s1_cnt_q,
    // Stage 2 outputs
    input logic [NCL-1:0][IW-1:0] rx_count,
    input logic [NCL-1:0][CB-1:0] cred_partner,
    input logic                   ack_q,
    input logic                   nak_q
);

  // Slots of all classes of one flit: at most NCL x FLIT_SLOTS, with room for a wrong sum.
  localparam int unsigned TotalBits = $clog2(NCL * FS + 1) + 1;

  logic [TotalBits-1:0] s1_total;
  logic [TotalBits-1:0] rx_total;

  assign s1_total = TotalBits'(s1_cnt_q[0]) + TotalBits'(s1_cnt_q[1]) + TotalBits'(s1_cnt_q[2]);
  assign rx_total = TotalBits'(rx_count[0]) + TotalBits'(rx_count[1]) + TotalBits'(rx_count[2]);

  a_dec_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid == s1_valid_q)
  else $error("dnb_flit_unpacker: retry decision not aligned with stage 1");

  a_rx_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_total <= TotalBits'(FS))
  else $error("dnb_flit_unpacker: %0d slots delivered in one cycle", rx_total);

  a_rx_only_delivered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take_data |=> (rx_total == '0))
  else $error("dnb_flit_unpacker: slots on the FDI from a flit not delivered");

  a_rx_all_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_data |=> (rx_total == $past(
      s1_total
  )))
  else $error("dnb_flit_unpacker: delivered slots differ from the flit's slot map");

  for (genvar c = 0; c < NCL; c++) begin : g_cred
    logic [CB-1:0] prev_q;
    logic [CB-1:0] delta;

    always_ff @(posedge clk_i) begin
      prev_q <= cred_partner[c];
    end

    assign delta = cred_partner[c] - prev_q;

    a_cred_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i) $past(
        rst_ni
    ) && !$past(
        link_reset_i
    ) |-> (delta <= CB'(POOL_MAX)))
    else $error("dnb_flit_unpacker: class %0d partner count moved by %0d", c, delta);

    a_cred_only_delivered :
    assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i) $past(
        rst_ni
    ) && !$past(
        link_reset_i
    ) && !$past(
        take
    ) |-> (delta == '0))
    else $error("dnb_flit_unpacker: class %0d partner count changed without a flit", c);
  end

  a_ack_nak_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ack_q && nak_q))
  else $error("dnb_flit_unpacker: ack and nak from one flit");

endmodule
