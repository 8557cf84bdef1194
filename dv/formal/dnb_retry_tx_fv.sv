// dnb_retry_tx_fv: formal harness of the retry buffer's no-overwrite rule in dnb_retry_tx
//   (SymbiYosys, retry_tx.sby), at RF-control with an 8-flit buffer.
//
// Function: free inputs drive the packer's flits, the partner's acks and naks, the format,
//   timers and link controls. An independent shadow, written from the adapter section
//   (retry transmit), keeps one bit per buffer entry: set when a DATA flit is written there,
//   cleared when an ack or nak inside the window (last acknowledged to newest written)
//   releases it; a link reset empties it. Proved at the buffer RAM's write port (reached
//   hierarchically): an entry is never written while it holds an unacknowledged flit; the
//   entry written is the next sequence number modulo the depth; a write happens exactly when
//   a new DATA flit is taken in a CRC format. Assumed: reset in the first cycle; the format
//   is Raw in reset, Raw or 68B after it, and changes only during a link reset.
// The same rule is written below as concurrent SVA for simulation (a_no_overwrite); it lives
//   in this harness only, not in the adapter's bound checkers.
module dnb_retry_tx_fv (
    // Clock and free inputs
    input logic                                                             clk_i,
    input logic                                                             rst_ni,
    input logic                                                             in_valid_i,
    input logic [                     15:0]                                 in_head_i,
    input logic                                                             out_ready_i,
    input logic                                                             ack_due_i,
    input logic [dnb_cfg_pkg::SEQ_BITS-1:0]                                 ack_seq_i,
    input logic                                                             nak_due_i,
    input logic                                                             rx_ack_valid_i,
    input logic [dnb_cfg_pkg::SEQ_BITS-1:0]                                 rx_ack_seq_i,
    input logic                                                             rx_nak_valid_i,
    input logic [dnb_cfg_pkg::SEQ_BITS-1:0]                                 rx_nak_seq_i,
    input logic [ dnb_pkg::NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] cred_i,
    input logic                                                             fmt_68_i,
    input logic [                     15:0]                                 replay_timeout_i,
    input logic [                      3:0]                                 replay_max_i,
    input logic                                                             link_reset_i,
    input logic                                                             link_active_i,
    input logic                                                             replay_all_i
);
  import dnb_pkg::*;

  function automatic dnb_cfg_pkg::dnb_cfg_t small_cfg();
    dnb_cfg_pkg::dnb_cfg_t c;
    c             = dnb_cfg_pkg::DNB_CFG_RFCTL;
    c.RETRY_DEPTH = 8;
    return c;
  endfunction

  localparam dnb_cfg_pkg::dnb_cfg_t Cfg = small_cfg();
  localparam int unsigned Depth = Cfg.RETRY_DEPTH;
  localparam int unsigned IdxBits = $clog2(Depth);
  localparam int unsigned SeqBits = dnb_cfg_pkg::SEQ_BITS;
  localparam int unsigned FlitBits = 8 * dnb_cfg_pkg::flit_max_bytes(Cfg);

  dnb_flit_if #(.CFG(Cfg)) in ();
  dnb_flit_if #(.CFG(Cfg)) out ();
  dnb_ack_if ack ();

  fmt_e               fmt;
  logic               init_q = 1'b1;
  logic               fmt_q;
  logic               crc_fmt;
  logic               buf_we;
  logic [IdxBits-1:0] buf_idx;
  logic               new_data;
  // Shadow: next sequence number to write, last acknowledged, entries holding a flit.
  logic [SeqBits-1:0] sh_next_q;
  logic [SeqBits-1:0] sh_ack_q;
  logic [  Depth-1:0] occ_q;
  logic [SeqBits-1:0] sh_unacked;
  logic               sh_ack_ok;
  logic               sh_nak_ok;
  logic               sh_release;
  logic [SeqBits-1:0] sh_release_to;
  logic [  Depth-1:0] released;

  assign fmt              = fmt_68_i ? FMT_68 : FMT_RAW;
  assign crc_fmt          = fmt_68_i;

  assign in.valid         = in_valid_i;
  assign in.flit          = FlitBits'(in_head_i);
  assign in.fmt           = fmt;
  assign in.bad           = 1'b0;
  assign in.replay        = 1'b0;
  assign out.ready        = out_ready_i;
  assign ack.ack_due      = ack_due_i;
  assign ack.ack_seq      = ack_seq_i;
  assign ack.nak_due      = nak_due_i;
  assign ack.rx_ack_valid = rx_ack_valid_i;
  assign ack.rx_ack_seq   = rx_ack_seq_i;
  assign ack.rx_nak_valid = rx_nak_valid_i;
  assign ack.rx_nak_seq   = rx_nak_seq_i;

  dnb_retry_tx #(
      .CFG(Cfg)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in              (in),
      .out             (out),
      .ack             (ack),
      .cred_i          (cred_i),
      .fmt_i           (fmt),
      .replay_timeout_i(replay_timeout_i),
      .replay_max_i    (replay_max_i),
      .link_reset_i    (link_reset_i),
      .link_active_i   (link_active_i),
      .replay_all_i    (replay_all_i),
      .buf_empty_o     (),
      .used_o          (),
      .escalate_o      (),
      .replay_o        (),
      .flit_tx_o       ()
  );

  // The buffer RAM's write port.
  assign buf_we   = u_dut.u_retry_buf.wr_en_i;
  assign buf_idx  = u_dut.u_retry_buf.wr_idx_i;
  assign new_data = in.valid && in.ready && crc_fmt && (flit_kind(in_head_i) == FK_DATA);

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    fmt_q  <= fmt_68_i;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    // The format (the link state manager's register): Raw in reset, changed only while the
    // link is in reset (the unit takes it through a register of its own).
    if (!rst_ni) begin
      assume (!fmt_68_i);
    end
    if (!init_q && !link_reset_i) begin
      assume (fmt_68_i == fmt_q);
    end
  end

  // Window: sequence numbers sh_ack+1 .. sh_next-1 are unacknowledged; an ack or nak a counts
  // when a - sh_ack is at most their number. A nak acknowledges its own number and wins over
  // an ack of the same cycle.
  assign sh_unacked = sh_next_q - sh_ack_q - SeqBits'(1);
  assign sh_ack_ok = crc_fmt && rx_ack_valid_i && ((rx_ack_seq_i - sh_ack_q) <= sh_unacked);
  assign sh_nak_ok = crc_fmt && rx_nak_valid_i && ((rx_nak_seq_i - sh_ack_q) <= sh_unacked);
  assign sh_release = sh_ack_ok || sh_nak_ok;
  assign sh_release_to = sh_nak_ok ? rx_nak_seq_i : rx_ack_seq_i;

  // Entry e holds sequence number s with s mod Depth = e; released now: the entries of
  // sh_ack+1 .. sh_release_to.
  for (genvar e = 0; e < Depth; e++) begin : g_release
    logic [SeqBits-1:0] from_oldest;
    assign from_oldest = SeqBits'(e) - (sh_ack_q + SeqBits'(1));
    assign released[e] = sh_release &&
        (IdxBits'(from_oldest) < IdxBits'(sh_release_to - sh_ack_q)) ||
        (sh_release && ((sh_release_to - sh_ack_q) >= SeqBits'(Depth)));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      sh_next_q <= '0;
      sh_ack_q  <= '1;
      occ_q     <= '0;
    end else begin
      if (sh_release) begin
        sh_ack_q <= sh_release_to;
      end
      if (buf_we) begin
        sh_next_q <= sh_next_q + SeqBits'(1);
      end
      for (int unsigned e = 0; e < Depth; e++) begin
        if (buf_we && (buf_idx == IdxBits'(e))) begin
          occ_q[e] <= 1'b1;
        end else if (released[e]) begin
          occ_q[e] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!init_q && rst_ni && !link_reset_i) begin
      assert (!(buf_we && occ_q[buf_idx] && !released[buf_idx]));
      assert (!buf_we || (buf_idx == sh_next_q[IdxBits-1:0]));
      assert (buf_we == new_data);
    end
  end

  // Lemmas for the induction, each proved as well: the transmitter's pointers and full flag
  // agree with the shadow, at most Depth flits are unacknowledged, and exactly the entries of
  // the window hold one.
  always_comb begin
    if (!init_q && rst_ni) begin
      assert (u_dut.next_seq_q == sh_next_q);
      assert (u_dut.ack_ptr_q == sh_ack_q);
      assert (sh_unacked <= SeqBits'(Depth));
      assert (u_dut.full_q == (sh_unacked >= SeqBits'(Depth)));
    end
  end

  for (genvar e = 0; e < Depth; e++) begin : g_occ_lemma
    logic [SeqBits-1:0] pos;
    assign pos = SeqBits'(IdxBits'(SeqBits'(e) - sh_ack_q - SeqBits'(1)));
    always_comb begin
      if (!init_q && rst_ni) begin
        assert (occ_q[e] == (pos < sh_unacked));
      end
    end
  end

`ifndef FORMAL
  a_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i)
    buf_we |-> !occ_q[buf_idx] || released[buf_idx])
  else $error("dnb_retry_tx: retry buffer entry %0d written while unacknowledged", buf_idx);
`endif

endmodule
