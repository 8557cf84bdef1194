// dnb_sb_msg_if: one sideband message queue in the link clock domain (dnb_pkg::sb_msg_t per
// item), valid/ready; valid holds with a stable message until ready. The sideband controller has
// one transmit and one receive queue per class (training, link management, register access).
interface dnb_sb_msg_if;
  logic             valid;
  logic             ready;
  dnb_pkg::sb_msg_t msg;

  modport src(output valid, msg, input ready);
  modport dst(input valid, msg, output ready);
  modport monitor(input valid, ready, msg);
endinterface
