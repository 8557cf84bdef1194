// dnb_slot_buffer_chk: assertions for dnb_slot_buffer, bound from dnb_adapter_bind.
//
// Checks: an item is accepted only with room for the largest item; the occupancy never exceeds
//   DEPTH; no more slots are taken than the view offers; the occupancy follows the items
//   written and the slots taken; the read and write pointers stay DEPTH-consistent with the
//   occupancy; a beat item carries at most the class's LEAD_SLOTS lead slots (the depth and
//   the banks are sized for them).
// Latency and handshakes: none; input-only module.
module dnb_slot_buffer_chk #(
    parameter int unsigned DEPTH = 24,
    parameter int unsigned CW    = dnb_pkg::SLOT_CNT_BITS,
    parameter int unsigned PW    = 5,
    parameter int unsigned LEAD_SLOTS = 3,
    parameter int unsigned LW    = 2
) (
    // Ports and state of the checked buffer
    input logic          clk_i,
    input logic          rst_ni,
    input logic          flush_i,
    input logic          item_valid_i,
    input logic          item_hdr_i,
    input logic [LW-1:0] item_lead_count_i,
    input logic          ready_o,
    input logic [CW-1:0] avail_o,
    input logic [CW-1:0] take_i,
    input logic [CW-1:0] item_slots,
    input logic [CW-1:0] occ_q,
    input logic [PW-1:0] rd_q,
    input logic [PW-1:0] wr_q
);

  logic [PW:0] rd_plus_occ;

  assign rd_plus_occ = (PW + 1)'(rd_q) + (PW + 1)'(occ_q);

  a_item_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) item_valid_i |-> ready_o)
  else $error("dnb_slot_buffer: item accepted without room for the largest item");

  // On for every class whose bound is below the count field's largest value: every class at
  // RF-control, RSP and STREAM at Baseband-DFE. REQ at Baseband-DFE may carry the field's
  // largest value, so a compare with it could not fail.
  if (LEAD_SLOTS < (1 << LW) - 1) begin : g_lead_bound
    a_lead_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      item_valid_i && !item_hdr_i |-> (32'(item_lead_count_i) <= LEAD_SLOTS))
    else
      $error(
          "dnb_slot_buffer: beat item with %0d lead slots, above %0d", item_lead_count_i, LEAD_SLOTS
      );
  end else begin : g_lead_any
    logic unused_lead;
    assign unused_lead = ^{item_hdr_i, item_lead_count_i};
  end

  a_occ_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occ_q <= CW'(DEPTH))
  else $error("dnb_slot_buffer: occupancy %0d above DEPTH", occ_q);

  a_take_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) take_i <= avail_o)
  else $error("dnb_slot_buffer: take %0d above avail %0d", take_i, avail_o);

  a_occ_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !$past(
      flush_i
  ) |-> (occ_q == CW'($past(
      occ_q
  ) + $past(
      item_slots
  ) - $past(
      take_i
  ))))
  else $error("dnb_slot_buffer: occupancy does not follow the items and takes");

  a_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (PW'((rd_plus_occ >= (PW + 1)'(DEPTH)) ? rd_plus_occ - (PW + 1)'(DEPTH) : rd_plus_occ)
     == wr_q))
  else $error("dnb_slot_buffer: write pointer is not read pointer plus occupancy");

endmodule
