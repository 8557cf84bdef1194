// dnb_tx_gearbox: transmit flits onto RDI chunks.
//
// Function: when the flit size equals RDI_BYTES (256-byte layout at a 256-byte chunk) the flit
//   is the chunk (bypass: rdi.tx_* are in.* directly). Otherwise flits are written back to back
//   on 4-byte granules into an accumulator of RDI_BYTES + flit + min(RDI_BYTES, flit), and a
//   chunk is sent whenever it holds a whole one. A partly filled chunk is closed with a PDS
//   granule and zeros when no flit follows, and also at once when the chunk stream is inside
//   a flit (the previous chunk ended in the middle of a flit), so that the chunk stream never
//   has a gap inside a flit. Before a replay-start CTRL flit the current chunk is closed and
//   one RDI transfer slot (a cycle with rdi.tx_slot high) passes without a chunk, so the
//   receiver finds the flit alignment again.
// Latency: bypass, combinational; otherwise a flit accepted in cycle t is in a chunk offered
//   from cycle t+1.
// Handshakes: in is valid/ready; in.ready comes from the registered fill only (and rdi.tx_ready
//   in bypass). rdi.tx_valid holds with stable data until rdi.tx_ready.
// Reset: synchronous; flush_i (level: link reset, retrain, low power) also empties the
//   accumulator, drops rdi.tx_valid, and holds the input or, with resync_i, throws it away
//   until the replay-start flit that follows the flush.
module dnb_tx_gearbox #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset
    input logic                 clk_i,
    input logic                 rst_ni,
    // Empty the accumulator and send nothing (level); resync_i (sampled during flush_i): throw
    // away the input during the flush and after it until a replay-start CTRL flit, else hold it
    input logic                 flush_i,
    input logic                 resync_i,
    // Format in force
    input dnb_pkg::fmt_e        fmt_i,
    // Flits from the retry transmitter
          dnb_flit_if.dst       in,
    // RDI transmit chunks
          dnb_rdi_if.adapter_tx rdi
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned GB = GRANULE_BITS;
  localparam int unsigned RB = rdi_bytes(CFG);
  localparam int unsigned FMAX = flit_max_bytes(CFG);
  localparam int unsigned FLIT_BITS = 8 * FMAX;
  localparam int unsigned RDI_BITS = 8 * RB;
  localparam bit BYPASS_OK = (FMAX == RB);
  // Largest flit through the accumulator: a flit of RDI_BYTES takes the bypass.
  localparam int unsigned RING_FLIT = BYPASS_OK ? FLIT68_BYTES : FMAX;
  localparam int unsigned RG = RB / 4;
  localparam int unsigned FG_MAX = RING_FLIT / 4;
  localparam int unsigned FG68 = FLIT68_BYTES / 4;
  // Accumulator granules: a chunk and a flit, and one more of the smaller of the two. With
  // flits larger than a chunk (RF-control) the PHY drains the accumulator: a flit is taken at
  // a fill of at most 2 chunks, so the fill never falls below one chunk while flits wait and
  // no transfer slot passes empty. With flits smaller than a chunk (68 bytes on a 256-byte
  // chunk) the flits fill it: a flit is taken at a fill of up to a chunk and a flit less one
  // granule, so one flit per cycle is taken while the chunks leave.
  localparam int unsigned WG = RG + FG_MAX + ((RG < FG_MAX) ? RG : FG_MAX);
  localparam int unsigned CG = WG + 1;  // write window: one granule for a PDS past the end
  localparam int unsigned FW = $clog2(CG + 1) + 1;
  localparam int unsigned H68_BITS = 8 * H68_BYTES;
  localparam int unsigned H256_BITS = 8 * H256_BYTES;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  if ((RB % 4) != 0) begin : g_chk_rdi
    $error("dnb_tx_gearbox: RDI_BYTES must be a multiple of 4");
  end

  // ---------------------------------------------------------------------------------------
  // Flit decode: size, replay-start CTRL flit
  // ---------------------------------------------------------------------------------------
  // The format, registered twice (dnb_replica_reg): one copy for the control logic (chunk
  // valid and ready, fill, replay-start hold), one for the flit-wide selects (the bypass
  // multiplexer onto rdi.tx_data and the flit's granule mask), so that rdi.tx_valid and
  // in.ready never wait for the buffering of a select of the whole chunk. The format changes
  // only while the link is outside ACTIVE, where flush_i holds the gearbox, so the copies'
  // cycle of lag is never seen by a flit.
  localparam int unsigned CpCtl = 0;
  localparam int unsigned CpDp = 1;

  logic [   1:0][$bits(fmt_e)-1:0] fmt_q;  // per copy
  logic                            lay256;
  logic                            lay256_dp;
  logic                            bypass;
  logic [FW-1:0]                   fg;
  logic [FW-1:0]                   fg_dp;
  logic                            is_rs;
  logic                            hold_rs;
  logic                            gap_q;

  dnb_replica_reg #(
      .WIDTH    ($bits(fmt_e)),
      .COPIES   (2),
      .RESET_VAL(FMT_RAW)
  ) u_fmt_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (fmt_i),
      .q_o   (fmt_q)
  );

  assign lay256    = fmt256_supported(CFG) && (fmt_q[CpCtl] != FMT_68);
  assign lay256_dp = fmt256_supported(CFG) && (fmt_q[CpDp] != FMT_68);
  assign bypass    = BYPASS_OK && lay256;
  assign fg        = lay256 ? FW'(FG_MAX) : FW'(FG68);
  assign fg_dp     = lay256_dp ? FW'(FG_MAX) : FW'(FG68);

  // Replay start of a CTRL flit's slot 0, at the slot base of the layout in force.
  ctrl_slot_t cslot68;
  assign cslot68 = ctrl_slot_t'(in.flit[H68_BITS+:SLOT_BITS]);

  if (FLIT_BITS >= H256_BITS + SLOT_BITS) begin : g_rs256
    ctrl_slot_t cslot256;
    assign cslot256 = ctrl_slot_t'(in.flit[H256_BITS+:SLOT_BITS]);
    assign is_rs = (flit_kind(
        in.flit[H68_BITS-1:0]
    ) == FK_CTRL) && (lay256 ? cslot256.replay_start : cslot68.replay_start);
  end else begin : g_rs68
    assign is_rs = (flit_kind(in.flit[H68_BITS-1:0]) == FK_CTRL) && cslot68.replay_start;
  end

  // A replay-start flit waits until the chunk is closed and one transfer slot went empty.
  assign hold_rs = in.valid && is_rs && !gap_q && !flush_i;

  // Resynchronization after a retrain or low-power period with the link kept (resync_i):
  // flits that were in the retry transmitter's pipeline are thrown away, and so is everything
  // up to the replay-start flit that follows the retrain. A DATA flit sent ahead of it would be
  // counted by the receiver's implicit 68B numbering against a ring of chunks that was emptied,
  // so the first flit of a new ACTIVE period must be the replay start (the replay resends every
  // unacknowledged flit). In Raw only an L1 exit keeps the link: the PM drain left only CTRL
  // and IDLE flits, and the lone replay start must go first. With the transmit path in reset
  // (resync_i low) the input is held instead.
  logic resync_q;
  logic discard;

  assign discard = flush_i ? resync_i : (resync_q && in.valid && !is_rs);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resync_q <= 1'b0;
    end else if (flush_i) begin
      resync_q <= resync_i;
    end else if (in.valid && is_rs && in.ready) begin
      resync_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------------------
  logic [WG-1:0][GB-1:0] acc_q;
  logic [FW-1:0]         fill_q;
  logic                  mid_q;  // the accumulator starts with the tail of a sent flit's head
  logic                  ring_valid;
  logic                  emit;
  logic                  accept;
  logic                  ring_ready;
  logic [FW-1:0]         rem;
  logic [FW-1:0]         end1;
  logic                  mid;
  logic                  close;
  logic [FW-1:0]         pds_pos;
  logic [CG-1:0][GB-1:0] flit_pad;
  logic [CG-1:0][GB-1:0] flit_sh;
  logic [CG-1:0][GB-1:0] comb;
  logic [WG-1:0][GB-1:0] acc_d;
  logic [FW-1:0]         fill_d;

  assign ring_valid = !bypass && !flush_i && (fill_q >= FW'(RG));
  assign emit       = ring_valid && rdi.tx_ready;
  assign ring_ready = !bypass && !flush_i && !hold_rs && (fill_q + fg <= FW'(WG));
  assign accept     = in.valid && ring_ready && !discard;
  assign rem        = emit ? fill_q - FW'(RG) : fill_q;
  assign mid        = emit ? (rem != '0) : mid_q;
  assign end1       = rem + (accept ? fg : '0);
  assign close      = (end1 != '0) && (end1 < FW'(RG)) && (!accept || mid);
  assign pds_pos    = fill_q + (accept ? fg : '0);

  always_comb begin
    flit_pad = '0;
    for (int unsigned g = 0; g < FG_MAX; g++) begin
      if (FW'(g) < fg_dp) begin
        flit_pad[g] = in.flit[GB*g+:GB];
      end
    end
  end

  // The flit lands at the fill position (before this cycle's chunk leaves). A flit is taken
  // only while the fill leaves room for it, so the shift is over the fills up to WG minus the
  // smallest ring flit (SW bits, fewer shifter stages than the fill register's width);
  // flit_sh is used only when a flit is taken. The shifted flit is zero outside its own
  // granules and the PDS position lies past the flit, so the kept granules, the flit and the
  // PDS never overlap and are merged by an OR of three masked terms, not a priority mux.
  localparam int unsigned SW = $clog2(WG - FG68 + 1);

  logic [SW-1:0] land;
  assign land    = SW'(fill_q);
  assign flit_sh = flit_pad << (land * GB);

  always_comb begin
    for (int unsigned g = 0; g < CG; g++) begin
      comb[g] = '0;
      if ((g < WG) && (FW'(g) < fill_q)) begin
        comb[g] = acc_q[g<WG?g : 0];
      end
      if (accept) begin
        comb[g] = comb[g] | flit_sh[g];
      end
      if (close && (FW'(g) == pds_pos)) begin
        comb[g] = comb[g] | PDS_GRANULE;
      end
    end
  end

  // The chunk sent this cycle leaves from the front.
  always_comb begin
    for (int unsigned g = 0; g < WG; g++) begin
      if (emit) begin
        acc_d[g] = (g + RG < CG) ? comb[(g+RG<CG)?g+RG : 0] : '0;
      end else begin
        acc_d[g] = comb[g];
      end
    end
  end

  assign fill_d = close ? FW'(RG) : end1;

  // Datapath register with a load enable (a gated clock in synthesis).
  dnb_tech_reg_en #(
      .WIDTH(WG * GB)
  ) u_acc_reg (
      .clk_i(clk_i),
      .en_i (emit || accept || close),
      .d_i  (acc_d),
      .q_o  (acc_q)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      fill_q <= '0;
      mid_q  <= 1'b0;
    end else begin
      fill_q <= fill_d;
      mid_q  <= close ? 1'b0 : mid;
    end
  end

  // One transfer slot without a chunk before a replay-start flit.
  logic slot_empty;
  assign slot_empty = rdi.tx_slot && !rdi.tx_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      gap_q <= 1'b0;
    end else if (in.valid && in.ready && is_rs) begin
      gap_q <= 1'b0;
    end else if (hold_rs && slot_empty && (bypass || (fill_q == '0))) begin
      gap_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  logic [RDI_BITS-1:0] ring_chunk;

  always_comb begin
    for (int unsigned g = 0; g < RG; g++) begin
      ring_chunk[GB*g+:GB] = acc_q[g];
    end
  end

  if (BYPASS_OK) begin : g_bypass
    assign rdi.tx_valid = bypass ? (in.valid && !hold_rs && !flush_i && !discard) : ring_valid;
    assign rdi.tx_data  = lay256_dp ? RDI_BITS'(in.flit) : ring_chunk;
    assign in.ready     = discard || (bypass ? (rdi.tx_ready && !hold_rs && !flush_i) : ring_ready);
  end else begin : g_ring
    assign rdi.tx_valid = ring_valid;
    assign rdi.tx_data  = ring_chunk;
    assign in.ready     = discard || ring_ready;
  end

endmodule
