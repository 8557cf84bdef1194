// dnb_axi_if: one AXI4 port (no USER signals), AXI clock domain. Valid/ready on every channel;
// valid holds with stable payload until ready (AMBA AXI4 handshake rules).
// Modports: manager and subordinate (the whole port), and the split views the bridges use:
// sub_req (AW, W, AR into the TX bridge), sub_rsp (B, R out of the RX bridge), mgr_req (AW, W,
// AR out of the RX bridge), mgr_rsp (B, R into the TX bridge).
interface dnb_axi_if #(
    parameter int unsigned ID_BITS   = 8,
    parameter int unsigned ADDR_BITS = 48,
    parameter int unsigned DATA_BITS = 1024
);
  localparam int unsigned STRB_BITS = DATA_BITS / 8;

  logic [  ID_BITS-1:0] aw_id;
  logic [ADDR_BITS-1:0] aw_addr;
  logic [          7:0] aw_len;
  logic [          2:0] aw_size;
  logic [          1:0] aw_burst;
  logic                 aw_lock;
  logic [          3:0] aw_cache;
  logic [          2:0] aw_prot;
  logic [          3:0] aw_qos;
  logic [          3:0] aw_region;
  logic                 aw_valid;
  logic                 aw_ready;
  logic [DATA_BITS-1:0] w_data;
  logic [STRB_BITS-1:0] w_strb;
  logic                 w_last;
  logic                 w_valid;
  logic                 w_ready;
  logic [  ID_BITS-1:0] b_id;
  logic [          1:0] b_resp;
  logic                 b_valid;
  logic                 b_ready;
  logic [  ID_BITS-1:0] ar_id;
  logic [ADDR_BITS-1:0] ar_addr;
  logic [          7:0] ar_len;
  logic [          2:0] ar_size;
  logic [          1:0] ar_burst;
  logic                 ar_lock;
  logic [          3:0] ar_cache;
  logic [          2:0] ar_prot;
  logic [          3:0] ar_qos;
  logic [          3:0] ar_region;
  logic                 ar_valid;
  logic                 ar_ready;
  logic [  ID_BITS-1:0] r_id;
  logic [DATA_BITS-1:0] r_data;
  logic [          1:0] r_resp;
  logic                 r_last;
  logic                 r_valid;
  logic                 r_ready;

  modport manager(
      output aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      output aw_region, aw_valid, w_data, w_strb, w_last, w_valid, b_ready,
      output ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      output ar_region, ar_valid, r_ready,
      input aw_ready, w_ready, b_id, b_resp, b_valid, ar_ready, r_id, r_data, r_resp, r_last,
      input r_valid
  );
  modport subordinate(
      input aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      input aw_region, aw_valid, w_data, w_strb, w_last, w_valid, b_ready,
      input ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      input ar_region, ar_valid, r_ready,
      output aw_ready, w_ready, b_id, b_resp, b_valid, ar_ready, r_id, r_data, r_resp, r_last,
      output r_valid
  );
  modport sub_req(
      input aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      input aw_region, aw_valid, w_data, w_strb, w_last, w_valid,
      input ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      input ar_region, ar_valid,
      output aw_ready, w_ready, ar_ready
  );
  modport sub_rsp(
      output b_id, b_resp, b_valid, r_id, r_data, r_resp, r_last, r_valid,
      input b_ready, r_ready
  );
  modport mgr_req(
      output aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      output aw_region, aw_valid, w_data, w_strb, w_last, w_valid,
      output ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      output ar_region, ar_valid,
      input aw_ready, w_ready, ar_ready
  );
  modport mgr_rsp(
      input b_id, b_resp, b_valid, r_id, r_data, r_resp, r_last, r_valid,
      output b_ready, r_ready
  );
  modport monitor(
      input aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      input aw_region, aw_valid, aw_ready, w_data, w_strb, w_last, w_valid, w_ready,
      input b_id, b_resp, b_valid, b_ready,
      input ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      input ar_region, ar_valid, ar_ready, r_id, r_data, r_resp, r_last, r_valid, r_ready
  );
endinterface
