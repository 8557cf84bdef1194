// dnb_axi_vif_conn_sub: joins a verification dnb_axi_vif to a design's dnb_axi_if;
// the agent is the subordinate: it answers the design's manager port.
// Pure wiring, no latency.
module dnb_axi_vif_conn_sub (
    // Agent side
    dnb_axi_vif vif,
    // Design side
    dnb_axi_if  dut
);
  assign dut.aw_ready = vif.aw_ready;
  assign dut.w_ready = vif.w_ready;
  assign dut.b_id = vif.b_id;
  assign dut.b_resp = vif.b_resp;
  assign dut.b_valid = vif.b_valid;
  assign dut.ar_ready = vif.ar_ready;
  assign dut.r_id = vif.r_id;
  assign dut.r_data = vif.r_data;
  assign dut.r_resp = vif.r_resp;
  assign dut.r_last = vif.r_last;
  assign dut.r_valid = vif.r_valid;
  assign vif.aw_id = dut.aw_id;
  assign vif.aw_addr = dut.aw_addr;
  assign vif.aw_len = dut.aw_len;
  assign vif.aw_size = dut.aw_size;
  assign vif.aw_burst = dut.aw_burst;
  assign vif.aw_lock = dut.aw_lock;
  assign vif.aw_cache = dut.aw_cache;
  assign vif.aw_prot = dut.aw_prot;
  assign vif.aw_qos = dut.aw_qos;
  assign vif.aw_region = dut.aw_region;
  assign vif.aw_valid = dut.aw_valid;
  assign vif.w_data = dut.w_data;
  assign vif.w_strb = dut.w_strb;
  assign vif.w_last = dut.w_last;
  assign vif.w_valid = dut.w_valid;
  assign vif.b_ready = dut.b_ready;
  assign vif.ar_id = dut.ar_id;
  assign vif.ar_addr = dut.ar_addr;
  assign vif.ar_len = dut.ar_len;
  assign vif.ar_size = dut.ar_size;
  assign vif.ar_burst = dut.ar_burst;
  assign vif.ar_lock = dut.ar_lock;
  assign vif.ar_cache = dut.ar_cache;
  assign vif.ar_prot = dut.ar_prot;
  assign vif.ar_qos = dut.ar_qos;
  assign vif.ar_region = dut.ar_region;
  assign vif.ar_valid = dut.ar_valid;
  assign vif.r_ready = dut.r_ready;
endmodule
