// dnb_sync_fifo_chk: assertions for dnb_sync_fifo, bound from dnb_common_bind.
//
// Checks: input valid held with stable data until ready (connected unit); output valid held
//   with stable data until ready unless flushed (the cell); no store when full unless a word
//   leaves in the same cycle, no unload when empty; count_o within [0, DEPTH] and updated by
//   exactly the stores and unloads; flush empties; with FALL_THROUGH=0, out_valid_o and
//   in_ready_o follow the count; a held word is offered (count_o not zero: out_valid_o); data
//   order on a tracked word (the next word taken while none is tracked: it leaves exactly
//   when the words ahead of it have; proved in dv/formal, dnb_sync_fifo_fv).
// Latency and handshakes: none; input-only module.
module dnb_sync_fifo_chk #(
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned DEPTH        = 4,
    parameter  bit          FALL_THROUGH = 1'b0,
    localparam int unsigned CountBits    = $clog2(DEPTH + 1)
) (
    // Ports of the checked FIFO
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic                 in_valid_i,
    input logic                 in_ready_o,
    input logic [    WIDTH-1:0] in_data_i,
    input logic                 out_valid_o,
    input logic                 out_ready_i,
    input logic [    WIDTH-1:0] out_data_o,
    input logic [CountBits-1:0] count_o,
    // Internal array write and read strobes
    input logic                 store,
    input logic                 unload
);

  // Nothing is defined before the first reset (a FIFO whose reset comes from a synchronizer
  // can run on its random initial state for a few cycles), so the checks start after it.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  a_in_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ))
  else $error("dnb_sync_fifo: in_valid_i dropped or in_data_i changed before ready");

  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("dnb_sync_fifo: out_valid_o dropped or out_data_o changed before ready");

  a_no_store_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    store |-> (32'(count_o) < DEPTH) || unload)
  else $error("dnb_sync_fifo: word stored while full");

  a_no_unload_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) unload |-> (count_o != '0))
  else $error("dnb_sync_fifo: word read while empty");

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) 32'(count_o) <= DEPTH)
  else $error("dnb_sync_fifo: count_o %0d above DEPTH", count_o);

  a_count_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    !flush_i |=> (32'(count_o) == 32'($past(
      count_o
  )) + 32'($past(
      store
  )) - 32'($past(
      unload
  ))))
  else $error("dnb_sync_fifo: count_o does not follow the stores and unloads");

  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    flush_i |=> (count_o == '0))
  else $error("dnb_sync_fifo: not empty after flush_i");

  // Tracked word: its data and the number of words ahead of it.
  logic                 in_fire;
  logic                 out_fire;
  logic                 trk_q;
  logic [CountBits-1:0] trk_ahead_q;
  logic [    WIDTH-1:0] trk_data_q;

  assign in_fire  = in_valid_i && in_ready_o;
  assign out_fire = out_valid_o && out_ready_i;

  always @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      trk_q <= 1'b0;
    end else if (!trk_q && in_fire && !(FALL_THROUGH && out_fire && (count_o == '0))) begin
      trk_q       <= 1'b1;
      trk_data_q  <= in_data_i;
      trk_ahead_q <= count_o - CountBits'(out_fire);
    end else if (trk_q && out_fire) begin
      trk_q       <= (trk_ahead_q != '0);
      trk_ahead_q <= trk_ahead_q - 1'b1;
    end
  end

  a_tracked_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen || flush_i)
    trk_q && out_fire && (trk_ahead_q == '0) |-> (out_data_o == trk_data_q))
  else $error("dnb_sync_fifo: tracked word out of order");

  a_held_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    (count_o != '0) |-> out_valid_o)
  else $error("dnb_sync_fifo: a word is held but out_valid_o is low");

  if (!FALL_THROUGH) begin : g_registered
    a_valid_is_nonempty :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
      out_valid_o == (count_o != '0))
    else $error("dnb_sync_fifo: out_valid_o does not match count_o");

    a_ready_is_not_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
      in_ready_o == (32'(count_o) < DEPTH))
    else $error("dnb_sync_fifo: in_ready_o does not match count_o");
  end

endmodule
