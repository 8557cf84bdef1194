// Test of the receive deskew (dnb_phy_deskew) alone, in the shipped configuration CONFIG, against
// the deskew rules of the logical PHY section (receive: deskew FIFOs, markers, alignment
// deadline): every module's lanes 0 .. LANES-1 in use (the receive map's lanes, no spare), the
// valid lane, one word per cycle. Each lane carries idle words (zero), then its marker (all ones
// after a word that is not), then data words numbered from 1 (7 bits, never all ones; the valid
// lane carries all ones, data); a lane's skew is the cycle its marker comes in.
// Scenarios (+test=NAME):
//  skew           SEARCHES deskew starts (each from the last one's alignment), the first marker
//                 1 to 3 words after the start, the other lanes' markers 0 to DESKEW_DEPTH - 3
//                 words later (the tolerated skew) at random, and in every other search one data
//                 lane DESKEW_DEPTH words late: that lane, and only it, must be mapped out
//                 (err_mask_o); deskew_done_o, no deskew_fail_o;
//  restart_early  a search in which only lane 0 sends its marker is restarted (deskew_start_i
//                 again) j words after that marker, for each j from 0 to DESKEW_DEPTH - 3 (up to
//                 the deadline's word); the new search (all lanes, tolerated skews) must align
//                 with no lane mapped out: the deadline counts from the first marker after the
//                 latest deskew_start;
//  restart_late   as restart_early for j from DESKEW_DEPTH - 2 to DESKEW_DEPTH - 1: the search,
//                 still running (its deadline has not yet acted on lane 0 alone), is restarted
//                 after the deadline's word; the same checks.
// Every search: the first lock-step read takes data word 1 of every lane in use, and each later
// read the next word of every lane (the first SEARCH_READS reads are checked), within
// DONE_LIMIT cycles of the start. Prints TEST PASSED only if every check passed; the cycle
// watchdog fails a hung run.
module tb_phy_deskew #(
    parameter string CONFIG = "RFCTL"
);
  localparam dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG);
  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  localparam int unsigned L = CFG.LANES;
  localparam int unsigned W = CFG.LANE_WORD_BITS;
  localparam int unsigned D = CFG.DESKEW_DEPTH;
  localparam int unsigned TOL = D - 3;  // tolerated skew in words (logical PHY section)
  localparam int unsigned SEARCHES = 40;
  localparam int unsigned SEARCH_READS = 12;
  localparam int unsigned DONE_LIMIT = 200;
  localparam int NEVER = -1;
  localparam string NAME = {"phy_deskew_", CONFIG};

  logic                                             clk;
  logic                                             rst_n;
  logic                                             done;
  int                                               cyc = 0;
  // Cycle of each lane's marker (NEVER: idle words only); index PL is the valid lane.
  int                                               mk          [M][PL+1];
  logic                                             start;
  logic                     [M-1:0]                 word_valid;
  logic                     [M-1:0][ PL-1:0][W-1:0] rx_lane;
  logic                     [M-1:0][  W-1:0]        rx_vld;
  logic                     [M-1:0][ PL-1:0]        used;
  logic                     [M-1:0][ PL-1:0][W-1:0] head_lane;
  logic                     [M-1:0][  W-1:0]        head_vld;
  logic                     [M-1:0]                 head_data;
  logic                     [M-1:0][W/8-1:0]        head_bdata;
  logic                     [M-1:0]                 rd;
  logic                                             aligned;
  logic                                             deskew_done;
  logic                                             deskew_fail;
  logic                     [M-1:0][ PL-1:0]        err_mask;
  logic                                             health_evt;

  dnb_dv_pkg::dnb_dv_report                         rpt;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  always_ff @(posedge clk) cyc <= cyc + 1;

  // Data word k (k >= 1) after the marker: never all ones.
  function automatic logic [W-1:0] data_word(int k);
    return W'(k % 127);
  endfunction

  function automatic logic [W-1:0] lane_word(int m, int p, int t);
    if (mk[m][p] == NEVER || t < mk[m][p]) return '0;
    if (t == mk[m][p]) return '1;
    return (p == PL) ? '1 : data_word(t - mk[m][p]);
  endfunction

  always_comb begin
    for (int m = 0; m < M; m++) begin
      for (int p = 0; p < PL; p++) rx_lane[m][p] = lane_word(m, p, cyc);
      rx_vld[m] = lane_word(m, PL, cyc);
    end
  end

  assign word_valid = '1;
  always_comb begin
    used = '0;
    for (int m = 0; m < M; m++) for (int p = 0; p < L; p++) used[m][p] = 1'b1;
  end

  dnb_phy_deskew #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rx_word_valid_i(word_valid),
      .rx_lane_i      (rx_lane),
      .rx_vld_lane_i  (rx_vld),
      .vld_spare_i    ('0),
      .narrow_i       (2'd0),
      .mod_act_i      ('1),
      .deskew_start_i (start),
      .used_i         (used),
      .used_next_i    (used),
      .data_mode_i    (1'b0),
      .mb_off_i       (1'b0),
      .lock_ok_i      (1'b1),
      .head_lane_o    (head_lane),
      .head_vld_o     (head_vld),
      .head_data_o    (head_data),
      .head_bdata_o   (head_bdata),
      .rd_o           (rd),
      .aligned_o      (aligned),
      .deskew_done_o  (deskew_done),
      .deskew_fail_o  (deskew_fail),
      .err_mask_o     (err_mask),
      .health_evt_o   (health_evt)
  );

  dnb_dv_watchdog #(
      .MAX_CYCLES(100000),
      .NAME      (NAME)
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done)
  );

  // Lock-step reads of the current search: read n must show data word n on every lane in use.
  int n_reads;
  bit reading;
  logic [M-1:0][PL-1:0] exp_out;  // lanes expected mapped out in this search

  // A search that failed runs unaligned: its reads are not checked (check_search reports it).
  always @(posedge clk) begin
    string bad;
    if (reading && rd[0] && !deskew_fail && n_reads < SEARCH_READS) begin
      n_reads <= n_reads + 1;
      bad = "";
      for (int m = 0; m < M; m++) begin
        if (!rd[m]) bad = {bad, $sformatf(" module %0d not read", m)};
        if (!(&head_vld[m]) || !head_data[m] || !(&head_bdata[m])) begin
          bad = {
            bad,
            $sformatf(
                " module %0d valid word %h (data flags %b %b)",
                m,
                head_vld[m],
                head_data[m],
                head_bdata[m]
            )
          };
        end
        for (int p = 0; p < L; p++) begin
          if (!exp_out[m][p] && head_lane[m][p] != data_word(n_reads + 1)) begin
            bad = {bad, $sformatf(" %0d.%0d:%h", m, p, head_lane[m][p])};
          end
        end
      end
      rpt.check(bad == "", $sformatf(
                "read %0d: expected data word %0d (%h) on every lane; %s%s",
                n_reads + 1,
                n_reads + 1,
                data_word(
                    n_reads + 1
                ),
                "module.lane:word",
                bad
                ));
    end
  end

  // Outside data mode the health monitor is off (logical PHY section, link health).
  always @(posedge clk) if (rst_n) rpt.check(!health_evt, "health_evt_o outside data mode");

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // deskew_start_i high in the cycle that starts at the next falling edge (s); returns at the
  // falling edge after it.
  task automatic pulse_start(output int s);
    @(negedge clk);
    start = 1'b1;
    s = cyc;
    @(negedge clk);
    start = 1'b0;
  endtask

  // Markers of every lane from cycle first on: lane 0 of module 0 (and the valid lanes) at
  // first, the other lanes up to TOL cycles later; late_lane (if >= 0) D cycles after first.
  function automatic void set_markers(int first, int late_lane);
    for (int m = 0; m < M; m++) begin
      for (int p = 0; p <= PL; p++) begin
        if (p >= L && p < PL) mk[m][p] = NEVER;
        else if (m == 0 && p == 0) mk[m][p] = first;
        else mk[m][p] = first + $urandom_range(TOL, 0);
      end
      if (late_lane >= 0) mk[m][late_lane] = first + D;
      if ($urandom_range(1, 0) == 1) mk[m][PL] = first;  // the valid lane first, or lane 0 only
    end
    mk[0][0] = first;
  endfunction

  // After a start at cycle s with the markers set: done, the expected mask, the reads.
  task automatic check_search(string what, int s);
    int n;
    n = 0;
    while (!(deskew_done || deskew_fail) && n < DONE_LIMIT) begin
      cycles(1);
      n++;
    end
    rpt.check(!deskew_done || aligned, $sformatf("%s: deskew_done without aligned_o", what));
    rpt.check(deskew_done && !deskew_fail, $sformatf(
              "%s: deskew_done %0b deskew_fail %0b %0d cycles after the start",
              what,
              deskew_done,
              deskew_fail,
              n
              ));
    rpt.check(err_mask == exp_out, $sformatf(
              "%s: lanes mapped out %h, expected %h", what, err_mask, exp_out));
    n = 0;
    while (n_reads < SEARCH_READS && n < DONE_LIMIT) begin
      cycles(1);
      n++;
    end
    rpt.check(n_reads == SEARCH_READS, $sformatf(
              "%s: %0d lock-step reads, expected %0d", what, n_reads, SEARCH_READS));
  endtask

  task automatic new_search(string what, int late_lane);
    int s;
    reading = 1'b0;
    n_reads = 0;
    exp_out = '0;
    for (int m = 0; m < M; m++) if (late_lane >= 0) exp_out[m][late_lane] = 1'b1;
    pulse_start(s);
    set_markers(s + 1 + $urandom_range(3, 1), late_lane);
    reading = 1'b1;
    check_search(what, s);
  endtask

  // A search with lane 0's marker only, restarted j words after it.
  task automatic restart(int j);
    int s;
    int s2;
    string what;
    what = $sformatf("restart %0d words after the first marker", j);
    reading = 1'b0;
    pulse_start(s);
    for (int m = 0; m < M; m++) for (int p = 0; p <= PL; p++) mk[m][p] = NEVER;
    mk[0][0] = s + 2;
    while (cyc + 1 < mk[0][0] + j) @(negedge clk);
    n_reads = 0;
    exp_out = '0;
    pulse_start(s2);
    rpt.check(s2 == mk[0][0] + j, $sformatf(
              "%s: restarted at cycle %0d, marker at %0d", what, s2, mk[0][0]));
    set_markers(s2 + 1 + $urandom_range(3, 1), -1);
    reading = 1'b1;
    check_search(what, s2);
  endtask

  initial begin
    int unsigned seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "skew";
    void'($urandom(seed));
    rpt = new(NAME);
    $display("INFO %s test=%s seed=%0d depth=%0d", NAME, test, seed, D);
    done = 1'b0;
    start = 1'b0;
    reading = 1'b0;
    n_reads = 0;
    exp_out = '0;
    for (int m = 0; m < M; m++) for (int p = 0; p <= PL; p++) mk[m][p] = NEVER;
    rst_n = 1'b0;
    cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(5);
    case (test)
      "skew": begin
        for (int i = 0; i < SEARCHES; i++) begin
          new_search($sformatf("search %0d", i), (i % 2 == 1) ? int'($urandom_range(L - 1, 1
                     )) : -1);
        end
      end
      "restart_early": for (int j = 0; j <= int'(TOL); j++) restart(j);
      "restart_late": for (int j = TOL + 1; j <= int'(D) - 1; j++) restart(j);
      default: dnb_dv_pkg::dnb_dv_report::abort(NAME, {"unknown test ", test});
    endcase
    rpt.summary();
    done = 1'b1;
    dnb_dv_pkg::dnb_dv_report::final_report(NAME);
    $finish;
  end
endmodule
