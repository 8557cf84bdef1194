// dnb_prot_rx_bsplit_chk: assertions for dnb_prot_rx_bsplit, bound from dnb_prot_rx_bind.
//
// Checks: the B queue never overflows (its count with the B slots being written stays within
//   OUTSTANDING); b_valid_o holds with a stable B until b_ready_i (also across a link loss,
//   which keeps only that B); every received slot goes to
//   exactly one side; the stage's output to the pool and its B slots equal a checker-side
//   split of the received slots, computed one slot after another (the k-th slot that is not
//   a B header, the k-th B header), one cycle later; no B header reaches the pool.
// Latency and handshakes: none; input-only module.
module dnb_prot_rx_bsplit_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned FSLOTS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned CNTW = $clog2(FSLOTS + 1),
    localparam int unsigned SB = dnb_cfg_pkg::SLOT_BITS,
    localparam int unsigned TW = dnb_cfg_pkg::tag_bits(CFG),
    localparam int unsigned N = CFG.OUTSTANDING,
    localparam int unsigned QCntBits = $clog2(N + 1)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        link_up_i,
    input logic [    CNTW-1:0]         rx_count_i,
    input logic [  FSLOTS-1:0]         rx_hdr_i,
    input logic [  FSLOTS-1:0][SB-1:0] rx_slot_i,
    input logic [    CNTW-1:0]         out_count_o,
    input logic [  FSLOTS-1:0]         out_hdr_o,
    input logic [  FSLOTS-1:0][SB-1:0] out_slot_o,
    input logic [    CNTW-1:0]         b_count_q,
    input logic [QCntBits-1:0]         q_count_q,
    input logic                        q_pop,
    input logic                        b_valid_o,
    input logic                        b_ready_i,
    input logic [      TW+1:0]         b_out,
    input logic [    CNTW-1:0]         keep_count,
    input logic [    CNTW-1:0]         b_count
);
  localparam logic [3:0] MsgB = 4'(dnb_pkg::MSG_B);

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(q_count_q) <= int'(N)) &&
    (int'(q_count_q) + int'(b_count_q) - int'(q_pop) <= int'(N)))
  else
    $error("dnb_prot_rx_bsplit: B queue overflow (%0d held, %0d arriving)", q_count_q, b_count_q);

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_out
  ))
  else $error("dnb_prot_rx_bsplit: B dropped or changed before ready");

  a_conserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    link_up_i |-> (int'(keep_count) + int'(b_count) == int'(rx_count_i)))
  else
    $error(
        "dnb_prot_rx_bsplit: %0d slots received, %0d to the pool and %0d B",
        rx_count_i,
        keep_count,
        b_count
    );

  // Reference split, slot after slot.
  logic [  CNTW-1:0]         ref_count;
  logic [FSLOTS-1:0]         ref_hdr;
  logic [FSLOTS-1:0][SB-1:0] ref_slot;
  logic [  CNTW-1:0]         ref_b_count;
  logic [FSLOTS-1:0][TW+1:0] ref_b;

  always_comb begin
    int unsigned nk;
    int unsigned nb;
    nk       = 0;
    nb       = 0;
    ref_hdr  = '0;
    ref_slot = '0;
    ref_b    = '0;
    for (int unsigned j = 0; j < FSLOTS; j++) begin
      if (j < int'(rx_count_i)) begin
        if (rx_hdr_i[j] && (rx_slot_i[j][3:0] == MsgB)) begin
          ref_b[nb] = {TW'(rx_slot_i[j][11:4]), rx_slot_i[j][13:12]};
          nb++;
        end else begin
          ref_hdr[nk]  = rx_hdr_i[j];
          ref_slot[nk] = rx_slot_i[j];
          nk++;
        end
      end
    end
    ref_count   = CNTW'(nk);
    ref_b_count = CNTW'(nb);
  end

  logic [  CNTW-1:0]         exp_count_q;
  logic [FSLOTS-1:0]         exp_hdr_q;
  logic [FSLOTS-1:0][SB-1:0] exp_slot_q;
  logic [  CNTW-1:0]         exp_b_count_q;
  logic [FSLOTS-1:0][TW+1:0] exp_b_q;
  logic                      exp_valid_q;

  always_ff @(posedge clk_i) begin
    exp_valid_q   <= rst_ni && link_up_i;
    exp_count_q   <= ref_count;
    exp_hdr_q     <= ref_hdr;
    exp_slot_q    <= ref_slot;
    exp_b_count_q <= ref_b_count;
    exp_b_q       <= ref_b;
  end

  logic split_ok;

  always_comb begin
    split_ok = (out_count_o == exp_count_q) && (b_count_q == exp_b_count_q);
    for (int unsigned k = 0; k < FSLOTS; k++) begin
      if (k < int'(exp_count_q)) begin
        split_ok = split_ok && (out_hdr_o[k] == exp_hdr_q[k]) && (out_slot_o[k] == exp_slot_q[k]) &&
            !(out_hdr_o[k] && (out_slot_o[k][3:0] == MsgB));
      end
    end
  end

  a_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exp_valid_q && link_up_i |-> split_ok)
  else $error("dnb_prot_rx_bsplit: slots to the pool or B count differ from the received split");

  // The staged B slots: the queue writes b_stage_q, checked through the B queue's order below.
  // B order: a checker-side queue of the expected B's (tag, BRESP) in arrival order.
  logic [TW+1:0] exp_q[$];
  // The model starts at the first reset: before it the B queue's registers hold random
  // power-up values.
  logic reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      exp_q.delete();
    end else if (reset_seen) begin
      if (b_valid_o && b_ready_i) begin
        if (exp_q.size() == 0) begin
          $error("dnb_prot_rx_bsplit: B left the queue with none received");
        end else begin
          if (exp_q[0] != b_out) begin
            $error("dnb_prot_rx_bsplit: B %0h left the queue, %0h expected", b_out, exp_q[0]);
          end
          void'(exp_q.pop_front());
        end
      end
      if (!link_up_i) begin
        // Only a B offered and not taken stays through the loss.
        while (exp_q.size() > ((b_valid_o && !b_ready_i) ? 1 : 0)) void'(exp_q.pop_back());
      end else if (exp_valid_q) begin
        for (int unsigned k = 0; k < FSLOTS; k++) begin
          if (k < int'(exp_b_count_q)) exp_q.push_back(exp_b_q[k]);
        end
      end
    end
  end

endmodule
