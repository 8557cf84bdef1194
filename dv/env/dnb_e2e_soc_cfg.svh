// dnb_e2e_soc_cfg: SoC behaviours AXI4 permits, chosen per run (part of dnb_env_pkg), for the
// SoC models of both dies. Every setting is off by default, and apply() then changes nothing
// (no knob, and no random number drawn), so a run without these plusargs behaves as before.
// Plusargs (each overrides the default a test sets):
//   manager-port SoC (the memory behind m_axi, dnb_axi_sub_driver):
//     +soc_slverr_win=N, +soc_decerr_win=N  error windows per die, placed at random in the
//                                           address range of the partner's traffic
//     +soc_win_max=B                        largest window in bytes (at least the granule)
//     +soc_interleave=P                     R beats that switch to another ready ID (%)
//     +soc_delay_max=C                      response delay, 0 to C cycles
//     +soc_stall=P, +soc_stall_max=C        responses delayed up to C cycles more (%), so that
//                                           other IDs' responses overtake them
//   subordinate-port SoC (the manager on s_axi, dnb_axi_seq and dnb_axi_mgr_driver):
//     +soc_fixed=P, +soc_fixed_unaligned=P  FIXED bursts (%), unaligned among them (%)
//     +soc_excl=P, +soc_excl_pair=P         exclusive reads (%), writes that complete a pending
//                                           exclusive pair (%)
// With any of these set, the reference models predict and check every response code
// (dnb_e2e_model, predict_rsp); error windows are granule-aligned (a granule is the bus width,
// at least 64 bytes), so a transfer's bytes lie in one window or in none.
class dnb_e2e_soc_cfg;
  int slverr_win;  // -1: unchanged
  int decerr_win;
  int win_max;
  int interleave;
  int delay_max;
  int stall;
  int stall_max;
  int fixed;
  int fixed_unaligned;
  int excl;
  int excl_pair;
  dnb_axi_err_map err_map[2];  // per die: the windows of its manager-port SoC

  function new();
    slverr_win = -1;
    decerr_win = -1;
    win_max = 4096;
    interleave = -1;
    delay_max = -1;
    stall = -1;
    stall_max = 200;
    fixed = -1;
    fixed_unaligned = -1;
    excl = -1;
    excl_pair = -1;
    err_map[0] = new();
    err_map[1] = new();
  endfunction

  function void read_plusargs();
    void'($value$plusargs("soc_slverr_win=%d", slverr_win));
    void'($value$plusargs("soc_decerr_win=%d", decerr_win));
    void'($value$plusargs("soc_win_max=%d", win_max));
    void'($value$plusargs("soc_interleave=%d", interleave));
    void'($value$plusargs("soc_delay_max=%d", delay_max));
    void'($value$plusargs("soc_stall=%d", stall));
    void'($value$plusargs("soc_stall_max=%d", stall_max));
    void'($value$plusargs("soc_fixed=%d", fixed));
    void'($value$plusargs("soc_fixed_unaligned=%d", fixed_unaligned));
    void'($value$plusargs("soc_excl=%d", excl));
    void'($value$plusargs("soc_excl_pair=%d", excl_pair));
  endfunction

  function bit any();
    return slverr_win >= 0 || decerr_win >= 0 || interleave >= 0 || delay_max >= 0 ||
        stall >= 0 || fixed >= 0 || fixed_unaligned >= 0 || excl >= 0 || excl_pair >= 0;
  endfunction

  // Sets the knobs of both dies and the error windows; into[d] is the reference model of the
  // direction into die d (its requests reach die d's manager-port SoC).
  function void apply(dnb_axi_knobs mgr_k[2], dnb_axi_knobs sub_k[2], dnb_e2e_model into[2],
                      int unsigned bus_bytes);
    int unsigned gran = (bus_bytes < 64) ? 64 : bus_bytes;
    if (!any()) return;
    for (int d = 0; d < 2; d++) begin
      if (slverr_win > 0 || decerr_win > 0) begin
        err_map[d].add_random(slverr_win > 0 ? slverr_win : 0, decerr_win > 0 ? decerr_win : 0,
                              mgr_k[1-d].addr_base, mgr_k[1-d].addr_span, gran, win_max);
      end
      if (interleave >= 0) sub_k[d].r_interleave_pct = interleave;
      if (delay_max >= 0) sub_k[d].rsp_delay_max = delay_max;
      if (stall >= 0) begin
        sub_k[d].rsp_stall_pct = stall;
        sub_k[d].rsp_stall_max = stall_max;
      end
      if (fixed >= 0) mgr_k[d].fixed_pct = fixed;
      if (fixed_unaligned >= 0) mgr_k[d].fixed_unaligned_pct = fixed_unaligned;
      if (excl >= 0) mgr_k[d].lock_pct = excl;
      if (excl_pair >= 0) mgr_k[d].excl_pair_pct = excl_pair;
      // The prediction takes the SoC's responses from the windows and its exclusive monitors.
      sub_k[d].err_pct = 0;
      into[d].err_map = err_map[d];
      into[d].predict_rsp = 1;
    end
  endfunction

  function string str();
    return $sformatf(
        {
          "SoC: windows slverr %0d decerr %0d (max %0d bytes), R interleave %0d%%, delay max ",
          "%0d, stall %0d%% up to %0d; FIXED %0d%% (unaligned %0d%%), exclusive reads %0d%%, ",
          "pairs %0d%%; die A's windows%s; die B's windows%s"
        },
        slverr_win,
        decerr_win,
        win_max,
        interleave,
        delay_max,
        stall,
        stall_max,
        fixed,
        fixed_unaligned,
        excl,
        excl_pair,
        err_map[0].str(),
        err_map[1].str()
    );
  endfunction
endclass
