// dnb_prot_tx_axi_chk: assertions for dnb_prot_tx_axi, bound from dnb_prot_tx_bind.
//
// Checks: the request item output holds valid with a stable payload until ready; a tracker
//   allocation is requested only when its header FIFO has room; counts in range: WS parts
//   sent for the head beat, open and dead W bursts (dead ones among the open ones), dead
//   header FIFO entries within each FIFO's occupancy, W beats owed by tracked writes within
//   two OUTSTANDING windows; a dead header leaves no item; one implied-strobe entry per open
//   W burst.
// Latency and handshakes: none; input-only module.
module dnb_prot_tx_axi_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG       = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           DW        = CFG.AXI_DATA_BITS,
    localparam int unsigned           BurstBits = 10,
    localparam int unsigned           OwedBits  = 10
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          item_valid_o,
    input logic                                          item_ready_i,
    input logic                                          item_hdr_o,
    input logic        [                         DW-1:0] item_data_o,
    input logic                                          aw_alloc,
    input logic                                          ar_alloc,
    input logic                                          awh_in_ready,
    input logic                                          arh_in_ready,
    input logic        [                            1:0] part_q,
    input logic        [                  BurstBits-1:0] bursts_q,
    input logic        [                  BurstBits-1:0] dead_q,
    input logic        [                            1:0] awh_count,
    input logic        [                            1:0] arh_count,
    input logic        [                            1:0] awh_dead_q,
    input logic        [                            1:0] arh_dead_q,
    input logic signed [                   OwedBits-1:0] owed_q,
    input logic                                          awh_take,
    input logic                                          arh_take,
    input logic                                          awh_dead,
    input logic                                          arh_dead,
    input logic                                          hold_q,
    input logic                                          out_in_valid,
    input logic                                          sel_aw,
    input logic                                          sel_ar,
    input logic        [$clog2(2*CFG.OUTSTANDING+1)-1:0] info_count
);
  localparam int N = int'(CFG.OUTSTANDING);
  localparam int NParts = int'(dnb_cfg_pkg::strb_slots(CFG));

  a_item_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o && !item_ready_i |=>
      item_valid_o && $stable(
      item_hdr_o
  ) && $stable(
      item_data_o
  ))
  else $error("dnb_prot_tx_axi: request item dropped or changed before ready");

  a_alloc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (aw_alloc -> awh_in_ready) && (ar_alloc -> arh_in_ready))
  else $error("dnb_prot_tx_axi: tracker allocation without header FIFO room");

  a_parts_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(part_q) <= NParts)
  else $error("dnb_prot_tx_axi: %0d WS parts sent for one beat", part_q);

  a_bursts_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(bursts_q) <= 2 * N) && (dead_q <= bursts_q))
  else $error("dnb_prot_tx_axi: open W bursts %0d, dead %0d", bursts_q, dead_q);

  a_dead_hdr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (awh_dead_q <= awh_count) && (arh_dead_q <= arh_count))
  else $error("dnb_prot_tx_axi: more dead headers than headers queued");

  a_owed_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(owed_q) <= N) && (int'(owed_q) >= -2 * N))
  else $error("dnb_prot_tx_axi: W bursts owed %0d out of range", owed_q);

  // A dead header is consumed without an item, unless it was already offered (held).
  a_dead_hdr_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hold_q && ((sel_aw && awh_dead) || (sel_ar && arh_dead)) |-> !out_in_valid)
  else $error("dnb_prot_tx_axi: a dead AW or AR header was offered to the link");

  // One implied-strobe entry per open W burst.
  a_info_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(info_count) == int'(bursts_q))
  else $error("dnb_prot_tx_axi: %0d strobe entries for %0d open bursts", info_count, bursts_q);

  logic unused;
  assign unused = ^{awh_take, arh_take};

endmodule
