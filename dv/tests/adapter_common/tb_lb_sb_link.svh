// Sideband message loopback of one direction in the adapter loopback test, standing for the
// two sideband controllers and the sideband wires: every link-management message the sending
// adapter hands over (dnb_sb_msg_if valid/ready, with random ready) is presented to the
// receiving adapter's queue delay cycles later, in order, held at the head until taken (the
// receiver may hold a message for a later state). Checks from the link management message
// table of the formats specification: class SBC_LINK, a known opcode, the message held stable
// until ready; LM_PARAM_REQ offers the sender's formats after its FMT_MASK (info[2:0]) and its
// trained rate (info[4:3]) with its receive pool per class (CREDIT_SLOTS) in data [11:0] REQ,
// [23:12] RSP, [35:24] STREAM and the other data bits zero; LM_PARAM_RSP names the best format
// both offer (info[1:0]) with the rate and the pools as the request; no LM_LINKERROR message,
// and no LM_PM_* message unless pm_ok is set (then they are counted in n_op only), and no
// LM_LINKERROR unless linkerror_ok is set. With bad_pool set, the receive pools in every
// LM_PARAM_REQ of this direction are replaced, on the way, by bad_pool slots (a value outside
// the range of CREDIT_SLOTS), with the sender's checks done on the message as sent.
// An LM_PARAM_REQ that reaches the receiver while its link state manager is still in LS_RESET
// (the partner is ahead) must stay at the queue head until the receiver leaves LS_RESET (no
// sideband message is acted on, or dropped, before the local state expects it); such early
// messages are counted (n_early). With hold_cycles set, every message of opcode hold_op is
// presented hold_cycles later than the others (a partner's answer that is late; the messages
// behind it wait, in order), counted in n_held_op. With drop_count set, the next drop_count
// messages of opcode drop_op are lost on the way (never presented), counted in n_dropped_op.
class tb_lb_sb_link;
  typedef struct {
    dnb_pkg::sb_msg_t msg;
    int unsigned      release_cyc;
  } entry_t;

  virtual tb_lb_side_if           tx_vif;
  virtual tb_lb_side_if           rx_vif;
  dnb_dv_pkg::dnb_dv_report       rpt;
  string                          name;
  entry_t                         q                                                    [  $];
  int unsigned                    delay;
  int unsigned                    ready_pct;
  logic                     [2:0] exp_offer;
  dnb_pkg::fmt_e                  exp_fmt;
  int unsigned                    exp_rate;
  int unsigned                    credit_slots;
  bit                             pm_ok;
  bit                             linkerror_ok;
  int unsigned                    bad_pool;
  logic                     [7:0] hold_op;
  int unsigned                    hold_cycles;
  int unsigned                    n_held_op;
  logic                     [7:0] drop_op;
  int unsigned                    drop_count;
  int unsigned                    n_dropped_op;
  bit                             presenting;
  bit                             early_seen;  // the message at the head arrived early
  bit                             prev_stall;
  dnb_pkg::sb_msg_t               prev_msg;
  int unsigned                    n_op                                                 [256];
  int unsigned                    n_msgs;
  int unsigned                    n_early;

  function new(string n, virtual tb_lb_side_if txv, virtual tb_lb_side_if rxv,
               dnb_dv_pkg::dnb_dv_report r, int unsigned d);
    name = n;
    tx_vif = txv;
    rx_vif = rxv;
    rpt = r;
    delay = d;
    ready_pct = 50;
    presenting = 1'b0;
    pm_ok = 1'b0;
    linkerror_ok = 1'b0;
    bad_pool = 0;
    hold_cycles = 0;
    n_held_op = 0;
    drop_count = 0;
    n_dropped_op = 0;
    early_seen = 1'b0;
    prev_stall = 1'b0;
    n_msgs = 0;
    n_early = 0;
    for (int i = 0; i < 256; i++) n_op[i] = 0;
  endfunction

  // What the sender's messages must say.
  function void expect_params(logic [2:0] offer, dnb_pkg::fmt_e f, int unsigned rate,
                              int unsigned slots);
    exp_offer = offer;
    exp_fmt = f;
    exp_rate = rate;
    credit_slots = slots;
  endfunction

  // data of LM_PARAM_REQ/RSP: the sender's pool in each class, other bits zero.
  function void check_pools(dnb_pkg::sb_msg_t m, string what);
    rpt.check(
        m.has_data && m.data[11:0] == 12'(credit_slots) && m.data[23:12] == 12'(credit_slots)
              && m.data[35:24] == 12'(credit_slots) && m.data[63:36] == '0,
        $sformatf(
        "%s: %s pools REQ %0d RSP %0d STREAM %0d (has_data %0b, upper %h), expected %0d",
        name,
        what,
        m.data[11:0],
        m.data[23:12],
        m.data[35:24],
        m.has_data,
        m.data[63:36],
        credit_slots
        ));
  endfunction

  function void check_msg(dnb_pkg::sb_msg_t m);
    rpt.check(m.mclass == dnb_pkg::SBC_LINK, $sformatf("%s: message of class %0d", name, m.mclass));
    case (m.opcode)
      dnb_pkg::LM_PARAM_REQ: begin
        rpt.check(m.info[2:0] == exp_offer, $sformatf(
                  "%s: LM_PARAM_REQ offers formats %b, expected %b", name, m.info[2:0], exp_offer));
        rpt.check(m.info[4:3] == 2'(exp_rate), $sformatf(
                  "%s: LM_PARAM_REQ trained rate %0d, expected %0d", name, m.info[4:3], exp_rate));
        check_pools(m, "LM_PARAM_REQ");
      end
      dnb_pkg::LM_PARAM_RSP: begin
        rpt.check(
            m.info[1:0] == exp_fmt, $sformatf(
            "%s: LM_PARAM_RSP chooses format %0d, expected %s", name, m.info[1:0], exp_fmt.name()));
        rpt.check(m.info[4:3] == 2'(exp_rate), $sformatf(
                  "%s: LM_PARAM_RSP trained rate %0d, expected %0d", name, m.info[4:3], exp_rate));
        check_pools(m, "LM_PARAM_RSP");
      end
      dnb_pkg::LM_ACTIVE_REQ, dnb_pkg::LM_ACTIVE_RSP: ;
      dnb_pkg::LM_LINKERROR: begin
        rpt.check(linkerror_ok, $sformatf("%s: LM_LINKERROR not expected in this test", name));
      end
      dnb_pkg::LM_PM_REQ, dnb_pkg::LM_PM_ACK, dnb_pkg::LM_PM_NAK: begin
        rpt.check(pm_ok, $sformatf(
                  "%s: message opcode %0d not expected in this test", name, m.opcode));
      end
      default: begin
        rpt.error($sformatf("%s: message opcode %0d not expected in this test", name, m.opcode));
      end
    endcase
  endfunction

  function void sample (int unsigned cyc);
    entry_t e;
    if (prev_stall) begin
      rpt.check(tx_vif.sb_tx_valid && tx_vif.sb_tx_msg == prev_msg, $sformatf(
                "%s: sideband message dropped or changed before ready", name));
    end
    prev_stall = tx_vif.sb_tx_valid && !tx_vif.sb_tx_ready;
    prev_msg   = tx_vif.sb_tx_msg;
    if (tx_vif.sb_tx_valid && tx_vif.sb_tx_ready) begin
      check_msg(tx_vif.sb_tx_msg);
      n_op[tx_vif.sb_tx_msg.opcode]++;
      n_msgs++;
      e.msg = tx_vif.sb_tx_msg;
      if (bad_pool != 0 && e.msg.opcode == dnb_pkg::LM_PARAM_REQ) begin
        e.msg.data[35:0] = {12'(bad_pool), 12'(bad_pool), 12'(bad_pool)};
      end
      e.release_cyc = cyc + delay;
      if (hold_cycles != 0 && e.msg.opcode == hold_op) begin
        e.release_cyc += hold_cycles;
        n_held_op++;
      end
      if (drop_count != 0 && e.msg.opcode == drop_op) begin
        drop_count--;
        n_dropped_op++;
      end else begin
        q.push_back(e);
      end
    end
    // Only LM_PARAM_REQ is held in LS_RESET (adapter section, link state manager: message
    // table); anything else arriving there is stale (after a link error) and may be dropped.
    if (presenting && rx_vif.lsm_state == dnb_pkg::LS_RESET &&
        q[0].msg.opcode == dnb_pkg::LM_PARAM_REQ) begin
      if (!early_seen) n_early++;
      early_seen = 1'b1;
      rpt.check(!rx_vif.sb_rx_ready, $sformatf(
                "%s: message %0d taken by the receiver in LS_RESET, before the state expecting it",
                name,
                q[0].msg.opcode
                ));
    end
    if (presenting && rx_vif.sb_rx_ready) begin
      void'(q.pop_front());
      early_seen = 1'b0;
      presenting = 1'b0;
    end
  endfunction

  function void drive(int unsigned cyc);
    tx_vif.sb_tx_ready <= ($urandom_range(99, 0) < ready_pct);
    if (!presenting && q.size() != 0 && q[0].release_cyc <= cyc + 1) begin
      presenting = 1'b1;
      rx_vif.sb_rx_msg <= q[0].msg;
    end
    rx_vif.sb_rx_valid <= presenting;
  endfunction

  function void final_check();
    rpt.check(
        n_op[dnb_pkg::LM_PARAM_REQ] > 0 && n_op[dnb_pkg::LM_PARAM_RSP] > 0 &&
              n_op[dnb_pkg::LM_ACTIVE_REQ] > 0 && n_op[dnb_pkg::LM_ACTIVE_RSP] > 0,
        $sformatf(
        "%s: bring-up messages missing (PARAM_REQ %0d PARAM_RSP %0d ACTIVE_REQ %0d ACTIVE_RSP %0d)",
        name,
        n_op[dnb_pkg::LM_PARAM_REQ],
        n_op[dnb_pkg::LM_PARAM_RSP],
        n_op[dnb_pkg::LM_ACTIVE_REQ],
        n_op[dnb_pkg::LM_ACTIVE_RSP]
        ));
  endfunction
endclass
