// dnb_axi_vif_conn_mgr: joins a verification dnb_axi_vif to a design's dnb_axi_if;
// the agent is the manager: its requests drive the design's subordinate port.
// Pure wiring, no latency.
module dnb_axi_vif_conn_mgr (
    // Agent side
    dnb_axi_vif vif,
    // Design side
    dnb_axi_if  dut
);
  assign dut.aw_id = vif.aw_id;
  assign dut.aw_addr = vif.aw_addr;
  assign dut.aw_len = vif.aw_len;
  assign dut.aw_size = vif.aw_size;
  assign dut.aw_burst = vif.aw_burst;
  assign dut.aw_lock = vif.aw_lock;
  assign dut.aw_cache = vif.aw_cache;
  assign dut.aw_prot = vif.aw_prot;
  assign dut.aw_qos = vif.aw_qos;
  assign dut.aw_region = vif.aw_region;
  assign dut.aw_valid = vif.aw_valid;
  assign dut.w_data = vif.w_data;
  assign dut.w_strb = vif.w_strb;
  assign dut.w_last = vif.w_last;
  assign dut.w_valid = vif.w_valid;
  assign dut.b_ready = vif.b_ready;
  assign dut.ar_id = vif.ar_id;
  assign dut.ar_addr = vif.ar_addr;
  assign dut.ar_len = vif.ar_len;
  assign dut.ar_size = vif.ar_size;
  assign dut.ar_burst = vif.ar_burst;
  assign dut.ar_lock = vif.ar_lock;
  assign dut.ar_cache = vif.ar_cache;
  assign dut.ar_prot = vif.ar_prot;
  assign dut.ar_qos = vif.ar_qos;
  assign dut.ar_region = vif.ar_region;
  assign dut.ar_valid = vif.ar_valid;
  assign dut.r_ready = vif.r_ready;
  assign vif.aw_ready = dut.aw_ready;
  assign vif.w_ready = dut.w_ready;
  assign vif.b_id = dut.b_id;
  assign vif.b_resp = dut.b_resp;
  assign vif.b_valid = dut.b_valid;
  assign vif.ar_ready = dut.ar_ready;
  assign vif.r_id = dut.r_id;
  assign vif.r_data = dut.r_data;
  assign vif.r_resp = dut.r_resp;
  assign vif.r_last = dut.r_last;
  assign vif.r_valid = dut.r_valid;
endmodule
