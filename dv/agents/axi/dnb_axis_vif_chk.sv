// dnb_axis_vif_chk: dnb_axis_chk on every signal of a dnb_axis_vif (its clock and reset too).
// Parameters as dnb_axis_chk; the widths must match the interface's.
module dnb_axis_vif_chk #(
    parameter int unsigned DATA_BITS  = 1024,
    parameter int unsigned DEST_BITS  = 8,
    parameter int unsigned USER_BITS  = 8,
    parameter bit          CHECK_KEEP = 1'b1,
    parameter bit          ABORT_OK   = 1'b0,
    parameter string       NAME       = "axis"
) (
    // The port watched
    dnb_axis_vif vif
);
  dnb_axis_chk #(
      .DATA_BITS (DATA_BITS),
      .DEST_BITS (DEST_BITS),
      .USER_BITS (USER_BITS),
      .CHECK_KEEP(CHECK_KEEP),
      .ABORT_OK  (ABORT_OK),
      .NAME      (NAME)
  ) u_chk (
      .clk_i  (vif.clk_i),
      .rst_ni (vif.rst_ni),
      .t_data (vif.t_data),
      .t_keep (vif.t_keep),
      .t_last (vif.t_last),
      .t_dest (vif.t_dest),
      .t_user (vif.t_user),
      .t_valid(vif.t_valid),
      .t_ready(vif.t_ready)
  );
endmodule
