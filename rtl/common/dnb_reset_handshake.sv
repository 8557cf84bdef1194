// dnb_reset_handshake: one reset for the crossing state of two clock domains, given to each side
// for a reset of either side however short.
//
// Function: each side has an announce flag (cleared by its own reset) that crosses to the
//   other side, which mirrors it back. After its reset a side raises its announce only once it
//   sees its mirror low, so the other side always sees the low, however short the reset was;
//   a side's output reset (rst_no) is low while its own reset is, while it sees the other
//   side's announce low, and until its own announce has come back high in the mirror. So every
//   reset of either side gives both outputs a low phase that starts after it, and a side leaves
//   it only after the other side's output has been low.
// Latency: rst_no falls 1 cycle after the side's own reset, 2 to 3 cycles after the other
//   side's announce falls (STAGES=2); a side's output stays low at least 2*STAGES cycles of the
//   other clock after its own reset, the other side's at least STAGES cycles of its clock.
// Handshakes: none. Reset inputs must be synchronous to their own clock (dnb_reset_sync), low
//   for at least one cycle; both clocks must run.
module dnb_reset_handshake #(
    parameter int unsigned STAGES = 2
) (
    // Side A: its clock, its synchronized reset, the crossing reset for side A
    input  logic a_clk_i,
    input  logic a_rst_ni,
    output logic a_rst_no,
    // Side B: likewise
    input  logic b_clk_i,
    input  logic b_rst_ni,
    output logic b_rst_no
);

  if (STAGES < 2) begin : g_chk_stages
    $error("dnb_reset_handshake: STAGES must be at least 2");
  end

  logic a_ann_q;  // A's announce: low from A's reset until B has mirrored the low
  logic b_ann_q;
  logic a_mir_q;  // in A: B's announce as A last saw it (B's mirror)
  logic b_mir_q;  // in B: A's announce as B last saw it (A's mirror)
  logic a_sees_b_ann;
  logic b_sees_a_ann;
  logic a_sees_mir;  // B's mirror of A's announce, in A
  logic b_sees_mir;
  logic a_out_q;
  logic b_out_q;

  // The announce copies reset to low: after its own reset a side waits for the other's
  // announce. The mirror copies reset to high: after its own reset a side waits until it has
  // really seen its mirror low, never a reset value.
  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_a_sync_ann (
      .clk_i (a_clk_i),
      .rst_ni(a_rst_ni),
      .d_i   (b_ann_q),
      .q_o   (a_sees_b_ann)
  );

  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_a_sync_mir (
      .clk_i (a_clk_i),
      .rst_ni(a_rst_ni),
      .d_i   (b_mir_q),
      .q_o   (a_sees_mir)
  );

  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_b_sync_ann (
      .clk_i (b_clk_i),
      .rst_ni(b_rst_ni),
      .d_i   (a_ann_q),
      .q_o   (b_sees_a_ann)
  );

  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_b_sync_mir (
      .clk_i (b_clk_i),
      .rst_ni(b_rst_ni),
      .d_i   (a_mir_q),
      .q_o   (b_sees_mir)
  );

  // Side A. The announce rises once the mirror has been seen low: B has then seen the low
  // (B's output fell in the cycle its mirror did), and stays high until A's next reset.
  always_ff @(posedge a_clk_i) begin
    if (!a_rst_ni) begin
      a_ann_q <= 1'b0;
      a_mir_q <= 1'b0;
      a_out_q <= 1'b0;
    end else begin
      a_ann_q <= a_ann_q || !a_sees_mir;
      a_mir_q <= a_sees_b_ann;
      a_out_q <= a_ann_q && a_sees_mir && a_sees_b_ann;
    end
  end

  // Side B, the same.
  always_ff @(posedge b_clk_i) begin
    if (!b_rst_ni) begin
      b_ann_q <= 1'b0;
      b_mir_q <= 1'b0;
      b_out_q <= 1'b0;
    end else begin
      b_ann_q <= b_ann_q || !b_sees_mir;
      b_mir_q <= b_sees_a_ann;
      b_out_q <= b_ann_q && b_sees_mir && b_sees_a_ann;
    end
  end

  assign a_rst_no = a_out_q;
  assign b_rst_no = b_out_q;

endmodule
