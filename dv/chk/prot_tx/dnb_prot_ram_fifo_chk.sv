// dnb_prot_ram_fifo_chk: assertions for dnb_prot_ram_fifo, bound from dnb_prot_tx_bind.
//
// Checks: a RAM read or a direct word lands only when the output stage has room (no word
//   dropped), and the two never land in one cycle; the RAM count never exceeds DEPTH and a
//   write never lands in a full RAM; out_valid_o holds with stable out_data_o until
//   out_ready_i.
// Latency and handshakes: none; input-only module.
module dnb_prot_ram_fifo_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned CountBits = $clog2(DEPTH + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 in_valid_i,
    input logic                 in_ready_o,
    input logic                 out_valid_o,
    input logic                 out_ready_i,
    input logic [    WIDTH-1:0] out_data_o,
    input logic                 inflight_q,
    input logic                 direct_q,
    input logic                 stage_in_ready,
    input logic [CountBits-1:0] ram_count_q
);

  a_stage_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (inflight_q || direct_q) |-> stage_in_ready)
  else $error("dnb_prot_ram_fifo: a word arrived with the output stage full");

  a_one_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(inflight_q && direct_q))
  else $error("dnb_prot_ram_fifo: a RAM read and a direct word landed in one cycle");

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(ram_count_q) <= int'(DEPTH))
  else $error("dnb_prot_ram_fifo: RAM count above DEPTH");

  a_no_write_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(ram_count_q) == int'(DEPTH)) |-> !in_ready_o)
  else $error("dnb_prot_ram_fifo: ready while the RAM is full");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("dnb_prot_ram_fifo: out_valid_o dropped or out_data_o changed before ready");

  logic unused;
  assign unused = in_valid_i;

endmodule
