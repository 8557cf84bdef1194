// Credit return latency of one direction in the adapter loopback test: each change of the
// sending die's cred_released (its protocol RX bridge freed slots) is timed until the partner's
// cred_partner of that class has reached the new count (formats section, credits: the counts
// are cumulative modulo 4096). Only changes made while armed are timed; those made while the
// sending die's retry buffer holds full_level unacknowledged flits (its adapter's
// adp_retry_used) are timed apart (n_full, max_full), as a CTRL flit with credits must not wait
// behind a full retry buffer for acks (adapter section, credit return).
class tb_lb_cred_latency;
  typedef struct {
    logic [11:0] value;
    int unsigned cycle;
    bit          full;
  } event_t;

  virtual tb_lb_side_if        src_vif;  // die whose counts are returned
  virtual tb_lb_side_if        dst_vif;  // partner that receives them on cred_partner
  bit                          armed;
  int unsigned                 full_level;
  event_t                      pend                                                   [3] [$];
  logic                 [11:0] last_rel                                               [3];
  int unsigned                 n_timed;
  int unsigned                 n_full;
  int unsigned                 max_delay;
  int unsigned                 max_full;
  int unsigned                 n_full_cycles;

  function new(virtual tb_lb_side_if s, virtual tb_lb_side_if d);
    src_vif = s;
    dst_vif = d;
    armed = 1'b0;
    full_level = 0;
    for (int c = 0; c < 3; c++) last_rel[c] = '0;
    clear();
  endfunction

  function void clear();
    for (int c = 0; c < 3; c++) pend[c].delete();
    n_timed = 0;
    n_full = 0;
    max_delay = 0;
    max_full = 0;
    n_full_cycles = 0;
  endfunction

  // Changes still waiting for the partner.
  function int unsigned pending();
    return pend[0].size() + pend[1].size() + pend[2].size();
  endfunction

  function void sample (int unsigned cyc);
    event_t      e;
    int unsigned dly;
    bit          full;
    full = (full_level != 0 && int'(src_vif.adp_retry_used) >= int'(full_level));
    if (armed && full) n_full_cycles++;
    for (int c = 0; c < 3; c++) begin
      // Reached when the partner's count is at or past the event's (less than half the range).
      while (pend[c].size() != 0 && 12'(dst_vif.cred_partner[c] - pend[c][0].value) < 12'd2048)
      begin
        e   = pend[c].pop_front();
        dly = cyc - e.cycle;
        n_timed++;
        if (dly > max_delay) max_delay = dly;
        if (e.full) begin
          n_full++;
          if (dly > max_full) max_full = dly;
        end
      end
      if (src_vif.cred_released[c] != last_rel[c]) begin
        last_rel[c] = src_vif.cred_released[c];
        if (armed) pend[c].push_back('{src_vif.cred_released[c], cyc, full});
      end
    end
  endfunction
endclass
