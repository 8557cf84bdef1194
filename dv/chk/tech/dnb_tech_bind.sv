// dnb_tech_bind: binds the technology wrappers' checkers into every instance of each wrapper.
//
// Function: simulation only; not part of the synthesis file list.
module dnb_tech_bind;

  bind dnb_tech_ram_1p dnb_tech_ram_1p_chk #(
      .DEPTH(DEPTH)
  ) u_dnb_tech_ram_1p_chk (
      .clk_i (clk_i),
      .req_i (req_i),
      .we_i  (we_i),
      .addr_i(addr_i)
  );

  bind dnb_tech_ram_2p dnb_tech_ram_2p_chk #(
      .DEPTH(DEPTH)
  ) u_dnb_tech_ram_2p_chk (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .re_i   (re_i),
      .raddr_i(raddr_i)
  );

  bind dnb_tech_ram_2p_2clk dnb_tech_ram_2p_2clk_chk #(
      .DEPTH(DEPTH)
  ) u_dnb_tech_ram_2p_2clk_chk (
      .wr_clk_i(wr_clk_i),
      .we_i    (we_i),
      .waddr_i (waddr_i),
      .rd_clk_i(rd_clk_i),
      .re_i    (re_i),
      .raddr_i (raddr_i)
  );

  bind dnb_tech_sync dnb_tech_sync_chk #(
      .STAGES     (STAGES),
      .RESET_VALUE(RESET_VALUE)
  ) u_dnb_tech_sync_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (d_i),
      .q_o   (q_o)
  );

endmodule
