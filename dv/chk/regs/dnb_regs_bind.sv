// dnb_regs_bind: binds the register block's checker into every dnb_regs.
bind dnb_regs dnb_regs_chk u_regs_chk (
    .pclk_i     (pclk_i),
    .prst_ni    (prst_ni),
    .psel       (apb.psel),
    .penable    (apb.penable),
    .pready     (apb.pready),
    .pslverr    (apb.pslverr),
    .lclk_i     (lclk_i),
    .lrst_ni    (lrst_ni),
    .a_valid    (a_valid),
    .a_rsp_valid(a_rsp_valid),
    .b_valid    (b_valid),
    .b_ready    (b_ready),
    .b_rsp_valid(b_rsp_valid)
);
