// Environment of the adapter hang tests (tb_lb_hang_test): the loopback environment of
// tb_lb_env with the RDI state model of tb_lb_pm_ltsm_model (power states) and two probes that
// step() runs after the components have sampled the cycle:
//  lone-item probe (lone_arm): the next header item of class lone_class accepted on die
//    lone_die's FDI is timed from its handshake (cycle t) to the cycle its slot (matched by its
//    running number in the low 32 bits) is on the partner's rx_slot (lone_wait; lone_done), and
//    to the cycle its header slot is in a DATA flit the retry transmitter takes from the
//    packer (tb_lb_probe_if; lone_pack_wait), counting the flits taken from cycle
//    t + lone_timeout + 1 on before it (lone_takes);
//  CTRL flit rewrite (ctrl_mod): every CTRL flit die ctrl_die sends gets stack ID 1
//    (ctrl_mod = 1) or a reserved slot type in its last slot-map entry (ctrl_mod = 2), with a
//    good CRC from the reference model (tb_crc_model), on its way to the partner; counted in
//    n_ctrl_mod. 256-byte flits fill a 2,048-bit chunk at byte 0; 68-byte flits are followed
//    through the chunks with the framing rules of the formats section (flits back to back on
//    4-byte granules, a PDS granule ends the chunk's flits, a flush restarts at a chunk), and
//    a CTRL flit is rewritten in the chunks still queued in the channel once its last byte
//    is queued (the channel's delay is longer than a flit's chunks).
class tb_lb_hang_env extends tb_lb_env;
  tb_lb_pm_ltsm_model           pltsm;
  virtual tb_lb_probe_if        pvif           [ 2];
  // Lone-item probe.
  bit                           lone_arm;
  bit                           lone_seen;
  bit                           lone_done;
  int unsigned                  lone_die;
  int unsigned                  lone_class;
  logic                  [31:0] lone_tag;
  int unsigned                  lone_t0;
  int unsigned                  lone_wait;
  int unsigned                  lone_timeout;
  bit                           lone_packed;
  int unsigned                  lone_pack_wait;
  int unsigned                  lone_takes;
  // CTRL flit rewrite.
  int unsigned                  ctrl_mod;
  int unsigned                  ctrl_die;
  int unsigned                  n_ctrl_mod;
  // 68-byte framing of ch[ctrl_die]: flit in progress, its kind and bytes, and where each
  // byte sits (the chunk's release cycle, which names its queue entry, and its byte there).
  bit                           f_in_flit;
  logic                  [ 1:0] f_kind;
  int unsigned                  f_done;
  logic                  [ 7:0] f_byte         [68];
  int unsigned                  f_rel          [68];
  int unsigned                  f_pos          [68];

  function new(string name, virtual tb_lb_side_if v0, virtual tb_lb_side_if v1,
               int unsigned beat_slots, int unsigned pool0, int unsigned pool1, int unsigned fslots,
               int unsigned chunk_bits, int unsigned rate, int unsigned chan_delay,
               int unsigned sb_delay);
    super.new(name, v0, v1, beat_slots, pool0, pool1, fslots, chunk_bits, rate, chan_delay,
              sb_delay);
    pltsm = new($sformatf("%s ltsm", name), vif[0], vif[1], ch[0], ch[1], rpt, rate);
    ltsm = pltsm;
    lone_arm = 1'b0;
    lone_seen = 1'b0;
    lone_done = 1'b0;
    ctrl_mod = 0;
    ctrl_die = 1;
    n_ctrl_mod = 0;
    f_in_flit = 1'b0;
  endfunction

  function void set_probes(virtual tb_lb_probe_if p0, virtual tb_lb_probe_if p1);
    pvif[0] = p0;
    pvif[1] = p1;
  endfunction

  function void lone_start(int unsigned d, int unsigned c, int unsigned timeout);
    lone_die       = d;
    lone_class     = c;
    lone_timeout   = timeout;
    lone_seen      = 1'b0;
    lone_done      = 1'b0;
    lone_packed    = 1'b0;
    lone_wait      = 0;
    lone_pack_wait = 0;
    lone_takes     = 0;
    lone_arm       = 1'b1;
  endfunction

  // The packer's flit taken in this cycle holds the lone header slot (slot type 2c+1).
  function bit lone_in_flit(logic [2047:0] f);
    int unsigned hb;
    int unsigned ns;
    logic [44:0] smap;
    if (f[1:0] != dnb_pkg::FK_DATA) return 1'b0;
    if (ch[lone_die].flit_bytes == 256) begin
      hb   = 96;
      ns   = dnb_pkg::SLOTS256;
      smap = f[80:36];
    end else begin
      hb   = 16;
      ns   = dnb_pkg::SLOTS68;
      smap = 45'(f[15:4]);
    end
    for (int unsigned k = 0; k < ns; k++) begin
      if (smap[3*k+:3] == 3'(2 * lone_class + 1) && f[hb+128*k+:32] == lone_tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void lone_pack_sample();
    if (lone_packed || !(pvif[lone_die].pack_valid && pvif[lone_die].pack_ready)) return;
    if (lone_in_flit(pvif[lone_die].pack_flit)) begin
      lone_packed    = 1'b1;
      lone_pack_wait = cyc - lone_t0;
    end else if (cyc >= lone_t0 + lone_timeout + 1) begin
      lone_takes++;
    end
  endfunction

  function void lone_sample();
    int unsigned c;
    c = lone_class;
    if (!lone_arm) return;
    if (!lone_seen) begin
      if (vif[lone_die].tx_valid[c] && vif[lone_die].tx_ready[c] && vif[lone_die].tx_hdr[c]) begin
        lone_seen = 1'b1;
        lone_tag  = vif[lone_die].tx_data[c][31:0];
        lone_t0   = cyc;
      end
      return;
    end
    lone_pack_sample();
    for (int k = 0; k < int'(vif[1-lone_die].rx_count[c]) && k < 15; k++) begin
      if (vif[1-lone_die].rx_hdr[c][k] && vif[1-lone_die].rx_slot[c][k][31:0] == lone_tag) begin
        lone_wait = cyc - lone_t0;
        lone_done = 1'b1;
        lone_arm  = 1'b0;
      end
    end
  endfunction

  // The chunk ch[ctrl_die] took in this cycle (the last one queued), if it is a CTRL flit.
  function void ctrl_rewrite(int unsigned q0);
    tb_crc_model::flit_t f;
    dnb_pkg::h256_t      h;
    int unsigned         d;
    d = ctrl_die;
    if (ch[d].flit_bytes == 68) begin
      ctrl_rewrite68(q0);
      return;
    end
    if (ctrl_mod == 0 || ch[d].q.size() <= q0 || ch[d].chunk_bits != 2048) return;
    if (ch[d].flit_bytes != 256) return;
    f = ch[d].q[$].data;
    h = dnb_pkg::h256_t'(f[95:0]);
    if (h.kind != dnb_pkg::FK_CTRL) return;
    if (ctrl_mod == 1) h.stack_id = 1'b1;
    else h.slot_map[44:42] = dnb_pkg::ST_RSVD;
    f[95:0] = h;
    ch[d].q[$].data = tb_crc_model::fill(f, dnb_pkg::FMT_256);
    n_ctrl_mod++;
  endfunction

  // Rewrites the complete 68-byte CTRL flit in f_byte where its bytes are queued.
  function void ctrl_finish68();
    tb_crc_model::flit_t f;
    dnb_pkg::h68_t       h;
    int                  qi;
    int unsigned         d;
    d = ctrl_die;
    f = '0;
    for (int b = 0; b < 68; b++) f[8*b+:8] = f_byte[b];
    h = dnb_pkg::h68_t'(f[15:0]);
    if (ctrl_mod == 1) h.stack_id = 1'b1;
    else h.slot_map[11:9] = dnb_pkg::ST_RSVD;
    f[15:0] = h;
    f = tb_crc_model::fill(f, dnb_pkg::FMT_68);
    for (int b = 0; b < 68; b++) begin
      if (!(b < 2 || b >= int'(dnb_pkg::CRC68_BYTE))) continue;
      qi = -1;
      foreach (ch[d].q[i]) if (ch[d].q[i].release_cyc == f_rel[b]) qi = i;
      if (qi < 0) begin
        rpt.error($sformatf("ctrl_mod: byte %0d of a CTRL flit left the channel before its end", b
                  ));
        return;
      end
      ch[d].q[qi].data[8*f_pos[b]+:8] = f[8*b+:8];
    end
    n_ctrl_mod++;
  endfunction

  // 68-byte framing of the chunk ch[ctrl_die] took in this cycle.
  function void ctrl_rewrite68(int unsigned q0);
    int unsigned d;
    int unsigned cb;
    int unsigned pos;
    int unsigned n;
    int unsigned rel;
    logic [2047:0] c;
    d = ctrl_die;
    if (ch[d].q.size() <= q0) begin
      // No chunk: the TX gearbox's flush outside LS_ACTIVE restarts the framing.
      if (ch[d].tx_vif.lsm_state != dnb_pkg::LS_ACTIVE) f_in_flit = 1'b0;
      return;
    end
    if (ctrl_mod == 0) begin
      f_in_flit = 1'b0;
      return;
    end
    cb  = ch[d].chunk_bits / 8;
    c   = ch[d].q[$].data;
    rel = ch[d].q[$].release_cyc;
    pos = 0;
    while (pos < cb) begin
      if (!f_in_flit) begin
        f_kind = c[8*pos+:2];
        if (f_kind == dnb_pkg::FK_PDS) break;
        f_in_flit = 1'b1;
        f_done = 0;
      end
      n = 68 - f_done;
      if (n > cb - pos) n = cb - pos;
      for (int unsigned b = 0; b < n; b++) begin
        f_byte[f_done+b] = c[8*(pos+b)+:8];
        f_rel[f_done+b]  = rel;
        f_pos[f_done+b]  = pos + b;
      end
      f_done += n;
      pos += n;
      if (f_done == 68) begin
        f_in_flit = 1'b0;
        if (f_kind == dnb_pkg::FK_CTRL) ctrl_finish68();
      end
    end
  endfunction

  // One clock cycle, as tb_lb_env::step() with the power-state model and the probes.
  function void step();
    int unsigned q0;
    if (!vif[0].rst_n || !vif[1].rst_n) begin
      step_reset();
      return;
    end
    for (int d = 0; d < 2; d++) begin
      if (was_up[d] && !allow_drop) begin
        rpt.check(vif[d].link_up === 1'b1, $sformatf("die %0d: link_up fell at cycle %0d", d, cyc));
      end
      if (was_up[d] && vif[d].link_up !== 1'b1) begin
        n_link_down[d]++;
        rpt.info($sformatf("die %0d: link_up fell at cycle %0d", d, cyc));
        sb[1-d].link_drop();
        sb[d].sender_drop();
        rcv[d].link_reset();
      end
      if (vif[d].link_up === 1'b1 && !was_up[d]) n_link_up[d]++;
      was_up[d] = (vif[d].link_up === 1'b1);
      if (vif[d].adp_cnt[dnb_pkg::CNT_REPLAY] && vif[d].lsm_state == dnb_pkg::LS_RETRAIN) begin
        n_replay_in_retrain[d]++;
      end
      clat[d].sample(cyc);
      for (int i = 0; i < int'(dnb_pkg::NUM_CNT); i++) if (vif[d].adp_cnt[i]) n_cnt[d][i]++;
      for (int i = 0; i < int'(dnb_pkg::NUM_ERR); i++) if (vif[d].adp_err[i]) n_err[d][i]++;
      rcv[d].sample(cyc);
      drv[d].sample(cyc);
      q0 = ch[d].q.size();
      ch[d].sample(cyc);
      if (d == int'(ctrl_die)) ctrl_rewrite(q0);
      sbl[d].sample(cyc);
    end
    lone_sample();
    pltsm.sample_pm();
    for (int d = 0; d < 2; d++) begin
      drv[d].drive();
      rcv[d].drive();
      ch[d].drive(cyc);
      sbl[d].drive(cyc);
    end
    pltsm.drive(cyc);
    cyc++;
  endfunction
endclass
