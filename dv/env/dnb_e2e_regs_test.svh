// dnb_e2e_regs_test: the register map of both dies at the top, from the register description
// (the IP-XACT file generated from the register source, which the registers section's table
// matches; dnb_reg_map_check): right after reset, every register's reset value on both dies;
// then on die A the read-write read-back, read-only writes ignored and write-only fields
// reading zero, and on both dies every unmapped offset and a partial write answered with
// PSLVERR. Both dies are then reset again, train, and carry random traffic with
// backpressure, checked end to end (part of dnb_env_pkg).
class dnb_e2e_regs_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  virtual task body();
    dnb_reg_map_check chk[2];
    for (int d = 0; d < 2; d++) begin
      chk[d] = new(env.apb[d], map, rpt, (d == 0) ? "A" : "B");
      // Command registers stay unwritten by the patterns (their pulses are other tests').
      chk[d].write_pulses = 0;
    end
    set_backpressure(70, 25);
    ctrl.rst_n <= 1'b0;
    wait_lclk(100);
    env.flush();
    ctrl.rst_n <= 1'b1;
    wait_lclk(20);
    chk[0].check_reset();
    chk[1].check_reset();
    chk[0].check_access();
    chk[0].check_unmapped();
    chk[1].check_unmapped();
    rpt.info($sformatf(
             "registers: %0d and %0d checked at reset, %0d and %0d unmapped offsets",
             chk[0].n_regs,
             chk[1].n_regs,
             chk[0].n_unmapped,
             chk[1].n_unmapped
             ));
    reset_and_train();
    traffic(n_bursts, "after the register checks");
  endtask
endclass
