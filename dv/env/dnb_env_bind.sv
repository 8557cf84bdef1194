// dnb_env_bind: binds the FDI protocol checker (dnb_fdi_chk) into every dnb_adapter of the
// end-to-end benches.
module dnb_env_bind;
  bind dnb_adapter dnb_fdi_chk #(
      .CFG(CFG)
  ) u_fdi_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tx_valid     (fdi.tx_valid),
      .tx_ready     (fdi.tx_ready),
      .tx_hdr       (fdi.tx_hdr),
      .tx_data      (fdi.tx_data),
      .tx_lead_count(fdi.tx_lead_count),
      .tx_lead      (fdi.tx_lead),
      .rx_count     (fdi.rx_count),
      .rx_hdr       (fdi.rx_hdr),
      .rx_slot      (fdi.rx_slot),
      .cred_released(fdi.cred_released),
      .cred_partner (fdi.cred_partner),
      .link_up      (fdi.link_up)
  );
endmodule
