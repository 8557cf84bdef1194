// Environment of the retry engine test: two sides (0 and 1), each a packer model (source), a
// transmitter monitor and an unpacker model, a scoreboard per direction and a lossy channel per
// direction. step() runs one clock cycle: every component samples the cycle that just ended,
// then every component drives the next one (nonblocking). It also moves each side's cred_i
// (the cumulative released counts, which the packer model also uses for its credit fields)
// forward every CRED_PERIOD cycles.
class tb_retry_env;
  localparam int unsigned CRED_PERIOD = 700;

  virtual tb_retry_side_if         vif       [2];
  dnb_dv_pkg::dnb_dv_report        rpt;
  tb_retry_scoreboard              sb        [2];  // sb[d]: side d to side 1-d
  tb_retry_source                  src       [2];
  tb_unpacker_model                unp       [2];  // receiver of side s
  tb_retry_tx_monitor              mon       [2];  // transmitter of side s
  tb_flit_channel                  ch        [2];  // ch[d]: side d to side 1-d
  dnb_pkg::fmt_e                   fmt;
  int unsigned                     raw_bytes;
  int unsigned                     depth;
  int unsigned                     cyc;
  logic                     [11:0] cred_cnt  [2]                               [3];

  function new(string name, virtual tb_retry_side_if v0, virtual tb_retry_side_if v1,
               dnb_pkg::fmt_e f, int unsigned rb, int unsigned d);
    vif[0] = v0;
    vif[1] = v1;
    fmt = f;
    raw_bytes = rb;
    depth = d;
    cyc = 0;
    rpt = new(name);
    for (int s = 0; s < 2; s++) begin
      sb[s] = new($sformatf("%s %0d->%0d", name, s, 1 - s), rpt);
      sb[s].configure(f, rb);
    end
    for (int s = 0; s < 2; s++) begin
      src[s] = new(vif[s], sb[s], (s + 1) * 1000000);
      src[s].configure(f, rb);
      unp[s] = new($sformatf("%s rx%0d", name, s), vif[s], sb[1-s], rpt);
      unp[s].configure(f, rb);
      mon[s] = new($sformatf("%s tx%0d", name, s), vif[s], unp[s], sb[s], rpt);
      mon[s].configure(f, rb, d);
      src[s].mon = mon[s];
      ch[s] = new($sformatf("%s ch%0d->%0d", name, s, 1 - s), vif[s], vif[1-s], rpt);
      ch[s].configure(f, rb);
      for (int c = 0; c < 3; c++) cred_cnt[s][c] = '0;
      sb[s].add_cred('0);
      mon[s].set_cred('0);
      src[s].set_cred('0);
    end
  endfunction

  // New cred_i value of side s; known to the partner's credit check, the monitor and the packer
  // model. The value only moves forward, by less than half the count range per step.
  function void next_cred(int s);
    logic [35:0] c3;
    cred_cnt[s][0] = cred_cnt[s][0] + 12'($urandom_range(40, 1));
    cred_cnt[s][1] = cred_cnt[s][1] + 12'($urandom_range(40, 0));
    cred_cnt[s][2] = cred_cnt[s][2] + 12'($urandom_range(40, 0));
    c3 = {cred_cnt[s][2], cred_cnt[s][1], cred_cnt[s][0]};
    sb[s].add_cred(c3);
    mon[s].set_cred(c3);
    src[s].set_cred(c3);
    vif[s].cred <= c3;
  endfunction

  // Drive while rst_n or link_reset is active: nothing offered, models at their reset state.
  function void step_idle();
    for (int s = 0; s < 2; s++) begin
      vif[s].src_valid <= 1'b0;
      vif[s].out_ready <= 1'b1;
      vif[s].rx_valid <= 1'b0;
      vif[s].rx_ack_valid <= 1'b0;
      vif[s].rx_nak_valid <= 1'b0;
      unp[s].reset();
      mon[s].link_reset();
    end
    cyc++;
  endfunction

  function void step();
    if (!vif[0].rst_n || !vif[1].rst_n || vif[0].link_reset || vif[1].link_reset) begin
      step_idle();
      return;
    end
    for (int s = 0; s < 2; s++) begin
      unp[s].sample(ch[1-s].presented_corrupt, ch[1-s].presented_reject);
      mon[s].sample(int'(cyc));
      ch[s].sample(cyc);
      src[s].sample();
    end
    for (int s = 0; s < 2; s++) begin
      src[s].drive();
      ch[s].drive(cyc);
      unp[s].drive();
      if (cyc % CRED_PERIOD == 0) next_cred(s);
    end
    cyc++;
  endfunction

  // 1 when nothing is outstanding anywhere.
  function bit drained();
    for (int s = 0; s < 2; s++) begin
      if (src[s].busy() || sb[s].outstanding() != 0 || !ch[s].empty()) return 1'b0;
      if (fmt != dnb_pkg::FMT_RAW && (mon[s].unacked() != 0 || !vif[s].buf_empty)) return 1'b0;
    end
    return 1'b1;
  endfunction
endclass
