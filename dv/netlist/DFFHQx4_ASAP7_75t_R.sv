// DFFHQx4_ASAP7_75t_R: Verilator model of the ASAP7 rising-edge flop of this name, for the
// synthesized netlist in Verilator (make netlist-test). The platform's own model is built on
// 1995 UDP tables, which Verilator does not take; its flow's stdcell folder reimplements only
// the DFFHQN flops (dff.v), and this cell is written the same way. Icarus reads the platform's
// model instead.
// Function: Q takes D at each rising CLK edge. Latency: one clock. Handshakes: none.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
