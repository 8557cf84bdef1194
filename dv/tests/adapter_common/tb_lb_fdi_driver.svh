// Protocol layer transmit model of one die in the adapter loopback test: per class it offers
// FDI items (a header slot or a data beat of BEAT_SLOTS slots, random contents with a running
// number in the low 32 bits of each slot) with valid/ready, holding each offer with a stable
// payload until it is taken, only while link_up is high and only when it holds the class's
// credits for the whole item (interfaces section, FDI). It keeps the credit counter of the
// credits section of the formats specification: the partner's pool as the adapter presents it
// on partner_pool_o at link up, minus the slots of every item accepted, plus (new - last) mod
// 4096 of each change of cred_partner. Checks: partner_pool_o is the partner's CREDIT_SLOTS
// (pool) in every class at link up and stays constant while link_up is high, the counter never
// goes negative or above the pool, cred_partner never goes back. Knobs per class: offer_pct,
// hdr_pct.
class tb_lb_fdi_driver;
  virtual tb_lb_side_if              vif;
  tb_lb_scoreboard                   sb;  // direction this die -> partner
  dnb_dv_pkg::dnb_dv_report          rpt;
  string                             name;
  int unsigned                       side;
  int unsigned                       beat_slots;
  int unsigned                       pool;
  // Knobs.
  bit                                enabled;
  int unsigned                       offer_pct                                                  [3];
  int unsigned                       hdr_pct                                                    [3];
  // State.
  bit                                up;
  int                                credits                                                    [3];
  logic                     [  11:0] last_partner                                               [3];
  logic                     [  11:0] start_pool                                                 [3];
  int unsigned                       slot_no                                                    [3];
  bit                                offering                                                   [3];
  bit                                off_hdr                                                    [3];
  logic                     [1023:0] off_data                                                   [3];
  // Counts.
  int unsigned                       n_accepted                                                 [3];
  int unsigned                       n_wait_cycles;  // cycles with an item waiting for tx_ready
  int unsigned                       n_any_valid;  // cycles with at least one class valid
  int unsigned                       n_no_credit;  // cycles a class could not offer for credits
  int                                min_credits                                                [3];

  function new(string n, virtual tb_lb_side_if v, tb_lb_scoreboard s, dnb_dv_pkg::dnb_dv_report r,
               int unsigned sd, int unsigned bs, int unsigned p);
    name = n;
    vif = v;
    sb = s;
    rpt = r;
    side = sd;
    beat_slots = bs;
    pool = p;
    enabled = 1'b0;
    n_wait_cycles = 0;
    n_any_valid = 0;
    n_no_credit = 0;
    for (int c = 0; c < 3; c++) begin
      offer_pct[c] = 100;
      hdr_pct[c] = 20;
      slot_no[c] = 0;
      n_accepted[c] = 0;
    end
    link_reset();
  endfunction

  // Credits and counts back to their values at link up.
  function void link_reset();
    up = 1'b0;
    for (int c = 0; c < 3; c++) begin
      credits[c] = int'(pool);
      last_partner[c] = '0;
      offering[c] = 1'b0;
      min_credits[c] = int'(pool);
    end
  endfunction

  function int unsigned item_slots(bit hdr);
    return hdr ? 1 : beat_slots;
  endfunction

  function logic [127:0] make_slot(int c);
    logic [127:0] s;
    s = {$urandom, $urandom, $urandom, 32'h0};
    s[31:0] = {2'(side), 2'(c), 28'(slot_no[c])};
    slot_no[c]++;
    return s;
  endfunction

  function void sample (int unsigned cyc);
    tb_lb_slot_t        s;
    logic        [11:0] d;
    bit                 any;
    if (!vif.link_up) begin
      if (up) link_reset();
      return;
    end
    for (int c = 0; c < 3; c++) begin
      if (!up) begin
        rpt.check(vif.partner_pool[c] == 12'(pool), $sformatf(
                  "%s class %0d: partner_pool_o %0d at link up, the partner's pool is %0d",
                  name,
                  c,
                  vif.partner_pool[c],
                  pool
                  ));
        credits[c] = int'(vif.partner_pool[c]);
        min_credits[c] = credits[c];
        start_pool[c] = vif.partner_pool[c];
      end else begin
        rpt.check(vif.partner_pool[c] == start_pool[c], $sformatf(
                  "%s class %0d: partner_pool_o changed from %0d to %0d while link_up is high",
                  name,
                  c,
                  start_pool[c],
                  vif.partner_pool[c]
                  ));
      end
    end
    up  = 1'b1;
    any = 1'b0;
    for (int c = 0; c < 3; c++) begin
      // Credit return.
      d = vif.cred_partner[c] - last_partner[c];
      if (d != 0) begin
        rpt.check(d < 12'd2048, $sformatf(
                  "%s class %0d: cred_partner went back from %0d to %0d",
                  name,
                  c,
                  last_partner[c],
                  vif.cred_partner[c]
                  ));
        if (d < 12'd2048) credits[c] += int'(d);
        last_partner[c] = vif.cred_partner[c];
        rpt.check(
            credits[c] <= int'(pool), $sformatf(
            "%s class %0d: credit counter %0d above its pool of %0d", name, c, credits[c], pool));
      end
      // Handshake.
      if (vif.tx_valid[c]) any = 1'b1;
      if (vif.tx_valid[c] && !vif.tx_ready[c]) n_wait_cycles++;
      if (vif.tx_valid[c] && vif.tx_ready[c]) begin
        n_accepted[c]++;
        credits[c] -= int'(item_slots(vif.tx_hdr[c]));
        rpt.check(credits[c] >= 0, $sformatf(
                  "%s class %0d: credit counter negative (%0d)", name, c, credits[c]));
        if (credits[c] < min_credits[c]) min_credits[c] = credits[c];
        for (int k = 0; k < int'(item_slots(vif.tx_hdr[c])); k++) begin
          s.hdr   = vif.tx_hdr[c];
          s.data  = vif.tx_data[c][128*k+:128];
          s.cycle = cyc;
          s.last  = (k == int'(item_slots(vif.tx_hdr[c])) - 1);
          sb.sent(c, s);
        end
        offering[c] = 1'b0;
      end
    end
    if (any) n_any_valid++;
  endfunction

  // Items already offered stay; new ones only with the credits for them.
  function void drive();
    bit h;
    for (int c = 0; c < 3; c++) begin
      if (offering[c]) continue;
      vif.tx_valid[c] <= 1'b0;
      if (!up || !vif.link_up || !enabled || $urandom_range(99, 0) >= offer_pct[c]) continue;
      h = ($urandom_range(99, 0) < hdr_pct[c]);
      if (credits[c] < int'(item_slots(h))) begin
        n_no_credit++;
        continue;
      end
      offering[c] = 1'b1;
      off_hdr[c]  = h;
      off_data[c] = '0;
      for (int k = 0; k < int'(item_slots(h)); k++) off_data[c][128*k+:128] = make_slot(c);
      vif.tx_valid[c] <= 1'b1;
      vif.tx_hdr[c]   <= h;
      vif.tx_data[c]  <= off_data[c];
    end
  endfunction

  function bit busy();
    return offering[0] || offering[1] || offering[2];
  endfunction

  function bit credits_full();
    return credits[0] == int'(pool) && credits[1] == int'(pool) && credits[2] == int'(pool);
  endfunction
endclass
