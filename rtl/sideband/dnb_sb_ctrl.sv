// dnb_sb_ctrl: sideband controller top: per-class message queues in the link clock domain, the
// crossings to the sideband clock and the packet engines (sideband section).
//
// Function: transmit: the three transmit queues (training, link management, register access)
//   are arbitrated with fixed priority training > link management > register access, one
//   message per grant (a grant refused by a full crossing is kept until taken), into a
//   dnb_async_fifo (depth 4) to sbclk, where dnb_sb_tx_engine sends the packet. Receive:
//   dnb_sb_rx_engine checks each packet; good messages cross back through a second
//   dnb_async_fifo (depth 4) and are sorted by class into three dnb_sync_fifo receive queues
//   of depth 4. The crossing is always read: a message for a full receive queue is not
//   written (its valid is gated by the queue's ready) and is dropped with an event
//   (ERR_SB_PACKET / CNT_SB_ERR), so no class blocks another. Bad packets are counted in
//   sbclk and the count crosses to lclk through dnb_handshake_sync; there each bad packet and
//   each drop gives its own one-cycle event, one per cycle, none merged or lost.
// Latency: transmit queue to first word about 3 sbclk cycles (crossing) plus 1; last received
//   word to the receive queue 3 sbclk cycles plus 3 to 4 lclk cycles (crossing) plus 1.
// Handshakes: every dnb_sb_msg_if is valid/ready with the message held until ready.
// Clocks and resets: clk_i/rst_ni (lclk) for the queues and csr; sb_clk_i/sb_rst_ni (sbclk)
//   for the engines and fe; both synchronized to their clocks. A reset of either, however
//   short, resets both sides (dnb_reset_handshake): the queues, engines and the three crossings
//   restart together, so no crossing keeps a word or a count from before the reset.
module dnb_sb_ctrl #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Link clock and reset
    input logic             clk_i,
    input logic             rst_ni,
    // Sideband clock and reset
    input logic             sb_clk_i,
    input logic             sb_rst_ni,
    // Transmit queues from the units (lclk)
          dnb_sb_msg_if.dst train_tx,
          dnb_sb_msg_if.dst link_tx,
          dnb_sb_msg_if.dst reg_tx,
    // Receive queues to the units (lclk)
          dnb_sb_msg_if.src train_rx,
          dnb_sb_msg_if.src link_rx,
          dnb_sb_msg_if.src reg_rx,
    // Front end sideband words (sbclk)
          dnb_fe_if.sb      fe,
    // Error and counter events (lclk)
          dnb_csr_if.sb     csr
);
  import dnb_pkg::*;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  // ---------------------------------------------------------------------------------------
  // Resets: the link side's reset alone may be shorter than a sideband clock period, too short
  // for the asynchronous FIFOs' own reset exchange to be seen across. The handshake holds
  // each side's reset until the other side has been reset as well, so both sides of every
  // crossing below restart together whichever domain was reset.
  // ---------------------------------------------------------------------------------------
  logic l_rst_n;  // link side of the controller
  logic s_rst_n;  // sideband side

  dnb_reset_handshake u_rst_xchg (
      .a_clk_i (clk_i),
      .a_rst_ni(rst_ni),
      .a_rst_no(l_rst_n),
      .b_clk_i (sb_clk_i),
      .b_rst_ni(sb_rst_ni),
      .b_rst_no(s_rst_n)
  );

  localparam int unsigned MsgBits = $bits(sb_msg_t);
  localparam int unsigned CrossDepth = 4;
  localparam int unsigned RxQueueDepth = 4;
  localparam int unsigned NumQueues = 3;
  // Bad packets between two count transfers: at most one per 2 sbclk cycles, and a transfer
  // takes about 6 sbclk plus 6 lclk cycles, so about 5 at most; 4 bits leave room (asserted).
  localparam int unsigned ErrCntBits = 4;
  // Events waiting for their lclk cycle: a transfer brings at most 15, one leaves per cycle,
  // and transfers are more than 15 lclk cycles apart.
  localparam int unsigned EvCntBits = 6;
  localparam int unsigned QTrain = 0;
  localparam int unsigned QLink = 1;
  localparam int unsigned QReg = 2;
  localparam int unsigned ErrBit = int'(ERR_SB_PACKET);
  localparam int unsigned CntBit = int'(CNT_SB_ERR);

  // Transmit side (lclk)
  logic [NumQueues-1:0] tx_req;
  logic [NumQueues-1:0] tx_prio;
  logic [NumQueues-1:0] tx_grant;
  logic tx_locked_q;  // the last cycle offered a message the FIFO refused
  logic [NumQueues-1:0] tx_lock_q;  // grant of that cycle
  sb_msg_t tx_msg;
  logic tx_cross_valid;
  logic tx_cross_ready;
  // Transmit side (sbclk)
  logic tx_eng_valid;
  logic tx_eng_ready;
  sb_msg_t tx_eng_msg;
  // Receive side (sbclk)
  logic rx_eng_valid;
  logic rx_eng_ready;
  sb_msg_t rx_eng_msg;
  logic rx_eng_err;
  // Receive side (lclk)
  logic rx_cross_valid;
  logic rx_cross_ready;
  sb_msg_t rx_cross_msg;
  logic [NumQueues-1:0] rxq_in_valid;
  logic [NumQueues-1:0] rxq_in_ready;
  logic [NumQueues-1:0] rxq_out_valid;
  logic [NumQueues-1:0] rxq_out_ready;
  sb_msg_t rxq_out_msg[NumQueues];
  logic [NumQueues-1:0] rx_sel;
  logic rx_drop;  // head of the crossing dropped: its receive queue is full
  logic rx_drop_q;
  // Queue occupancy: read by the bound checker only.
  logic [$clog2(RxQueueDepth+1)-1:0] rxq_count_unused[NumQueues];
  // Error events
  logic [ErrCntBits-1:0] err_acc_q;  // bad packets not yet offered to the crossing (sbclk)
  logic [ErrCntBits-1:0] err_acc;  // with the bad packet of this cycle
  logic [ErrCntBits-1:0] err_offer_q;  // count offered to the crossing, held until taken
  logic err_send;  // err_offer_q is offered
  logic err_send_ready;
  logic err_cnt_valid;
  logic [ErrCntBits-1:0] err_cnt;  // bad packets of one transfer (lclk)
  logic [EvCntBits-1:0] ev_pending_q;  // events not yet given (lclk)
  logic [EvCntBits-1:0] ev_total;
  logic ev_emit;
  logic err_event_q;

  // ---------------------------------------------------------------------------------------
  // Transmit arbitration: fixed priority, one whole message per grant. The crossing FIFO's
  // input must hold its message until taken, so a grant given while the FIFO is full is kept
  // (tx_lock_q) until the message goes, even if a higher class becomes valid meanwhile.
  // ---------------------------------------------------------------------------------------
  assign tx_req = {reg_tx.valid, link_tx.valid, train_tx.valid};

  always_comb begin : p_tx_prio
    tx_prio = '0;
    if (tx_req[QTrain]) begin
      tx_prio[QTrain] = 1'b1;
    end else if (tx_req[QLink]) begin
      tx_prio[QLink] = 1'b1;
    end else if (tx_req[QReg]) begin
      tx_prio[QReg] = 1'b1;
    end
  end

  assign tx_grant = tx_locked_q ? tx_lock_q : tx_prio;

  always_ff @(posedge clk_i) begin
    if (!l_rst_n) begin
      tx_locked_q <= 1'b0;
      tx_lock_q   <= '0;
    end else begin
      tx_locked_q <= tx_cross_valid && !tx_cross_ready;
      tx_lock_q   <= tx_grant;
    end
  end

  always_comb begin : p_tx_mux
    tx_msg = reg_tx.msg;
    if (tx_grant[QTrain]) begin
      tx_msg = train_tx.msg;
    end else if (tx_grant[QLink]) begin
      tx_msg = link_tx.msg;
    end
  end

  assign tx_cross_valid = |tx_req;
  assign train_tx.ready = tx_grant[QTrain] && tx_cross_ready;
  assign link_tx.ready  = tx_grant[QLink] && tx_cross_ready;
  assign reg_tx.ready   = tx_grant[QReg] && tx_cross_ready;

  dnb_async_fifo #(
      .WIDTH(MsgBits),
      .DEPTH(CrossDepth)
  ) u_tx_cross (
      .wr_clk_i  (clk_i),
      .wr_rst_ni (l_rst_n),
      .wr_valid_i(tx_cross_valid),
      .wr_ready_o(tx_cross_ready),
      .wr_data_i (tx_msg),
      .rd_clk_i  (sb_clk_i),
      .rd_rst_ni (s_rst_n),
      .rd_valid_o(tx_eng_valid),
      .rd_ready_i(tx_eng_ready),
      .rd_data_o (tx_eng_msg)
  );

  dnb_sb_tx_engine u_tx_engine (
      .clk_i        (sb_clk_i),
      .rst_ni       (s_rst_n),
      .msg_valid_i  (tx_eng_valid),
      .msg_ready_o  (tx_eng_ready),
      .msg_i        (tx_eng_msg),
      .sb_tx_word_o (fe.sb_tx_word),
      .sb_tx_valid_o(fe.sb_tx_valid)
  );

  // ---------------------------------------------------------------------------------------
  // Receive: engine, crossing, sort by class into the receive queues.
  // ---------------------------------------------------------------------------------------
  dnb_sb_rx_engine u_rx_engine (
      .clk_i        (sb_clk_i),
      .rst_ni       (s_rst_n),
      .sb_rx_word_i (fe.sb_rx_word),
      .sb_rx_valid_i(fe.sb_rx_valid),
      .msg_valid_o  (rx_eng_valid),
      .msg_ready_i  (rx_eng_ready),
      .msg_o        (rx_eng_msg),
      .err_o        (rx_eng_err)
  );

  dnb_async_fifo #(
      .WIDTH(MsgBits),
      .DEPTH(CrossDepth)
  ) u_rx_cross (
      .wr_clk_i  (sb_clk_i),
      .wr_rst_ni (s_rst_n),
      .wr_valid_i(rx_eng_valid),
      .wr_ready_o(rx_eng_ready),
      .wr_data_i (rx_eng_msg),
      .rd_clk_i  (clk_i),
      .rd_rst_ni (l_rst_n),
      .rd_valid_o(rx_cross_valid),
      .rd_ready_i(rx_cross_ready),
      .rd_data_o (rx_cross_msg)
  );

  // The engine passes only SBC_TRAIN, SBC_LINK and SBC_REG messages.
  assign rx_sel[QTrain] = (rx_cross_msg.mclass == SBC_TRAIN);
  assign rx_sel[QLink]  = (rx_cross_msg.mclass == SBC_LINK);
  assign rx_sel[QReg]   = (rx_cross_msg.mclass == SBC_REG);
  // The crossing is never stopped by one class: a message whose receive queue is full is
  // not written (the queue's handshake is kept: valid only with ready) and is dropped with
  // an event (counted as a bad packet), so the three classes never block each other. A
  // queue fills only when its unit stops reading it (the LTSM holds a head only in a
  // resting state or with the partner's messages there); the LTSM's request repeat
  // recovers a dropped training message, the link manager's and the register agent's
  // timeouts theirs.
  assign rxq_in_valid   = {NumQueues{rx_cross_valid}} & rx_sel & rxq_in_ready;
  assign rx_cross_ready = 1'b1;
  assign rx_drop        = rx_cross_valid && !(|(rx_sel & rxq_in_ready));

  for (genvar q = 0; q < NumQueues; q++) begin : g_rxq
    dnb_sync_fifo #(
        .WIDTH       (MsgBits),
        .DEPTH       (RxQueueDepth),
        .FALL_THROUGH(1'b0)
    ) u_rxq (
        .clk_i      (clk_i),
        .rst_ni     (l_rst_n),
        .flush_i    (1'b0),
        .in_valid_i (rxq_in_valid[q]),
        .in_ready_o (rxq_in_ready[q]),
        .in_data_i  (rx_cross_msg),
        .out_valid_o(rxq_out_valid[q]),
        .out_ready_i(rxq_out_ready[q]),
        .out_data_o (rxq_out_msg[q]),
        .count_o    (rxq_count_unused[q])
    );
  end

  assign train_rx.valid        = rxq_out_valid[QTrain];
  assign train_rx.msg          = rxq_out_msg[QTrain];
  assign rxq_out_ready[QTrain] = train_rx.ready;
  assign link_rx.valid         = rxq_out_valid[QLink];
  assign link_rx.msg           = rxq_out_msg[QLink];
  assign rxq_out_ready[QLink]  = link_rx.ready;
  assign reg_rx.valid          = rxq_out_valid[QReg];
  assign reg_rx.msg            = rxq_out_msg[QReg];
  assign rxq_out_ready[QReg]   = reg_rx.ready;

  // ---------------------------------------------------------------------------------------
  // Error events: bad packets can come every 2 sbclk cycles, faster than one crossing, so
  // they are counted in sbclk. While no count is offered, a count that is not zero moves to
  // the offer register, which holds it until dnb_handshake_sync takes it (its value must not
  // change while offered); bad packets meanwhile count on from zero. In lclk each bad packet
  // of a transfer and each receive queue drop becomes one event, one per cycle: events of
  // one cycle wait their turn in a counter instead of merging.
  // ---------------------------------------------------------------------------------------
  assign err_acc               = err_acc_q + ErrCntBits'(rx_eng_err);

  always_ff @(posedge sb_clk_i) begin
    if (!s_rst_n) begin
      err_send  <= 1'b0;
      err_acc_q <= '0;
    end else if (!err_send) begin
      err_send  <= (err_acc != '0);
      err_acc_q <= '0;
    end else begin
      err_send  <= !err_send_ready;
      err_acc_q <= err_acc;
    end
  end

  // Datapath: the offered count, loaded when an offer starts.
  always_ff @(posedge sb_clk_i) begin
    if (!err_send && (err_acc != '0)) begin
      err_offer_q <= err_acc;
    end
  end

  dnb_handshake_sync #(
      .WIDTH(ErrCntBits)
  ) u_err_sync (
      .src_clk_i  (sb_clk_i),
      .src_rst_ni (s_rst_n),
      .src_valid_i(err_send),
      .src_ready_o(err_send_ready),
      .src_data_i (err_offer_q),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (l_rst_n),
      .dst_valid_o(err_cnt_valid),
      .dst_ready_i(1'b1),
      .dst_data_o (err_cnt)
  );

  always_ff @(posedge clk_i) begin
    if (!l_rst_n) begin
      rx_drop_q <= 1'b0;
    end else begin
      rx_drop_q <= rx_drop;
    end
  end

  assign ev_total = ev_pending_q + (err_cnt_valid ? EvCntBits'(err_cnt) : '0)
                    + EvCntBits'(rx_drop_q);
  assign ev_emit = (ev_total != '0);

  always_ff @(posedge clk_i) begin
    if (!l_rst_n) begin
      ev_pending_q <= '0;
      err_event_q  <= 1'b0;
    end else begin
      ev_pending_q <= ev_total - EvCntBits'(ev_emit);
      err_event_q  <= ev_emit;
    end
  end

  always_comb begin : p_csr_events
    csr.sb_err         = '0;
    csr.sb_cnt         = '0;
    csr.sb_err[ErrBit] = err_event_q;
    csr.sb_cnt[CntBit] = err_event_q;
  end

endmodule
