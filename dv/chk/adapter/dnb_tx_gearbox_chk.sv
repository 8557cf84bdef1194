// dnb_tx_gearbox_chk: assertions for dnb_tx_gearbox, bound from dnb_adapter_bind.
//
// Checks: RDI transmit valid/ready (valid and chunk held until ready, except that a flush
//   withdraws them); the accumulator fill never exceeds its size; nothing is sent or taken
//   into the accumulator during a flush; a replay-start flit goes out only after one
//   transfer slot without a chunk; a PDS granule closes a chunk only with zero granules after
//   it to the chunk's end (the exact PDS the receiver requires); a flit is taken only at a
//   fill within the landing shifter's SW-bit range.
// Latency and handshakes: none; input-only module.
module dnb_tx_gearbox_chk #(
    parameter int unsigned RDI_BITS = 2048,
    parameter int unsigned FW       = 8,
    parameter int unsigned WG       = 98,
    parameter int unsigned CG       = 99,
    parameter int unsigned RG       = 64,
    parameter int unsigned SW       = 7
) (
    // Clock, reset and flush of the checked gearbox
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      flush_i,
    // RDI transmit
    input logic                      tx_valid,
    input logic                      tx_ready,
    input logic [RDI_BITS-1:0]       tx_data,
    // Accumulator and replay-start handling
    input logic [      FW-1:0]       fill_q,
    input logic                      accept,
    input logic                      in_valid,
    input logic                      in_ready,
    input logic                      is_rs,
    input logic                      discard,
    input logic                      gap_q,
    // Chunk close with a PDS
    input logic                      close,
    input logic                      emit,
    input logic [      FW-1:0]       pds_pos,
    input logic [      CG-1:0][31:0] comb
);

  logic pds_padding_zero;

  always_comb begin
    pds_padding_zero = (comb[(32'(pds_pos)<CG)?pds_pos : '0] == dnb_pkg::PDS_GRANULE);
    // The closed chunk ends at RG granules of the accumulator after this cycle's chunk left
    // (comb is indexed before the shift).
    for (int unsigned g = 0; g < CG; g++) begin
      if ((g > 32'(pds_pos)) && (g < (emit ? 2 * RG : RG)) && (comb[g] != '0)) begin
        pds_padding_zero = 1'b0;
      end
    end
  end

  a_pds_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) close |-> pds_padding_zero)
  else $error("dnb_tx_gearbox: chunk closed with a PDS that is not followed by zero padding");


  a_rdi_tx_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_valid && !tx_ready && !flush_i |=> flush_i || (tx_valid && $stable(
      tx_data
  )))
  else $error("dnb_tx_gearbox: RDI chunk valid or data changed before ready");

  a_fill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= FW'(WG))
  else $error("dnb_tx_gearbox: accumulator fill %0d above %0d granules", fill_q, WG);

  a_land_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> (32'(fill_q) < (1 << SW)))
  else $error("dnb_tx_gearbox: flit taken at fill %0d, beyond the landing shifter", fill_q);

  a_flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !tx_valid && !accept)
  else $error("dnb_tx_gearbox: chunk sent or flit taken during a flush");

  a_rs_after_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    in_valid && in_ready && is_rs && !discard |-> gap_q)
  else $error("dnb_tx_gearbox: replay-start flit sent without the gap before it");

endmodule
