// dnb_prot_rx_pool_chk: assertions for dnb_prot_rx_pool, bound from dnb_prot_rx_bind.
//
// Checks: the occupancy never exceeds CREDIT_SLOTS (the partner never sends beyond its
//   credits), neither on the registered count nor with the slots being written; an item is read
//   only when all its slots are in the pool; read data lands only when the output stage has
//   room; out_valid_o holds with stable payload until out_ready_i.
// Latency and handshakes: none; input-only module.
module dnb_prot_rx_pool_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned FSLOTS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned CNTW = $clog2(FSLOTS + 1),
    localparam int unsigned OccBits = $clog2(CFG.CREDIT_SLOTS + 1),
    localparam int unsigned NeedBits = $clog2(dnb_cfg_pkg::beat_slots(CFG) + 1)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         link_up_i,
    input logic [             CNTW-1:0] wr_cnt,
    input logic [          OccBits-1:0] occ_q,
    input logic                         rd_issue,
    input logic [         NeedBits-1:0] need,
    input logic                         inflight_q,
    input logic                         stage_in_ready,
    input logic                         out_valid_o,
    input logic                         out_ready_i,
    input logic                         out_hdr_o,
    input logic [CFG.AXI_DATA_BITS-1:0] out_data_o
);

  a_occ_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(occ_q) + int'(wr_cnt) <= int'(CFG.CREDIT_SLOTS))
  else $error("dnb_prot_rx_pool: pool overrun: %0d + %0d slots", occ_q, wr_cnt);

  a_read_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue |-> int'(need) <= int'(occ_q))
  else $error("dnb_prot_rx_pool: item read before all its slots arrived");

  a_stage_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !link_up_i)
    inflight_q |-> stage_in_ready)
  else $error("dnb_prot_rx_pool: read data arrived with the output stage full");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=>
      out_valid_o && $stable(
      out_hdr_o
  ) && $stable(
      out_data_o
  ))
  else $error("dnb_prot_rx_pool: out_valid_o dropped or payload changed before ready");

endmodule
