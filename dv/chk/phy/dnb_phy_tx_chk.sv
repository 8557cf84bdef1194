// dnb_phy_tx_chk: assertions for dnb_phy_tx, bound from dnb_phy_bind.
//
// Checks: the RDI transmit contract of the connected adapter (tx_valid_i held with stable
//   tx_data_i until tx_ready_o, in data mode); tx_ready_o only in a word slot of TXM_DATA with
//   the lane map settled, and only in the chunk's last phase (every earlier part already sent:
//   the high half at half width, the last share on a link of fewer modules); tx_slot_o exactly
//   in such a word slot of a chunk's first phase (nothing part-sent); a part-sent chunk
//   is still offered at the next slot; fe_tx_word_valid_o is the slot of the previous
//   cycle; valid framing: a word loaded in data mode has every module's valid lane all ones,
//   all zeros or the sync valid word, the same on every module; the sync valid word exactly on
//   every SCR_SYNC_WORDS-th data word since the scrambler reset; the share select of every
//   module is one-hot or zero, and one-hot in data mode on the modules the link uses; the
//   width changes only outside data mode (the striping takes it through a register of its
//   own, one cycle late).
// Latency and handshakes: none; input-only module.
module dnb_phy_tx_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG     = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           M       = CFG.NUM_MODULES,
    localparam int unsigned           W       = CFG.LANE_WORD_BITS,
    localparam int unsigned           RdiBits = 8 * dnb_cfg_pkg::rdi_bytes(CFG)
) (
    // Clock and reset of the checked module
    input logic                      clk_i,
    input logic                      rst_ni,
    // RDI transmit
    input logic                      tx_valid_i,
    input logic                      tx_ready_o,
    input logic                      tx_slot_o,
    input logic [RdiBits-1:0]        tx_data_i,
    // Control and internal state
    input logic                      half_width_i,
    input logic                      data_mode,
    input logic                      slot,
    input logic                      map_busy,
    input logic                      half_pend_q,
    input logic                      last_phase,
    input logic [      M-1:0][M-1:0] share_sel_q,
    input logic [        1:0]        link_modules_i,
    // Front end
    input logic                      lfsr_reset_i,
    input logic                      fe_tx_word_valid_o,
    input logic [      M-1:0][W-1:0] fe_tx_vld_lane_o
);

  localparam logic [W-1:0] SyncVld = W'(dnb_pkg::vld_sync_word(W));

  logic framing_ok;

  always_comb begin
    framing_ok = 1'b1;
    for (int unsigned m = 0; m < M; m++) begin
      if (fe_tx_vld_lane_o[m] != fe_tx_vld_lane_o[0]) framing_ok = 1'b0;
    end
    if ((fe_tx_vld_lane_o[0] != '0) && (fe_tx_vld_lane_o[0] != '1)
        && (fe_tx_vld_lane_o[0] != SyncVld)) begin
      framing_ok = 1'b0;
    end
  end

  // Scrambler resynchronization: data words on the lanes counted since the scrambler reset;
  // the sync valid word exactly on every SCR_SYNC_WORDS-th.
  int unsigned data_words_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || lfsr_reset_i) begin
      data_words_q <= 0;
    end else if (fe_tx_word_valid_o && (fe_tx_vld_lane_o[0] != '0)) begin
      data_words_q <= data_words_q + 1;
    end
  end

  a_sync_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fe_tx_word_valid_o && data_mode && (fe_tx_vld_lane_o[0] != '0) |->
      ((fe_tx_vld_lane_o[0] == SyncVld)
       == ((data_words_q % dnb_pkg::SCR_SYNC_WORDS) == dnb_pkg::SCR_SYNC_WORDS - 1)))
  else $error("dnb_phy_tx: sync valid word not on every %0d-th data word", dnb_pkg::SCR_SYNC_WORDS);

  a_rdi_tx_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_mode && tx_valid_i && !tx_ready_o |=> !data_mode || (tx_valid_i && $stable(
      tx_data_i
  )))
  else $error("dnb_phy_tx: tx_valid_i dropped or tx_data_i changed before tx_ready_o");

  a_ready_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_ready_o |-> slot && data_mode && !map_busy)
  else $error("dnb_phy_tx: tx_ready_o outside a data-mode word slot");

  a_ready_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_ready_o && tx_valid_i && half_width_i |-> half_pend_q)
  else $error("dnb_phy_tx: half-width chunk taken before its low half was sent");

  a_ready_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_ready_o |-> last_phase)
  else $error("dnb_phy_tx: tx_ready_o before a chunk's last phase");

  a_slot_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_slot_o == (slot && data_mode && !map_busy && !half_pend_q))
  else $error("dnb_phy_tx: tx_slot_o is not the data-mode word slot of a chunk's first phase");

  a_half_pending_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    half_pend_q && slot && data_mode |-> tx_valid_i)
  else $error("dnb_phy_tx: part-sent chunk withdrawn by the adapter");

  a_word_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fe_tx_word_valid_o == $past(
      slot && rst_ni
  ))
  else $error("dnb_phy_tx: fe_tx_word_valid_o is not the previous slot");

  a_valid_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot && data_mode |=> framing_ok)
  else $error("dnb_phy_tx: data-mode valid lane neither all ones nor all zeros on every module");

  for (genvar m = 0; m < M; m++) begin : g_share_sel
    a_share_sel_onehot0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(share_sel_q[m]))
    else $error("dnb_phy_tx: share select of module %0d not one-hot or zero", m);

    a_share_sel_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) data_mode && $past(
        data_mode
    ) && (m <= int'(link_modules_i)) |-> $onehot(
        share_sel_q[m]
    ))
    else $error("dnb_phy_tx: share select of link module %0d not one-hot in data mode", m);
  end

  a_width_quasi_static :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $changed(
      half_width_i
  ) |-> !data_mode)
  else $error("dnb_phy_tx: the width changed in data mode");
endmodule
