// dnb_skid_buffer_chk: assertions for dnb_skid_buffer, bound from dnb_common_bind.
//
// Checks: input valid held with stable data until ready (connected unit; a drop is reported
//   RST_LAG cycles late, and not when this cell's reset follows it within them, as after a
//   source's own reset ahead of the synchronized one); output valid held
//   with stable data until ready (the cell); the skid entry is used only behind a full output
//   entry; in_ready_o is low exactly while the skid entry is full.
//   Reference queue of 2 word(s) fed by the handshakes: no word delivered that was not
//   taken (no duplication), never more than 2 held, a held word offered, words in order
//   (proved in dv/formal, dnb_skid_buffer_fv).
// Latency and handshakes: none; input-only module.
module dnb_skid_buffer_chk #(
    parameter int unsigned WIDTH   = 32,
    // Cycles from a source's reset to this cell's: dnb_reset_sync's STAGES + 1 at two stages
    parameter int unsigned RST_LAG = 3
) (
    // Ports of the checked buffer
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [WIDTH-1:0] out_data_o,
    // Internal skid entry flag
    input logic             skid_valid_q
);

  // Input hold (the connected source), a drop reported RST_LAG cycles late (dnb_in_hold_chk).
  dnb_in_hold_chk #(
      .WIDTH  (WIDTH),
      .RST_LAG(RST_LAG),
      .CELL   ("dnb_skid_buffer")
  ) u_in_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .ready_i(in_ready_o),
      .data_i (in_data_i)
  );

  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("dnb_skid_buffer: out_valid_o dropped or out_data_o changed before ready");

  a_skid_behind_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_o)
  else $error("dnb_skid_buffer: skid entry full with the output entry empty");

  a_ready_is_skid_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == !skid_valid_q)
  else $error("dnb_skid_buffer: in_ready_o does not match the skid entry");

  localparam int unsigned Capacity = 2;

  logic                    ref_in_fire;
  logic                    ref_out_fire;
  int unsigned             ref_n_q;
  logic        [WIDTH-1:0] ref_q        [Capacity];

  assign ref_in_fire  = in_valid_i && in_ready_o;
  assign ref_out_fire = out_valid_o && out_ready_i;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_n_q <= 0;
    end else begin
      int unsigned n;
      n = ref_n_q;
      if (ref_out_fire && (n != 0)) begin
        for (int unsigned k = 0; k + 1 < Capacity; k++) begin
          ref_q[k] <= ref_q[k+1];
        end
        n = n - 1;
      end
      if (ref_in_fire && (n < Capacity)) begin
        ref_q[n] <= in_data_i;
        n = n + 1;
      end
      ref_n_q <= n;
    end
  end

  a_ref_no_dup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_out_fire |-> (ref_n_q != 0))
  else $error("dnb_skid_buffer: word delivered that was not taken");

  a_ref_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_out_fire && (ref_n_q != 0) |-> (out_data_o == ref_q[0]))
  else $error("dnb_skid_buffer: word delivered out of order or changed");

  a_ref_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_in_fire && !ref_out_fire |-> (ref_n_q < Capacity))
  else $error("dnb_skid_buffer: word taken while 2 are held");

  a_ref_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ref_n_q != 0) |-> out_valid_o)
  else $error("dnb_skid_buffer: a word is held but out_valid_o is low");

endmodule
