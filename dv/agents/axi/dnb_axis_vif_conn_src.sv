// dnb_axis_vif_conn_src: joins a verification dnb_axis_vif to a design's dnb_axis_if;
// the agent is the source: it drives the design's stream input.
// Pure wiring, no latency.
module dnb_axis_vif_conn_src (
    // Agent side
    dnb_axis_vif vif,
    // Design side
    dnb_axis_if  dut
);
  assign dut.t_data  = vif.t_data;
  assign dut.t_keep  = vif.t_keep;
  assign dut.t_last  = vif.t_last;
  assign dut.t_dest  = vif.t_dest;
  assign dut.t_user  = vif.t_user;
  assign dut.t_valid = vif.t_valid;
  assign vif.t_ready = dut.t_ready;
endmodule
