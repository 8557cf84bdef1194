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
    .b_rsp_valid(b_rsp_valid),
    .irq_l      (irq_l),
    .irq_o      (irq_o)
);

// The register file's and the remote agent's rules, in the file's scope (the agent's busy and
// done flags are its inputs there).
bind dnb_regs_file dnb_regs_file_chk #(
    .NUM_CNT(dnb_pkg::NUM_CNT)
) u_regs_file_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .int_set     (int_set),
    .int_clear   (int_clear),
    .int_mask    (dnb_regs_pkg::INT_MASK),
    .int_status_q(int_status_q),
    .int_enable_q(int_enable_q),
    .irq_o       (irq_o),
    .err_first_q (err_first_q),
    .err_clr     (err_clr),
    .first_code  (first_code),
    .cnt_q       (cnt_q),
    .cnt_evt     (cnt_evt),
    .cnt_clr     (cnt_clr),
    .rr_cmd_pulse(rr_cmd_pulse),
    .rr_start_o  (rr_start_o),
    .rr_busy_i   (rr_busy_i),
    .rr_done_i   (rr_done_i),
    .rsp_err_d   (rerr),
    .acc_valid   (acc_valid)
);
