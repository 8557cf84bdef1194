// dnb_prot_tx_group_chk: assertions for dnb_prot_tx_group, bound from dnb_prot_tx_bind.
//
// Checks: the descriptor and data outputs hold valid with a stable payload until ready; the
//   open group holds 1..8 beats and never grows past 8; a sealed group takes no beat; at most
//   one descriptor per cycle is pushed, and only when the descriptor FIFO has room; a
//   descriptor never waits more than one cycle for the data FIFO to show a beat (the senders
//   send a header only with its first beat).
// Latency and handshakes: none; input-only module.
module dnb_prot_tx_group_chk #(
    parameter  int unsigned DATA_BITS = 1024,
    parameter  int unsigned DESC_BITS = 16,
    localparam int unsigned CntBits   = $clog2(dnb_pkg::MAX_GROUP_BEATS + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 desc_valid_o,
    input logic                 desc_ready_i,
    input logic [DESC_BITS-1:0] desc_o,
    input logic                 data_valid_o,
    input logic                 data_ready_i,
    input logic [DATA_BITS-1:0] data_o,
    input logic                 open_q,
    input logic                 sealed_q,
    input logic [  CntBits-1:0] cnt_q,
    input logic                 join_grp,
    input logic                 push,
    input logic                 desc_in_ready
);

  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(
      desc_o
  ))
  else $error("dnb_prot_tx_group: descriptor dropped or changed before ready");

  a_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid_o && !data_ready_i |=> data_valid_o && $stable(
      data_o
  ))
  else $error("dnb_prot_tx_group: beat dropped or changed before ready");

  a_cnt_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q |-> (cnt_q != '0) && (int'(cnt_q) <= int'(dnb_pkg::MAX_GROUP_BEATS)))
  else $error("dnb_prot_tx_group: open group of %0d beats", cnt_q);

  a_sealed_no_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_grp |-> open_q && !sealed_q)
  else $error("dnb_prot_tx_group: a beat joined a sealed or closed group");

  a_desc_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_o && !data_valid_o |=> data_valid_o)
  else $error("dnb_prot_tx_group: descriptor waiting with no beat in the data FIFO");

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> desc_in_ready)
  else $error("dnb_prot_tx_group: descriptor pushed into a full FIFO");

endmodule
