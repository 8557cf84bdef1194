// Monitor of one die of the PHY pair (or of the LTSM test bench): checks, from the
// specification (link training section), properties every training must keep, and records
// what happened for the test to check.
//  - No message acted on before its state (link training section, early messages): a
//    training response {s, 1} is loaded into the transmit queue (the first cycle its message
//    is valid) only while the local state is s, after the first cycle of s, and only once the
//    partner's request for s was taken in s or a request remembered as early was held at the
//    entry to s (an SBINIT request taken in another state, an L1 or L2 request taken in ACTIVE,
//    a later training state's request taken in a training state; the next entry to a state
//    other than RESET ends the memory, a TRAINERROR message taken in RESET or TRAINERROR
//    cancels it). So neither a request taken
//    early (the LTSM may pop an early request and remember it) nor one remembered across states
//    is answered before entry to its state. The one exception is the repeat of the previous
//    state: in the state after exchange state p (left by its normal exit), a request of p
//    taken there is answered with p's response again (the partner missed it). A die leaves an
//    exchange substate s for the next substate of the training only after it has sent its
//    own response in s and taken the partner's response for s while in s (a response taken
//    ahead of its state and kept would let the die leave s without one).
//  - Receive queue: a message taken for an earlier state is stale and ERR_SB_STALE must follow
//    within STALE_WINDOW cycles (but for a request or a late duplicate response of the previous
//    state p, above, and a restarted partner's SBINIT request). A message for a later state may be
//    held at the head (held_msgs counts those seen held) or taken (ahead_taken: an early request
//    remembered, a restarted partner's SBINIT request, or a message of an abandoned session dropped
//    with ERR_SB_STALE); taking it is not an error by itself, acting on it is (checks above).
//  - PLL relock: the MB_CAL and MT_SPEEDIDLE responses are sent only with pll_lock high and
//    at least relock_time cycles after the last change of fe.rate (the link training section
//    asks for the wait after a rate change; an MT_SPEEDIDLE that keeps the rate has no PLL
//    relock to wait for, so no minimum applies to it).
//  - Records every state entered (trace), the error events per code, the CNT_SB_ERR counter
//    increments (sb_cnt_incr; what the register file would count), the cycle of the last entry
//    to ACTIVE, and the number of rate changes on fe.rate. A test compares the error events and
//    increments with its own count of the packets its sideband models corrupted and of the
//    receive queue drops its scenario forces (tb_pair_test_points).
class tb_phy_die_monitor #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned STALE_WINDOW = 8;
  localparam int unsigned NE = dnb_pkg::NUM_ERR;
  typedef dnb_pkg::ltsm_state_e state_e;

  virtual dnb_csr_if #(.CFG(CFG))       csr;
  virtual dnb_fe_if #(.CFG(CFG))        fe;
  virtual dnb_sb_msg_if                 rx;
  virtual dnb_sb_msg_if                 tx;
  virtual tb_pair_if                    pif;
  int unsigned                          die;
  dnb_dv_pkg::dnb_dv_report             rpt;

  longint unsigned                      cyc;
  state_e                               state_q;
  longint unsigned                      state_entry_cyc;
  longint unsigned                      active_cyc;
  state_e                               trace              [      $];
  int unsigned                          err_count          [     NE];
  int unsigned                          sb_cnt_incr;
  // ERR_FIRST as the registers section defines it, recomputed here: the lowest error code
  // among the events of the first cycle with any (0: none yet).
  int unsigned                          first_err;
  int unsigned                          held_msgs;
  int unsigned                          ahead_taken;
  bit                                   head_held;
  int unsigned                          stale_pending;
  int unsigned                          stale_taken;
  int unsigned                          rate_changes;
  logic                           [1:0] rate_q;
  longint unsigned                      rate_change_cyc;
  int unsigned                          relock_checks;
  int unsigned                          msgs_taken;
  int unsigned                          msgs_sent;
  // Response order: the state in which each response was loaded, and per exchange substate
  // whether this die sent its response and took the partner's in the current visit.
  bit                                   tx_valid_q;
  int unsigned                          rsp_checks;
  int unsigned                          exit_checks;
  bit                                   rsp_sent_here;
  bit                                   rsp_taken_here;
  bit                                   req_taken_here;
  bit                                   req_early_at_entry;
  bit                                   early_req          [state_e];
  // The exchange state left by its normal exit just before the current state (or RESET when
  // the current state was entered otherwise), and whether its request was taken again here.
  state_e                               prev_xchg;
  bit                                   prev_req_taken;
  int unsigned                          prev_repeats;
  bit                                   verbose;

  function new(string name, int unsigned d, virtual tb_pair_if p, virtual dnb_csr_if #(.CFG(CFG)) c,
               virtual dnb_fe_if #(.CFG(CFG)) f, virtual dnb_sb_msg_if r, virtual dnb_sb_msg_if t);
    rpt = new(name);
    die = d;
    pif = p;
    csr = c;
    fe = f;
    rx = r;
    tx = t;
    verbose = 1'b1;
    clear();
  endfunction

  function void clear();
    cyc = 0;
    state_q = dnb_pkg::LT_RESET;
    state_entry_cyc = 0;
    active_cyc = 0;
    trace.delete();
    foreach (err_count[i]) err_count[i] = 0;
    sb_cnt_incr = 0;
    first_err = 0;
    held_msgs = 0;
    ahead_taken = 0;
    head_held = 0;
    stale_pending = 0;
    stale_taken = 0;
    rate_changes = 0;
    rate_q = 0;
    rate_change_cyc = 0;
    relock_checks = 0;
    msgs_taken = 0;
    msgs_sent = 0;
    tx_valid_q = 1'b0;
    rsp_checks = 0;
    exit_checks = 0;
    rsp_sent_here = 1'b0;
    rsp_taken_here = 1'b0;
    req_taken_here = 1'b0;
    req_early_at_entry = 1'b0;
    early_req.delete();
    prev_xchg = dnb_pkg::LT_RESET;
    prev_req_taken = 1'b0;
    prev_repeats = 0;
  endfunction

  // Next substate of the training after s (where both dies' results agree), for the exit
  // check: the states a die may enter from exchange substate s once the exchange is done.
  static function bit is_xchg_exit(state_e s, state_e n);
    if (!is_train_state(s)) return 1'b0;
    if (n inside {dnb_pkg::LT_RESET, dnb_pkg::LT_SBINIT, dnb_pkg::LT_TRAINERROR}) return 1'b0;
    return 1'b1;
  endfunction

  static function bit is_train_state(state_e s);
    return s >= dnb_pkg::LT_SBINIT && s <= dnb_pkg::LT_LINKINIT;
  endfunction

  // Position of the message's substate s relative to the current state c in the training
  // order: -1 before (stale), 0 the same, +1 after (to be held).
  static function int order(state_e c, state_e s);
    if (s == c) return 0;
    if (c == dnb_pkg::LT_RESET) return 1;
    if (c inside {dnb_pkg::LT_MT_LINKSPEED, dnb_pkg::LT_MT_REPAIR} && s == dnb_pkg::LT_MT_SPEEDIDLE)
      return 1;
    if (c == dnb_pkg::LT_RETRAIN && s >= dnb_pkg::LT_MT_SPEEDIDLE && s <= dnb_pkg::LT_LINKINIT)
      return 1;
    if (c == dnb_pkg::LT_ACTIVE) return (s > dnb_pkg::LT_ACTIVE) ? 1 : -1;
    // TRAINERROR goes on to RESET and SBINIT: a partner's SBINIT message is for a later state.
    if (c == dnb_pkg::LT_TRAINERROR) return (s == dnb_pkg::LT_SBINIT) ? 1 : -1;
    if (c inside {dnb_pkg::LT_L1, dnb_pkg::LT_L2}) return -1;
    return (s > c) ? 1 : -1;
  endfunction

  function string sname(state_e s);
    return s.name();
  endfunction

  task run();
    forever begin
      @(posedge pif.lclk);
      if (!pif.lrst_n) begin
        state_q = dnb_pkg::LT_RESET;
        continue;
      end
      cyc++;
      sample ();
      tx_valid_q = tx.valid && !tx.ready;
    end
  endtask

  function void sample ();
    state_e c = csr.ltsm_state;
    logic [NE-1:0] errs = csr.ltsm_err | csr.phy_err | csr.sb_err;
    // Error events.
    for (int unsigned e = 1; e < NE; e++) begin
      if (errs[e]) begin
        // Codes go up, so the first one of the first cycle with any is the lowest.
        if (first_err == 0) first_err = e;
        err_count[e]++;
        if (verbose) begin
          rpt.info($sformatf("die %0d error event %s in %s", die, dnb_pkg::err_code_e'(e), sname(c)
                   ));
        end
      end
    end
    if (csr.sb_cnt[dnb_pkg::CNT_SB_ERR]) sb_cnt_incr++;
    if (errs[dnb_pkg::ERR_SB_STALE] && stale_pending > 0) stale_pending = 0;
    if (stale_pending > 0) begin
      stale_pending--;
      if (stale_pending == 0) begin
        rpt.error($sformatf("die %0d: stale training message taken without ERR_SB_STALE", die));
      end
    end
    // State trace.
    if (c != state_q) begin
      if (is_xchg_exit(state_q, c)) begin
        exit_checks++;
        rpt.check(rsp_sent_here && rsp_taken_here, $sformatf(
                  "die %0d left %s for %s without %s",
                  die,
                  sname(
                      state_q
                  ),
                  sname(
                      c
                  ),
                  !rsp_sent_here ? "sending its response there" :
                      "taking the partner's response there"
                  ));
      end
      rsp_sent_here = 1'b0;
      rsp_taken_here = 1'b0;
      req_taken_here = 1'b0;
      req_early_at_entry = early_req.exists(c);
      prev_xchg = is_xchg_exit(state_q, c) ? state_q : dnb_pkg::LT_RESET;
      prev_req_taken = 1'b0;
      if (c != dnb_pkg::LT_RESET) early_req.delete();
      trace.push_back(c);
      if (verbose) rpt.info($sformatf("die %0d state %s -> %s", die, sname(state_q), sname(c)));
      state_q = c;
      state_entry_cyc = cyc;
      if (c == dnb_pkg::LT_ACTIVE) active_cyc = cyc;
    end
    // Rate changes.
    if (fe.rate !== rate_q) begin
      rate_changes++;
      rate_q = fe.rate;
      rate_change_cyc = cyc;
    end
    // Training messages taken from the receive queue.
    if (rx.valid && rx.msg.mclass == dnb_pkg::SBC_TRAIN) begin
      state_e s = state_e'(rx.msg.opcode[5:1]);
      bit is_rsp = rx.msg.opcode[0];
      int o = order(c, s);
      if (rx.ready) begin
        msgs_taken++;
        head_held = 1'b0;
        if (is_rsp && o == 0) rsp_taken_here = 1'b1;
        if (!is_rsp && o == 0) req_taken_here = 1'b1;
        // Requests the LTSM may remember as early (link training section).
        if (!is_rsp && s == dnb_pkg::LT_SBINIT && c != dnb_pkg::LT_SBINIT) early_req[s] = 1'b1;
        if (!is_rsp && s inside {dnb_pkg::LT_L1, dnb_pkg::LT_L2} && c == dnb_pkg::LT_ACTIVE)
          early_req[s] = 1'b1;
        // A request of a later state taken in a training state is remembered (the LTSM takes
        // one only while it still misses the partner's request or response of its state; that
        // condition is not checked here: with per-module responses the monitor does not know
        // when the partner's response is whole).
        if (!is_rsp && o > 0 && c >= dnb_pkg::LT_SBINIT && c <= dnb_pkg::LT_LINKINIT)
          early_req[s] = 1'b1;
        if (s == dnb_pkg::LT_TRAINERROR && c inside {dnb_pkg::LT_RESET, dnb_pkg::LT_TRAINERROR})
          early_req.delete();
        if (s == dnb_pkg::LT_TRAINERROR || o == 0) begin
          // Expected in every state, or for this state.
        end else if (s == dnb_pkg::LT_RETRAIN && !is_rsp
                     && c inside {dnb_pkg::LT_ACTIVE, dnb_pkg::LT_L1}) begin
          // Partner's retrain request, acted on in ACTIVE and L1.
        end else if (s == dnb_pkg::LT_MT_SPEEDIDLE && !is_rsp
                     && c inside {dnb_pkg::LT_L1, dnb_pkg::LT_RETRAIN}) begin
          // Partner leaves L1 or RETRAIN.
        end else if (!is_rsp && s == prev_xchg && prev_xchg != dnb_pkg::LT_RESET) begin
          // The partner missed this die's response of the previous state: answered again.
          prev_req_taken = 1'b1;
          prev_repeats++;
        end else if (is_rsp && s == prev_xchg && prev_xchg != dnb_pkg::LT_RESET) begin
          // A late duplicate of the previous state's response: dropped, no error.
          prev_repeats++;
        end else if (o < 0 && !(s == dnb_pkg::LT_SBINIT && !is_rsp)) begin
          stale_taken++;
          stale_pending = STALE_WINDOW;
        end else begin
          // Ahead of the local state (or a restarted partner's SBINIT request): remembered
          // or dropped; the response checks below catch it if it is acted on early.
          ahead_taken++;
          if (verbose) begin
            rpt.info($sformatf(
                     "die %0d: %s %s taken in state %s (ahead of the local state)",
                     die,
                     sname(
                         s
                     ),
                     is_rsp ? "response" : "request",
                     sname(
                         c
                     )
                     ));
          end
        end
      end else if (o > 0 && !head_held) begin
        head_held = 1'b1;
        held_msgs++;
        if (verbose) begin
          rpt.info($sformatf(
                   "die %0d: %s %s held in state %s",
                   die,
                   sname(
                       s
                   ),
                   is_rsp ? "response" : "request",
                   sname(
                       c
                   )
                   ));
        end
      end
    end
    // A response is loaded in the first cycle its message is valid (the previous message was
    // taken or none was offered); it must be loaded in its own state.
    if (tx.valid && !tx_valid_q && tx.msg.mclass == dnb_pkg::SBC_TRAIN && tx.msg.opcode[0]) begin
      state_e s = state_e'(tx.msg.opcode[5:1]);
      bit repeat_prev = (s != c) && (s == prev_xchg) && prev_req_taken;
      rsp_checks++;
      rpt.check(s == c || repeat_prev, $sformatf(
                "die %0d: %s response loaded in state %s (a response only in its own state)",
                die,
                sname(
                    s
                ),
                sname(
                    c
                )
                ));
      rpt.check(s != c || cyc > state_entry_cyc, $sformatf(
                "die %0d: %s response loaded in the first cycle of the state", die, sname(s)));
      rpt.check(s != c || req_taken_here || req_early_at_entry, $sformatf(
                "die %0d: %s response loaded with no request taken in %s or remembered as early",
                die,
                sname(
                    s
                ),
                sname(
                    s
                )
                ));
      if (s == c) rsp_sent_here = 1'b1;
    end
    // PLL relock before the MB_CAL and MT_SPEEDIDLE responses.
    if (tx.valid && tx.ready && tx.msg.mclass == dnb_pkg::SBC_TRAIN) begin
      state_e s = state_e'(tx.msg.opcode[5:1]);
      msgs_sent++;
      if (tx.msg.opcode[0] && s inside {dnb_pkg::LT_MB_CAL, dnb_pkg::LT_MT_SPEEDIDLE}) begin
        relock_checks++;
        rpt.check(fe.pll_lock === 1'b1, $sformatf(
                  "die %0d: %s response sent with pll_lock low", die, sname(s)));
        rpt.check(cyc - rate_change_cyc >= 64'(pif.ctrl[die].relock_time), $sformatf(
                  "die %0d: %s response %0d cycles after the rate change, %s %0d",
                  die,
                  sname(
                      s
                  ),
                  cyc - rate_change_cyc,
                  "relock_time",
                  pif.ctrl[die].relock_time
                  ));
      end
    end
  endfunction

  // Number of times state s was entered.
  function int unsigned visits(state_e s);
    int unsigned n = 0;
    foreach (trace[i]) if (trace[i] == s) n++;
    return n;
  endfunction

  function string trace_str();
    string t = "";
    foreach (trace[i]) t = {t, " ", trace[i].name()};
    return t;
  endfunction
endclass
