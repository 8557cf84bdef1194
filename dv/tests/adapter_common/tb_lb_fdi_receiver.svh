// Protocol layer receive model of one die in the adapter loopback test: takes the slots the
// adapter puts on the FDI per class (rx_slot[0 .. rx_count-1], rx_hdr marks header slots; no
// backpressure) into the direction's scoreboard, holds them in a model of the class's receive
// buffer of CREDIT_SLOTS slots and frees them at a random rate, counting the freed slots
// cumulatively modulo 4096 on cred_released (credits section of the formats specification).
// Checks: no slot arrives while link_up is low (such slots are counted in n_dropped_down and
// dropped, as the protocol RX bridge drops them), rx_count within FLIT_SLOTS, the buffer never
// holds more than CREDIT_SLOTS slots (the partner sent without credits). Knobs: free_pct (chance
// per cycle and class of freeing), free_max (slots freed at most per cycle).
class tb_lb_fdi_receiver;
  virtual tb_lb_side_if            vif;
  tb_lb_scoreboard                 sb;  // direction partner -> this die
  dnb_dv_pkg::dnb_dv_report        rpt;
  string                           name;
  int unsigned                     pool;
  int unsigned                     fslots;
  // Knobs.
  int unsigned                     free_pct;
  int unsigned                     free_max;
  // State.
  int unsigned                     occupancy                                               [3];
  logic                     [11:0] released                                                [3];
  int unsigned                     max_occ                                                 [3];
  int unsigned                     n_slots                                                 [3];
  int unsigned                     cyc_now;
  int unsigned                     n_dropped_down;  // slots received while link_up was low

  function new(string n, virtual tb_lb_side_if v, tb_lb_scoreboard s, dnb_dv_pkg::dnb_dv_report r,
               int unsigned p, int unsigned fs);
    name = n;
    vif = v;
    sb = s;
    rpt = r;
    pool = p;
    fslots = fs;
    free_pct = 100;
    free_max = 16;
    n_dropped_down = 0;
    for (int c = 0; c < 3; c++) begin
      max_occ[c] = 0;
      n_slots[c] = 0;
    end
    link_reset();
  endfunction

  function void link_reset();
    for (int c = 0; c < 3; c++) begin
      occupancy[c] = 0;
      released[c]  = '0;
    end
  endfunction

  function void sample (int unsigned cyc);
    int unsigned n;
    cyc_now = cyc;
    for (int c = 0; c < 3; c++) begin
      n = vif.rx_count[c];
      if (n == 0) continue;
      // No slot while link_up is low (adapter section, unit ports: also in the cycle after it
      // fell); such slots are counted and dropped, as the protocol RX bridge drops them.
      if (vif.link_up !== 1'b1) begin
        n_dropped_down += n;
        rpt.error($sformatf("%s class %0d: %0d slots received with link_up low", name, c, n));
        continue;
      end
      rpt.check(n <= fslots, $sformatf(
                "%s class %0d: rx_count %0d above FLIT_SLOTS %0d", name, c, n, fslots));
      for (int k = 0; k < int'(n) && k < int'(fslots); k++) begin
        sb.delivered(c, vif.rx_hdr[c][k], vif.rx_slot[c][k], cyc);
      end
      occupancy[c] += n;
      n_slots[c] += n;
      if (occupancy[c] > max_occ[c]) max_occ[c] = occupancy[c];
      rpt.check(occupancy[c] <= pool, $sformatf(
                "%s class %0d: receive buffer holds %0d slots, above its pool of %0d",
                name,
                c,
                occupancy[c],
                pool
                ));
    end
  endfunction

  function void drive();
    int unsigned n;
    for (int c = 0; c < 3; c++) begin
      if (occupancy[c] != 0 && $urandom_range(99, 0) < free_pct) begin
        n = $urandom_range(free_max, 1);
        if (n > occupancy[c]) n = occupancy[c];
        occupancy[c] -= n;
        released[c] = released[c] + 12'(n);
      end
      vif.cred_released[c] <= released[c];
    end
  endfunction

  function bit empty();
    return occupancy[0] == 0 && occupancy[1] == 0 && occupancy[2] == 0;
  endfunction
endclass
