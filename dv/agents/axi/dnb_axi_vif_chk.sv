// dnb_axi_vif_chk: dnb_axi_chk on every signal of a dnb_axi_vif (its clock and reset too).
// Parameters as dnb_axi_chk; ID_BITS, ADDR_BITS and DATA_BITS must match the interface's.
module dnb_axi_vif_chk #(
    parameter int unsigned ID_BITS   = 8,
    parameter int unsigned ADDR_BITS = 48,
    parameter int unsigned DATA_BITS = 1024,
    parameter bit          END_CHECK = 1'b1,
    parameter string       NAME      = "axi"
) (
    // The port watched
    dnb_axi_vif vif
);
  dnb_axi_chk #(
      .ID_BITS  (ID_BITS),
      .ADDR_BITS(ADDR_BITS),
      .DATA_BITS(DATA_BITS),
      .END_CHECK(END_CHECK),
      .NAME     (NAME)
  ) u_chk (
      .clk_i    (vif.clk_i),
      .rst_ni   (vif.rst_ni),
      .aw_id    (vif.aw_id),
      .aw_addr  (vif.aw_addr),
      .aw_len   (vif.aw_len),
      .aw_size  (vif.aw_size),
      .aw_burst (vif.aw_burst),
      .aw_lock  (vif.aw_lock),
      .aw_cache (vif.aw_cache),
      .aw_prot  (vif.aw_prot),
      .aw_qos   (vif.aw_qos),
      .aw_region(vif.aw_region),
      .aw_valid (vif.aw_valid),
      .aw_ready (vif.aw_ready),
      .w_data   (vif.w_data),
      .w_strb   (vif.w_strb),
      .w_last   (vif.w_last),
      .w_valid  (vif.w_valid),
      .w_ready  (vif.w_ready),
      .b_id     (vif.b_id),
      .b_resp   (vif.b_resp),
      .b_valid  (vif.b_valid),
      .b_ready  (vif.b_ready),
      .ar_id    (vif.ar_id),
      .ar_addr  (vif.ar_addr),
      .ar_len   (vif.ar_len),
      .ar_size  (vif.ar_size),
      .ar_burst (vif.ar_burst),
      .ar_lock  (vif.ar_lock),
      .ar_cache (vif.ar_cache),
      .ar_prot  (vif.ar_prot),
      .ar_qos   (vif.ar_qos),
      .ar_region(vif.ar_region),
      .ar_valid (vif.ar_valid),
      .ar_ready (vif.ar_ready),
      .r_id     (vif.r_id),
      .r_data   (vif.r_data),
      .r_resp   (vif.r_resp),
      .r_last   (vif.r_last),
      .r_valid  (vif.r_valid),
      .r_ready  (vif.r_ready)
  );
endmodule
