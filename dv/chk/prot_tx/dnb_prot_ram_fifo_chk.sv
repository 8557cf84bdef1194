// dnb_prot_ram_fifo_chk: assertions for dnb_prot_ram_fifo, bound from dnb_prot_tx_bind.
//
// Checks: a RAM read never overwrites a word of the read register that is not taken in that
//   cycle, and a direct word never overwrites a holding register word that is not taken; a
//   direct word is written only when no other word stays in the FIFO; the RAM count never
//   exceeds DEPTH and a write never lands in a full RAM; out_valid_o holds with stable
//   out_data_o until out_ready_i.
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
    input logic                 hold_valid_q,
    input logic                 rd_valid_q,
    input logic                 direct,
    input logic                 rd_en,
    input logic [CountBits-1:0] ram_count_q
);

  a_read_reg_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_en && rd_valid_q |-> out_ready_i && !hold_valid_q)
  else $error("dnb_prot_ram_fifo: a RAM read overwrote a word not yet taken");

  a_hold_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    direct && hold_valid_q |-> out_ready_i && !rd_valid_q)
  else $error("dnb_prot_ram_fifo: a direct word overwrote a word not yet taken");

  a_direct_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    direct |-> (ram_count_q == '0) && !rd_en && !(hold_valid_q && rd_valid_q) &&
               (!(hold_valid_q || rd_valid_q) || out_ready_i))
  else $error("dnb_prot_ram_fifo: a direct word passed words still in the FIFO");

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
