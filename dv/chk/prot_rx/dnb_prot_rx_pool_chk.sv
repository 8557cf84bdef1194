// dnb_prot_rx_pool_chk: assertions for dnb_prot_rx_pool, bound from dnb_prot_rx_bind.
//
// Checks: the occupancy never exceeds CREDIT_SLOTS, neither on the registered count nor with
//   the slots being written; an item is read only when all its slots are in the pool; a read
//   never overwrites the banks' read registers while they hold an item not yet taken;
//   out_valid_o holds with stable payload until out_ready_i. Item boundaries against a model of the
//   class's slot stream (the slots received, in order): each item leaving the pool is the stream's
//   next slots, a header alone or up to LEAD header slots (a first one, then WS slots only, at most
//   WS_SLOTS of them) followed by BEAT_SLOTS data slots; cred_released_o is the count of slots the
//   items took; the slots received and not yet released never exceed CREDIT_SLOTS.
// Link loss: the model drops its slots once no item is held on out_* with the link down.
// Latency and handshakes: none; input-only module.
module dnb_prot_rx_pool_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter int unsigned WS_SLOTS = 0,
    localparam int unsigned FSLOTS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned CNTW = $clog2(FSLOTS + 1),
    localparam int unsigned LEAD = 1 + WS_SLOTS,
    localparam int unsigned LW = $clog2(LEAD + 1),
    localparam int unsigned SB = dnb_cfg_pkg::SLOT_BITS,
    localparam int unsigned OccBits = $clog2(CFG.CREDIT_SLOTS + 1),
    localparam int unsigned NeedBits = $clog2(dnb_cfg_pkg::beat_slots(CFG) + LEAD + 1)
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          link_up_i,
    input logic [                      CNTW-1:0]         wr_cnt,
    input logic [                    FSLOTS-1:0]         rx_hdr_i,
    input logic [                    FSLOTS-1:0][SB-1:0] rx_slot_i,
    input logic [                   OccBits-1:0]         occ_q,
    input logic                                          rd_issue,
    input logic [                  NeedBits-1:0]         need,
    input logic                                          inflight_q,
    input logic                                          out_valid_o,
    input logic                                          out_ready_i,
    input logic                                          out_hdr_o,
    input logic [                        LW-1:0]         out_lead_count_o,
    input logic [                      LEAD-1:0][SB-1:0] out_lead_o,
    input logic [         CFG.AXI_DATA_BITS-1:0]         out_data_o,
    input logic [dnb_cfg_pkg::CRED_CNT_BITS-1:0]         cred_released_o
);
  import dnb_pkg::*;

  localparam int unsigned BS = dnb_cfg_pkg::beat_slots(CFG);
  localparam int unsigned CB = dnb_cfg_pkg::CRED_CNT_BITS;

  a_occ_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(occ_q) + int'(wr_cnt) <= int'(CFG.CREDIT_SLOTS))
  else $error("dnb_prot_rx_pool: pool overrun: %0d + %0d slots", occ_q, wr_cnt);

  a_read_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue |-> int'(need) <= int'(occ_q))
  else $error("dnb_prot_rx_pool: item read before all its slots arrived");

  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue && inflight_q |-> out_ready_i)
  else $error("dnb_prot_rx_pool: a read overwrote an item held on out_*");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=>
      out_valid_o && $stable(
      out_hdr_o
  ) && $stable(
      out_lead_count_o
  ) && $stable(
      out_lead_o
  ) && $stable(
      out_data_o
  ))
  else $error("dnb_prot_rx_pool: out_valid_o dropped or payload changed before ready");

  a_lead_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> (int'(out_lead_count_o) <= int'(LEAD)) &&
                    (!out_hdr_o || (out_lead_count_o == '0)))
  else $error("dnb_prot_rx_pool: item with %0d lead slots", out_lead_count_o);

  // Model of the slot stream ---------------------------------------------------------------------
  typedef struct {
    bit          hdr;
    bit [SB-1:0] slot;
  } slot_t;

  slot_t                stream_q                                                             [$];
  bit          [CB-1:0] taken_q;  // slots the items took since the link came up, modulo 4096
  int unsigned          n_items;

  // Slot k of the item on out_*: the lead, then the data (a header alone is one slot).
  function automatic void check_item();
    int unsigned nl = out_hdr_o ? 0 : int'(out_lead_count_o);
    int unsigned nd = out_hdr_o ? 1 : BS;
    int unsigned n_ws = 0;
    if (stream_q.size() < nl + nd) begin
      $error("dnb_prot_rx_pool: item of %0d slots with %0d in the stream", nl + nd,
             stream_q.size());
      return;
    end
    for (int unsigned k = 0; k < nl; k++) begin
      slot_t s = stream_q.pop_front();
      bit    ws = (s.slot[3:0] == MSG_WS);
      if (!s.hdr || (s.slot != out_lead_o[k])) begin
        $error("dnb_prot_rx_pool: lead slot %0d of item %0d is not the stream's next header", k,
               n_items);
      end
      if ((k != 0) && !ws) begin
        $error("dnb_prot_rx_pool: lead slot %0d of item %0d is not a WS slot", k, n_items);
      end
      if (ws) n_ws++;
    end
    if (n_ws > WS_SLOTS) begin
      $error("dnb_prot_rx_pool: item %0d leads with %0d WS slots", n_items, n_ws);
    end
    for (int unsigned k = 0; k < nd; k++) begin
      slot_t s = stream_q.pop_front();
      if ((s.hdr != out_hdr_o) || (s.slot != out_data_o[SB*k+:SB])) begin
        $error("dnb_prot_rx_pool: slot %0d of item %0d (%s) is not the stream's next %s", k,
               n_items, out_hdr_o ? "header" : "beat", out_hdr_o ? "header" : "data slot");
      end
    end
    taken_q = taken_q + CB'(nl + nd);
    n_items++;
  endfunction

  // The freed-slot count is compared before this edge's item: both then count the items that
  // left up to two cycles ago (the count's register).
  bit link_up_q;
  // The model starts at the first reset: before it the pool's registers hold random power-up
  // values.
  bit reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  // One rising edge of the model (a function: its queue updates are blocking by design).
  function automatic void step();
    if (!rst_ni) begin
      reset_seen = 1'b1;
      stream_q.delete();
      taken_q = '0;
      n_items = 0;
    end else if (reset_seen) begin
      if (link_up_i && link_up_q && (cred_released_o != taken_q)) begin
        $error("dnb_prot_rx_pool: cred_released_o %0d, items took %0d slots", cred_released_o,
               taken_q);
      end
      // Slots of this cycle first (an item leaves at the earliest two cycles later).
      for (int unsigned i = 0; i < int'(wr_cnt); i++) begin
        slot_t s;
        s.hdr  = rx_hdr_i[i];
        s.slot = rx_slot_i[i];
        stream_q.push_back(s);
      end
      if (out_valid_o && out_ready_i) check_item();
      if (!link_up_i) begin
        taken_q = '0;
        if (!out_valid_o) stream_q.delete();
      end
      if (stream_q.size() > CFG.CREDIT_SLOTS) begin
        $error("dnb_prot_rx_pool: %0d slots received and not released, pool of %0d",
               stream_q.size(), CFG.CREDIT_SLOTS);
      end
    end
    link_up_q = rst_ni && link_up_i;
  endfunction

  always @(posedge clk_i) step();

endmodule
