// dnb_axis_vif_conn_dst: joins a verification dnb_axis_vif to a design's dnb_axis_if;
// the agent is the sink: it takes the design's stream output.
// Pure wiring, no latency.
module dnb_axis_vif_conn_dst (
    // Agent side
    dnb_axis_vif vif,
    // Design side
    dnb_axis_if  dut
);
  assign vif.t_data  = dut.t_data;
  assign vif.t_keep  = dut.t_keep;
  assign vif.t_last  = dut.t_last;
  assign vif.t_dest  = dut.t_dest;
  assign vif.t_user  = dut.t_user;
  assign vif.t_valid = dut.t_valid;
  assign dut.t_ready = vif.t_ready;
endmodule
