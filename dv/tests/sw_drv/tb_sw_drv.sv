// tb_sw_drv: the C driver sw/dnb_drv.c (compiled into the bench, DPI-C glue tb_sw_drv_dpi.c)
// against a register-level model of the block written from the registers section: ID, CTRL,
// CMD, STATUS, INT_STATUS and CNT_RETRAIN at their offsets. Each scenario scripts the STATUS
// word (LTSM state [4:0], LSM state [7:5], format [12:11] 68B, link up [13]) read by read from
// the driver's command write on (the k-th register read after it shows the k-th entry, the last
// entry stays); CNT_RETRAIN counts the LTSM's entry to RETRAIN, INT_STATUS shows PM_NAK where
// the scenario refuses PM. The sequences follow the adapter and link training sections:
//  - L1 entry: the LSM stays ACTIVE while flits are unacknowledged, the LTSM enters L1 for its
//    exchange, then both show L1; link up stays set (integration section, power management);
//  - L1 exit: LTSM MT_SPEEDIDLE .. LINKINIT, LSM L1 then RETRAIN, then both ACTIVE, link up set;
//  - retrain in a CRC format: LTSM RETRAIN, MT_SPEEDIDLE .. LINKINIT, LSM RETRAIN, link up set,
//    then both ACTIVE; the retrain shows from the first read after CMD.RETRAIN, or in a second
//    run only from the fourth (CNT_RETRAIN moves with it);
//  - L2 entry: as L1, and link up falls with the LSM's entry to L2;
//  - bring-up: training from SBINIT, LSM RESET, PARAM, then ACTIVE with link up;
//  - PM refused (partner's PM_DENY): the LSM stays ACTIVE, INT_STATUS.PM_NAK set;
//  - an L1 exit that never completes: STATUS stays L1.
// Checked against dnb_drv.h: dnb_pm_enter returns 0 for a successful L1 or L2 entry, -1 for a
// refused one; dnb_pm_exit returns 0 once the exit is done, -1 when it is not; dnb_retrain
// returns 0 once the LTSM has entered RETRAIN (CNT_RETRAIN moved), and dnb_wait_link_up after
// it 0 once the retrain is done; dnb_bring_up 0 once the link is up. A
// call returning 0 must have read the awaited state (it returns after the read that first
// shows it) and return within SLACK reads of it. Watchdogs: a bound on the register reads of a
// scenario (READ_MAX, the driver's polls are bounded) and a cycle watchdog.
module tb_sw_drv;
  import dnb_spec_consts_pkg::*;

  // Registers section: offsets and fields.
  localparam int unsigned OFF_ID = 'h000;
  localparam int unsigned OFF_CTRL = 'h010;
  localparam int unsigned OFF_CMD = 'h014;
  localparam int unsigned OFF_STATUS = 'h040;
  localparam int unsigned OFF_INT_STATUS = 'h060;
  localparam int unsigned OFF_CNT_RETRAIN = 'h090;
  localparam logic [31:0] CMD_RETRAIN = 32'h1;
  localparam logic [31:0] CMD_PM_L1 = 32'h2;
  localparam logic [31:0] CMD_PM_L2 = 32'h4;
  localparam logic [31:0] CMD_PM_EXIT = 32'h8;
  localparam int unsigned INT_PM_NAK_BIT = 12;  // err_code_e order: CRC 1 .. PM_NAK 12
  localparam logic [31:0] CTRL_RESET = 32'h0000_00E9;  // LINK_EN, RATE_CAP 2, FMT_MASK 7
  // LSM states (adapter section, link state manager: dnb_pkg::lsm_state_e, the order listed).
  localparam logic [2:0] LS_RESET = 3'd0;
  localparam logic [2:0] LS_PARAM = 3'd1;
  localparam logic [2:0] LS_ACTIVE = 3'd2;
  localparam logic [2:0] LS_L1 = 3'd3;
  localparam logic [2:0] LS_L2 = 3'd4;
  localparam logic [2:0] LS_RETRAIN = 3'd5;

  localparam int unsigned SLACK = 8;  // reads a call may take after the awaited state shows
  localparam int unsigned READ_MAX = 5000;  // register reads of one scenario at most
  localparam int unsigned POLLS = 400;  // max_polls of the calls that must succeed
  localparam int unsigned SHORT_POLLS = 50;  // max_polls of the calls that must fail

  typedef struct packed {
    logic [4:0] lt;
    logic [2:0] ls;
    logic       up;
  } st_t;

  import "DPI-C" context function int dnb_tb_probe();
  import "DPI-C" context function int dnb_tb_bring_up(
    input int irq_mask,
    input int max_polls
  );
  import "DPI-C" context function int dnb_tb_wait_link_up(input int max_polls);
  import "DPI-C" context function int dnb_tb_retrain(input int max_polls);
  import "DPI-C" context function int dnb_tb_pm_enter(
    input int l2,
    input int max_polls
  );
  import "DPI-C" context function int dnb_tb_pm_exit(input int max_polls);
  export "DPI-C" function dnb_tb_read32;
  export "DPI-C" function dnb_tb_write32;

  dnb_dv_pkg::dnb_dv_report rpt;
  logic clk;
  logic done;

  // Register model state of the running scenario.
  string scenario;
  st_t pre;  // STATUS before the script starts
  st_t script[$];  // STATUS at the k-th read after the start
  logic [31:0] arm_cmd;  // the CMD bit that starts the script
  bit armed;
  int unsigned step;  // register reads since the start
  int unsigned reads;  // register reads of the scenario
  int unsigned nak_from;  // INT_STATUS.PM_NAK from this step on
  int unsigned retrain_at;  // step of the LTSM's entry to RETRAIN
  logic [31:0] ctrl_q;
  logic [31:0] cmd_seen;  // every CMD bit written in the scenario

  function automatic st_t st(logic [4:0] lt, logic [2:0] ls, logic up);
    st_t s;
    s.lt = lt;
    s.ls = ls;
    s.up = up;
    return s;
  endfunction

  function automatic void add(st_t s, int unsigned n);
    repeat (n) script.push_back(s);
  endfunction

  // The first step whose STATUS matches.
  function automatic int unsigned first(logic [4:0] lt, logic [2:0] ls, logic up);
    foreach (script[k]) begin
      if (script[k].lt == lt && script[k].ls == ls && script[k].up == up) return k;
    end
    rpt.error($sformatf("%s: the script never shows LTSM %0d LSM %0d", scenario, lt, ls));
    return 0;
  endfunction

  function automatic void start(string name, st_t idle_st, logic [31:0] cmd);
    scenario = name;
    pre = idle_st;
    script.delete();
    arm_cmd = cmd;
    armed = (cmd == '0);
    step = 0;
    reads = 0;
    nak_from = '1;
    retrain_at = '1;
    ctrl_q = CTRL_RESET;
    cmd_seen = '0;
  endfunction

  function automatic st_t cur();
    if (!armed) return pre;
    return script[(step<script.size())?step : script.size()-1];
  endfunction

  function automatic int dnb_tb_read32(int offset);
    logic [31:0] v;
    st_t s;
    reads++;
    if (reads > READ_MAX) begin
      dnb_dv_pkg::dnb_dv_report::abort("sw_drv", $sformatf(
                                       "%s: more than %0d register reads", scenario, READ_MAX));
    end
    s = cur();
    case (offset)
      OFF_ID: v = SPEC_ID_RESET;
      OFF_CTRL: v = ctrl_q;
      OFF_STATUS: v = {18'd0, s.up, SPEC_FMT_68, 1'b0, 2'd2, s.ls, s.lt};
      OFF_INT_STATUS: v = (armed && step >= nak_from) ? (32'h1 << INT_PM_NAK_BIT) : '0;
      OFF_CNT_RETRAIN: v = (armed && step >= retrain_at) ? 32'd1 : 32'd0;
      default: v = '0;
    endcase
    if (armed) step++;
    return int'(v);
  endfunction

  function automatic void dnb_tb_write32(int offset, int value);
    logic [31:0] v = 32'(value);
    if (offset == OFF_CTRL) ctrl_q = v;
    if (offset == OFF_CMD) begin
      cmd_seen |= v;
      if (!armed && (v & arm_cmd) != '0) begin
        armed = 1;
        step  = 0;
      end
    end
  endfunction

  // The call's return value, and for a 0: returned after the read that first showed the
  // awaited state (at step target) and within SLACK reads of it.
  function automatic void check_ret(string call, int ret, int want, int unsigned target);
    rpt.check(ret == want, $sformatf(
              "%s: %s returned %0d, expected %0d (%0d reads after the start)",
              scenario,
              call,
              ret,
              want,
              step
              ));
    if (want == 0 && ret == 0) begin
      rpt.check(step > target, $sformatf(
                "%s: %s returned after %0d reads, before the awaited state (read %0d)",
                scenario,
                call,
                step,
                target + 1
                ));
      rpt.check(
          step <= target + 1 + SLACK, $sformatf(
          "%s: %s returned %0d reads after the awaited state", scenario, call, step - target - 1));
    end
    if (want == 0) begin
      rpt.info($sformatf(
               "%s: %s returned %0d after %0d reads (awaited state at read %0d)",
               scenario,
               call,
               ret,
               step,
               target + 1
               ));
    end else begin
      rpt.info($sformatf("%s: %s returned %0d after %0d reads", scenario, call, ret, step));
    end
  endfunction

  // dnb_retrain, then dnb_wait_link_up: the first returns once CNT_RETRAIN has moved (step
  // retrain_at), the second once the ACTIVE after the retrain (step target) has been read.
  function automatic void check_retrain(int unsigned target);
    int ret;
    ret = dnb_tb_retrain(POLLS);
    check_ret("dnb_retrain", ret, 0, retrain_at);
    rpt.check(cmd_seen == CMD_RETRAIN, $sformatf("%s: CMD written 0x%0h", scenario, cmd_seen));
    ret = dnb_tb_wait_link_up(POLLS);
    check_ret("dnb_wait_link_up after dnb_retrain", ret, 0, target);
  endfunction

  // Training from SBINIT to LINKINIT, n reads per substate, with the LSM in ls.
  function automatic void add_training(logic [4:0] from, logic [2:0] ls, logic up, int unsigned n);
    for (int unsigned t = 32'(from); t <= 32'(SPEC_LT_LINKINIT); t++) begin
      if (t == 32'(SPEC_LT_MT_REPAIR)) continue;  // no lane to repair
      add(st(5'(t), ls, up), n);
    end
  endfunction

  task automatic scenarios();
    int ret;
    int unsigned target;
    // Bring-up: probe, then the link trains from reset.
    start("bring-up", st(SPEC_LT_RESET, LS_RESET, 1'b0), '0);
    add_training(SPEC_LT_SBINIT, LS_RESET, 1'b0, 2);
    add(st(SPEC_LT_ACTIVE, LS_RESET, 1'b0), 1);
    add(st(SPEC_LT_ACTIVE, LS_PARAM, 1'b0), 3);
    add(st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), 1);
    target = first(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1);
    ret = dnb_tb_bring_up(32'h3_0000, POLLS);
    check_ret("dnb_bring_up", ret, 0, target);
    ret = dnb_tb_probe();
    rpt.check(ret == 0, $sformatf("dnb_probe returned %0d with ID 0x%08h", ret, SPEC_ID_RESET));
    @(posedge clk);
    // L1 entry: flits unacknowledged for 6 reads, the LTSM's exchange for 6, then L1.
    start("L1 entry", st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), CMD_PM_L1);
    add(st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), 6);
    add(st(SPEC_LT_L1, LS_ACTIVE, 1'b1), 6);
    add(st(SPEC_LT_L1, LS_L1, 1'b1), 1);
    target = first(SPEC_LT_L1, LS_L1, 1'b1);
    ret = dnb_tb_pm_enter(0, POLLS);
    check_ret("dnb_pm_enter(L1)", ret, 0, target);
    rpt.check(cmd_seen == CMD_PM_L1, $sformatf("%s: CMD written 0x%0h", scenario, cmd_seen));
    @(posedge clk);
    // L1 exit: two reads still in L1, the exit's retrain path, then ACTIVE.
    start("L1 exit", st(SPEC_LT_L1, LS_L1, 1'b1), CMD_PM_EXIT);
    add(st(SPEC_LT_L1, LS_L1, 1'b1), 2);
    add(st(SPEC_LT_MT_SPEEDIDLE, LS_L1, 1'b1), 1);
    add_training(SPEC_LT_MT_SPEEDIDLE, LS_RETRAIN, 1'b1, 3);
    add(st(SPEC_LT_ACTIVE, LS_RETRAIN, 1'b1), 1);
    add(st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), 1);
    target = first(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1);
    ret = dnb_tb_pm_exit(POLLS);
    check_ret("dnb_pm_exit", ret, 0, target);
    rpt.check(cmd_seen == CMD_PM_EXIT, $sformatf("%s: CMD written 0x%0h", scenario, cmd_seen));
    @(posedge clk);
    // Retrain in the 68B format: link up stays set throughout.
    start("retrain", st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), CMD_RETRAIN);
    add(st(SPEC_LT_RETRAIN, LS_RETRAIN, 1'b1), 3);
    add_training(SPEC_LT_MT_SPEEDIDLE, LS_RETRAIN, 1'b1, 3);
    add(st(SPEC_LT_ACTIVE, LS_RETRAIN, 1'b1), 1);
    add(st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), 1);
    retrain_at = 0;
    target = first(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1);
    check_retrain(target);
    @(posedge clk);
    // The same retrain, with the LTSM still in ACTIVE for the first 3 reads after the command
    // (the command's crossing and the LTSM's reaction take time): CNT_RETRAIN moves with the
    // LTSM's entry to RETRAIN.
    start("retrain seen late", st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), CMD_RETRAIN);
    add(st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), 3);
    add(st(SPEC_LT_RETRAIN, LS_RETRAIN, 1'b1), 3);
    add_training(SPEC_LT_MT_SPEEDIDLE, LS_RETRAIN, 1'b1, 3);
    add(st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), 1);
    retrain_at = 3;
    target = script.size() - 1;  // the one ACTIVE after the retrain
    check_retrain(target);
    @(posedge clk);
    // L2 entry: link up falls with the LSM's entry to L2.
    start("L2 entry", st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), CMD_PM_L2);
    add(st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), 6);
    add(st(SPEC_LT_L2, LS_ACTIVE, 1'b1), 6);
    add(st(SPEC_LT_L2, LS_L2, 1'b0), 1);
    target = first(SPEC_LT_L2, LS_L2, 1'b0);
    ret = dnb_tb_pm_enter(1, POLLS);
    check_ret("dnb_pm_enter(L2)", ret, 0, target);
    rpt.check(cmd_seen == CMD_PM_L2, $sformatf("%s: CMD written 0x%0h", scenario, cmd_seen));
    @(posedge clk);
    // L1 refused by the partner: the LSM stays ACTIVE, PM_NAK from the third read.
    start("L1 refused", st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), CMD_PM_L1);
    add(st(SPEC_LT_ACTIVE, LS_ACTIVE, 1'b1), 1);
    nak_from = 2;
    ret = dnb_tb_pm_enter(0, SHORT_POLLS);
    check_ret("dnb_pm_enter(L1)", ret, -1, 0);
    @(posedge clk);
    // An L1 exit that does not happen within the polls.
    start("L1 exit stuck", st(SPEC_LT_L1, LS_L1, 1'b1), CMD_PM_EXIT);
    add(st(SPEC_LT_L1, LS_L1, 1'b1), 1);
    ret = dnb_tb_pm_exit(SHORT_POLLS);
    check_ret("dnb_pm_exit", ret, -1, 0);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dnb_dv_watchdog #(
      .MAX_CYCLES(1000),
      .NAME      ("sw_drv")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done)
  );

  initial begin
    done = 1'b0;
    rpt  = new("sw_drv");
    @(posedge clk);
    scenarios();
    done = 1'b1;
    rpt.summary();
    dnb_dv_pkg::dnb_dv_report::final_report("sw_drv");
    $finish;
  end
endmodule
