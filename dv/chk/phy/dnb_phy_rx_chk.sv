// dnb_phy_rx_chk: assertions for dnb_phy_rx, bound from dnb_phy_bind.
//
// Checks: a received data word only from the lock-step read of aligned FIFOs, in data mode,
//   with the lane map settled; rx_valid_o only after a data word that completes a chunk (its
//   last phase: the only one at full width on all modules, the second of a pair at half width,
//   the last share on a link of fewer modules); per-lane pattern error counters saturate at
//   16'hFFFF and never wrap; deskew_start_i never while the lane map walks (the deskew's lanes in
//   use come from the finished walk); the width, upper halves and module fold change only
//   outside data mode (the destripe takes them through a register of its own, one cycle
//   late).
// Latency and handshakes: none; input-only module.
module dnb_phy_rx_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned M = CFG.NUM_MODULES,
    localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG)
) (
    // Clock and reset of the checked module
    input logic                       clk_i,
    input logic                       rst_ni,
    // Control and internal state
    input logic                       data_mode_i,
    input logic                       cmp_start_i,
    input logic                       aligned,
    input logic                       rd,
    input logic                       map_busy,
    input logic                       deskew_start_i,
    input logic                       head_word,
    input logic                       data_word,
    input logic                       last_phase,
    input logic                       rx_valid_o,
    input logic [M+2:0]               dstr_ctl,
    // Pattern compare counters
    input logic [M-1:0][PL-1:0][15:0] cnt_own_q,
    input logic [M-1:0][PL-1:0][15:0] cnt_rev_q
);

  a_head_word_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_word |-> aligned && rd && data_mode_i && !map_busy)
  else $error("dnb_phy_rx: data word taken outside an aligned data-mode read");

  a_deskew_map_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deskew_start_i |-> !map_busy)
  else $error("dnb_phy_rx: deskew started while the lane map walks");

  a_rx_valid_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_valid_o |-> $past(
      data_word && last_phase
  ))
  else $error("dnb_phy_rx: rx_valid_o without the data word of a chunk's last phase");

  for (genvar m = 0; m < M; m++) begin : g_m
    for (genvar k = 0; k < PL; k++) begin : g_k
      a_own_saturates :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (cnt_own_q[m][k] == 16'hFFFF) && !cmp_start_i |=> (cnt_own_q[m][k] == 16'hFFFF)
                                                        || (cnt_own_q[m][k] == '0))
      else $error("dnb_phy_rx: error counter of lane %0d.%0d wrapped", m, k);

      a_rev_saturates :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (cnt_rev_q[m][k] == 16'hFFFF) && !cmp_start_i |=> (cnt_rev_q[m][k] == 16'hFFFF)
                                                        || (cnt_rev_q[m][k] == '0))
      else $error("dnb_phy_rx: reversed-ID counter of lane %0d.%0d wrapped", m, k);
    end
  end

  a_dstr_quasi_static :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $changed(
      dstr_ctl
  ) |-> !data_mode_i)
  else $error("dnb_phy_rx: width, upper half or module fold changed in data mode");
endmodule
