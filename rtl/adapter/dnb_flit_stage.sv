// dnb_flit_stage: registered-ready stage on a flit channel (packer to retry transmitter).
//
// Function: a dnb_skid_buffer carries the flit with its format and flags, so in.ready is a
//   flop ("skid register empty") and no path runs from out.ready (the retry transmitter, and
//   through it the CRC generator, the TX gearbox and the PHY's ready) into the source. It
//   counts the DATA flits it holds (data_held_o), so that the link state manager's drain sees
//   a DATA flit here as not yet drained; CTRL and IDLE flits do not count.
// Latency: one cycle. Throughput: one flit per cycle with out.ready high.
// Handshakes: valid/ready on in and out; out holds until out.ready.
// Reset: synchronous; flush_i (level, the transmit path's reset) empties it like rst_ni.
module dnb_flit_stage #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset (link clock)
    input logic clk_i,
    input logic rst_ni,
    // Level: empty, take nothing
    input logic flush_i,
    // Flit channel in (from the packer) and out (to the retry transmitter)
    dnb_flit_if.dst in,
    dnb_flit_if.src out,
    // A DATA flit is held in the stage
    output logic data_held_o
);
  import dnb_pkg::*;

  localparam int unsigned FlitBits = 8 * dnb_cfg_pkg::flit_max_bytes(CFG);
  localparam int unsigned HeadBits = 8 * H68_BYTES;
  // The stage holds two flits at most (output and skid register).
  localparam int unsigned HeldBits = 2;

  // Everything the source drives travels with the flit.
  typedef struct packed {
    logic [FlitBits-1:0] flit;
    fmt_e                fmt;
    logic                bad;
    logic                replay;
  } stage_word_t;

  stage_word_t in_word;
  stage_word_t out_word;
  logic        stage_rst_n;
  logic        in_ready;
  logic        in_take;
  logic        out_take;
  logic        in_is_data;
  logic        out_is_data;

  assign in_word     = '{flit: in.flit, fmt: in.fmt, bad: in.bad, replay: in.replay};
  // The transmit path's reset empties the stage with the packer and the retry transmitter.
  assign stage_rst_n = rst_ni && !flush_i;

  dnb_skid_buffer #(
      .WIDTH($bits(stage_word_t))
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (stage_rst_n),
      .in_valid_i (in.valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_word),
      .out_valid_o(out.valid),
      .out_ready_i(out.ready),
      .out_data_o (out_word)
  );

  assign in.ready   = in_ready && !flush_i;
  assign out.flit   = out_word.flit;
  assign out.fmt    = out_word.fmt;
  assign out.bad    = out_word.bad;
  assign out.replay = out_word.replay;

  // DATA flits held: one in, one out per cycle at most.
  logic [HeldBits-1:0] held_q;

  assign in_take     = in.valid && in.ready;
  assign out_take    = out.valid && out.ready;
  assign in_is_data  = (flit_kind(in.flit[HeadBits-1:0]) == FK_DATA);
  assign out_is_data = (flit_kind(out_word.flit[HeadBits-1:0]) == FK_DATA);

  always_ff @(posedge clk_i) begin
    if (!stage_rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldBits'(in_take && in_is_data) - HeldBits'(out_take && out_is_data);
    end
  end

  assign data_held_o = (held_q != '0);

endmodule
