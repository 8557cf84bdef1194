// dnb_crc_gen_chk: assertions for dnb_crc_gen, bound from dnb_adapter_bind.
//
// Checks: out holds valid and flit until ready; in.ready is high exactly when stage 1 is empty
//   or moves on; the pipeline holds 0 to 2 flits and out.valid rises only for a flit accepted
//   at least 2 cycles before; the sequence term of a flit without sequence number is zero; a
//   Raw flit leaves unchanged; control outputs are never unknown after reset.
// Latency and handshakes: none; input-only module.
module dnb_crc_gen_chk #(
    parameter int unsigned FlitBits = 2048
) (
    // Clock and reset of the checked generator
    input logic                         clk_i,
    input logic                         rst_ni,
    // Input and output handshakes
    input logic                         in_valid,
    input logic                         in_ready,
    input logic                         out_valid,
    input logic                         out_ready,
    input logic          [FlitBits-1:0] out_flit,
    // Pipeline state and the sequence term
    input logic                         s1_valid_q,
    input logic                         s1_move,
    input dnb_pkg::fmt_e                s1_fmt_q,
    input logic          [FlitBits-1:0] s1_flit_q,
    input logic                         out_free,
    input logic                         seq_en_i,
    input logic          [        15:0] term16
);
  logic [1:0] in_flight_q;
  logic       accept;
  logic       leave;

  assign accept = in_valid && in_ready;
  assign leave  = out_valid && out_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 2'(accept) - 2'(leave);
    end
  end

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !out_ready |=> out_valid && $stable(
      out_flit
  ))
  else $error("dnb_crc_gen: out dropped or changed a flit before ready");

  a_ready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready == (!s1_valid_q || out_free))
  else $error("dnb_crc_gen: in.ready does not follow the stage-1 occupancy");

  a_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_flight_q <= 2'd2) && (in_flight_q == 2'(s1_valid_q) + 2'(out_valid)))
  else $error("dnb_crc_gen: %0d flits in a 2-stage pipeline", in_flight_q);

  a_no_early_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(out_valid) |-> $past(s1_valid_q))
  else $error("dnb_crc_gen: a flit left without passing stage 1");

  a_no_term_without_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid && !seq_en_i |-> term16 == '0)
  else $error("dnb_crc_gen: a sequence term for a flit without sequence number");

  a_raw_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_move && (s1_fmt_q == dnb_pkg::FMT_RAW) |=> out_flit == $past(
      s1_flit_q
  ))
  else $error("dnb_crc_gen: a Raw flit was changed");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_ready, out_valid}))
  else $error("dnb_crc_gen: in.ready or out.valid unknown");
endmodule
