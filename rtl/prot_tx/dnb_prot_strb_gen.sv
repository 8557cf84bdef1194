// dnb_prot_strb_gen: implied W strobes of a write burst, beat by beat (formats section, W
// strobes): the byte lanes that AWADDR, AWSIZE, AWBURST and AWLEN give each transfer by the
// AXI4 address and byte-lane rules.
//
// Function: the caller presents the current burst's low address bits, size, burst type and
//   length; strb_o is the implied strobe of its next beat. step_i (a beat of the burst done)
//   moves to the next transfer address; last_i with step_i ends the burst, so the next beat
//   starts from the next burst's AWADDR. Only the address bits below the data width matter:
//   INCR adds the transfer size to the aligned address, WRAP does so inside the wrap length
//   (a power of two: a mask, no modulo), FIXED repeats the address.
// Latency: strb_o is combinational from the inputs and one address register.
// Handshakes: none; step_i and last_i are one-cycle events.
// Reset: synchronous, to the start of a burst.
module dnb_prot_strb_gen #(
    parameter  int unsigned DATA_BITS = 1024,
    localparam int unsigned SW        = DATA_BITS / 8,
    localparam int unsigned AL        = $clog2(SW)
) (
    // Clock and reset
    input  logic          clk_i,
    input  logic          rst_ni,
    // Current burst: address bits below the data width, AxSIZE, AxBURST, AxLEN[3:0] (a WRAP
    // burst has at most 16 transfers; INCR and FIXED do not need the length)
    input  logic [AL-1:0] addr_i,
    input  logic [   2:0] size_i,
    input  logic [   1:0] burst_i,
    input  logic [   3:0] len_i,
    // A beat of the burst is done; it was the burst's last
    input  logic          step_i,
    input  logic          last_i,
    // Implied strobe of the burst's next beat
    output logic [SW-1:0] strb_o
);
  import dnb_pkg::*;

  if ((SW < 4) || ((SW & (SW - 1)) != 0)) begin : g_chk_width
    $error("dnb_prot_strb_gen: DATA_BITS must be a power of two, at least 32");
  end

  localparam int unsigned LB = AL + 5;  // wrap length: up to 16 transfers of SW bytes

  logic          first_q;  // the next beat is the burst's first
  logic [AL-1:0] addr_q;  // address of the next beat after the first
  logic [AL-1:0] cur;  // address of the next beat
  logic [AL-1:0] size_mask;  // bytes per transfer minus one
  logic [AL-1:0] aligned;
  logic [AL-1:0] wrap_mask;  // address bits that count inside a wrap, within the data width
  logic [LB-1:0] wrap_len;
  logic [AL-1:0] incr;
  logic [AL-1:0] next;
  logic [AL-1:0] upper;
  logic [SW-1:0] from_lower;
  logic [SW-1:0] above_upper;

  assign cur = first_q ? addr_i : addr_q;
  assign size_mask = AL'((LB'(1) << size_i) - LB'(1));
  assign aligned = cur & ~size_mask;
  assign wrap_len = (LB'(len_i) + LB'(1)) << size_i;
  assign wrap_mask = (wrap_len >= LB'(SW)) ? '1 : AL'(wrap_len - LB'(1));
  assign incr = aligned + size_mask + AL'(1);

  always_comb begin
    unique case (burst_i)
      AXI_BURST_INCR: next = incr;
      AXI_BURST_WRAP: next = (aligned & ~wrap_mask) | (incr & wrap_mask);
      default: next = cur;
    endcase
  end

  // Lanes from the address up to the end of its aligned transfer.
  assign upper = aligned | size_mask;
  assign from_lower = {SW{1'b1}} << cur;
  assign above_upper = {SW{1'b1}} << upper << 1;
  assign strb_o = from_lower & ~above_upper;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (step_i) begin
      first_q <= last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      addr_q <= next;
    end
  end

endmodule
