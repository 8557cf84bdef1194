// ICGx1_ASAP7_75t_R: simulation model of the ASAP7 integrated clock gate cell, for simulating a
// synthesized netlist; synthesis uses the platform's Liberty cell. A black box to Yosys (make
// elab reads the synthesis view and keeps the cell as an instance, as the flow does).
//
// Function: GCLK follows CLK while the enable (ENA or SE) latched during the low phase of CLK
//   is high; otherwise GCLK stays low.
// Latency: none (the gate starts or stops at the next rising edge). Handshakes: none.
(* blackbox *)
module ICGx1_ASAP7_75t_R (
    // Clock in
    input  logic CLK,
    // Functional and scan enable
    input  logic ENA,
    input  logic SE,
    // Gated clock
    output logic GCLK
);

  logic en_latched;

  // Intentional latch: transparent while CLK is low.
  always_latch begin
    if (!CLK) begin
      en_latched = ENA | SE;
    end
  end

  assign GCLK = CLK & en_latched;

endmodule
