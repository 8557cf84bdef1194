// dnb_axis_if: one AXI4-Stream port, AXI clock domain. Valid/ready; valid holds with stable
// payload until ready. TKEEP is all ones except on a TLAST beat, where it is contiguous from
// byte 0 (the protocol section of the specification).
interface dnb_axis_if #(
    parameter int unsigned DATA_BITS = 1024,
    parameter int unsigned DEST_BITS = 8,
    parameter int unsigned USER_BITS = 8
);
  logic [  DATA_BITS-1:0] t_data;
  logic [DATA_BITS/8-1:0] t_keep;
  logic                   t_last;
  logic [  DEST_BITS-1:0] t_dest;
  logic [  USER_BITS-1:0] t_user;
  logic                   t_valid;
  logic                   t_ready;

  modport src(output t_data, t_keep, t_last, t_dest, t_user, t_valid, input t_ready);
  modport dst(input t_data, t_keep, t_last, t_dest, t_user, t_valid, output t_ready);
  modport monitor(input t_data, t_keep, t_last, t_dest, t_user, t_valid, t_ready);
endinterface
