// dnb_rx_gearbox: receive RDI chunks into flits.
//
// Function: when the flit size equals RDI_BYTES each chunk is one flit (bypass, combinational).
//   Otherwise flits are cut from consecutive chunks on 4-byte granules: on a PDS the rest of
//   that chunk is dropped and the next flit starts at the next chunk. A PDS is PDS_GRANULE
//   followed by zero granules to the chunk's end; a flit position whose first granule has kind
//   PDS but is not exactly that, or (CRC formats) is PDS_GRANULE with one kind bit cleared and
//   zero padding, is a framing error: dropped like a PDS, the next flit is marked bad (formats
//   section, flits on the raw boundary). The first chunk
//   after a missed transfer slot (no rx_valid for longer than the chunk period of the trained
//   rate and width) starts a new flit; a flit cut short by it is dropped and, once a flit has
//   been taken since the flush, the next flit is marked bad (also after a framing error).
//   Flits larger than a chunk (68 bytes on 16-byte chunks) are collected in an accumulator of
//   one flit plus one chunk, at most one flit per chunk. Flits smaller than a chunk (68 bytes on
//   256-byte chunks) are cut from a queue of CHUNKS chunks through a two-chunk window, one flit
//   per cycle; a PDS that follows a flit in the same chunk is taken in the same cycle.
// Latency: bypass 0 cycles; accumulator: the flit is offered the cycle after its last chunk;
//   chunk queue: the cycle after the chunk holding its end was received, or later under load.
// Handshakes: no backpressure on either side (out.ready is ignored, receive users never stall).
// Reset: synchronous; flush_i (level, link reset) empties the accumulator or queue.
module dnb_rx_gearbox #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter int unsigned CHUNKS = 4
) (
    // Clock and reset
    input logic                 clk_i,
    input logic                 rst_ni,
    // Link reset: empty the accumulator or queue
    input logic                 flush_i,
    // Format in force
    input dnb_pkg::fmt_e        fmt_i,
    // RDI receive chunks, rate and width
          dnb_rdi_if.adapter_rx rdi,
    // Flits to the CRC checker and the unpacker
          dnb_flit_if.src       out
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned GB = GRANULE_BITS;
  localparam int unsigned RB = rdi_bytes(CFG);
  localparam int unsigned FMAX = flit_max_bytes(CFG);
  localparam int unsigned FLIT_BITS = 8 * FMAX;
  localparam int unsigned RDI_BITS = 8 * RB;
  localparam bit BYPASS_OK = (FMAX == RB);
  localparam int unsigned RING_FLIT = BYPASS_OK ? FLIT68_BYTES : FMAX;
  localparam int unsigned RG = RB / 4;
  localparam int unsigned FG_MAX = RING_FLIT / 4;
  localparam int unsigned FG68 = FLIT68_BYTES / 4;
  localparam bit SMALL_FLITS = (FG_MAX <= RG);  // ring flits fit a chunk: chunk queue
  // First granules of a PDS with one kind bit cleared: no flit of a CRC format starts so.
  localparam logic [GB-1:0] PDS_NEAR_DATA = GB'(FK_DATA);
  localparam logic [GB-1:0] PDS_NEAR_CTRL = GB'(FK_CTRL);

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  // The chunk queue handles one flit size (68 bytes); the accumulator any size above a chunk.
  if (SMALL_FLITS && (FG68 != FG_MAX || fmt256_supported(CFG) && !BYPASS_OK)) begin : g_chk_mix
    $error("dnb_rx_gearbox: 256-byte flits on chunks between 68 and 256 bytes unsupported");
  end
  if (!SMALL_FLITS && (FG68 <= RG)) begin : g_chk_acc
    $error("dnb_rx_gearbox: 68-byte flits must be larger than a chunk or fit the chunk queue");
  end
  if (CHUNKS < 3) begin : g_chk_chunks
    $error("dnb_rx_gearbox: CHUNKS must be at least 3");
  end

  // The format, registered twice (dnb_replica_reg): one copy for the control logic (framing,
  // flit size, valid, the flit's format field to the CRC check and the unpacker), one for the
  // flit-wide bypass select onto out.flit, so that no single net fans out to both. The format
  // changes only while the link is outside ACTIVE, where flush_i holds the gearbox empty, so
  // the copies' cycle of lag is never seen by a flit.
  // (Without the bypass: one copy.)
  localparam int unsigned CpCtl = 0;
  localparam int unsigned CpDp = 1;
  localparam int unsigned Copies = BYPASS_OK ? 2 : 1;

  logic [Copies-1:0][$bits(fmt_e)-1:0] fmt_q;  // per copy
  logic                                lay256;
  logic                                bypass;
  logic                                crc_fmt;

  dnb_replica_reg #(
      .WIDTH    ($bits(fmt_e)),
      .COPIES   (Copies),
      .RESET_VAL(FMT_RAW)
  ) u_fmt_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (fmt_i),
      .q_o   (fmt_q)
  );

  assign lay256  = fmt256_supported(CFG) && (fmt_q[CpCtl] != FMT_68);
  assign bypass  = BYPASS_OK && lay256;
  assign crc_fmt = (fmt_q[CpCtl] != FMT_RAW);

  // Framing decision for the first granule of a flit position, from its classification
  // (kind PDS, exactly PDS_GRANULE, a PDS with one kind bit cleared) and whether every later
  // granule of its chunk is zero: pds (drop the rest of the chunk) and err (not an exact PDS).
  function automatic logic [1:0] frame_decide(logic kind_pds, logic is_pds, logic is_near,
                                              logic rest_zero, logic crc);
    logic near;
    logic exact;
    near  = crc && rest_zero && is_near;
    exact = is_pds && rest_zero;
    return {(kind_pds || near) && !exact, kind_pds || near};
  endfunction

  function automatic logic granule_near(logic [GB-1:0] g);
    return (g == PDS_NEAR_DATA) || (g == PDS_NEAR_CTRL);
  endfunction


  // ---------------------------------------------------------------------------------------
  // Missed transfer slot: the first chunk after it starts a flit
  // ---------------------------------------------------------------------------------------
  logic [4:0] idle_q;
  logic [4:0] period;
  logic       fresh;

  always_comb begin
    period = 5'd1 << (2'(CFG.MAX_RATE) - rdi.rate);
    if (rdi.half_width) begin
      period = period << 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      idle_q <= 5'h1F;
    end else if (rdi.rx_valid) begin
      idle_q <= '0;
    end else if (idle_q != 5'h1F) begin
      idle_q <= idle_q + 5'd1;
    end
  end

  assign fresh = (idle_q >= period);

  logic                 ring_valid;
  logic [FLIT_BITS-1:0] ring_flit;
  logic                 ring_take;  // a whole flit is taken (presented now or next cycle)
  logic                 ring_cut;  // a partly received flit was dropped
  logic                 frame_err;  // a flit position failed the framing rules
  logic                 overrun;  // a chunk arrived with no room (asserted never to happen)

  if (!SMALL_FLITS) begin : g_acc
    // -------------------------------------------------------------------------------------
    // Accumulator: flits larger than a chunk
    // -------------------------------------------------------------------------------------
    // A ring of NR rows of one chunk each. Chunks arrive whole, so every chunk is written to
    // one whole row at the write row (a row decode, no shifter); the read position is a row
    // and the granule phase_q within it, and the flit is read through a rotator by the read
    // row (WR rows, the most a flit spans) and a shifter by the phase (fewer than RG
    // granules). A taken flit or a PDS only moves the read position. fill_q counts the
    // granules from the read position to the write row. The ring holds every chunk that
    // the fill admits (rest + RG <= AG, the overrun bound) at any phase.
    localparam int unsigned AG = FG_MAX + RG;
    localparam int unsigned AW = $clog2(AG + 1) + 1;
    localparam int unsigned PW = (RG > 1) ? $clog2(RG) + 1 : 2;
    localparam int unsigned NR = (AG + 2 * RG - 2) / RG;
    localparam int unsigned WR = (FG_MAX + 2 * RG - 2) / RG;
    localparam int unsigned NW = (NR > 1) ? $clog2(NR) : 1;
    localparam int unsigned RSTAGES = $clog2(NR);
    localparam int unsigned GW = (RG > 1) ? $clog2(RG) : 1;
    // Advance of the chunk phase per flit, and the whole rows a flit covers, per size.
    localparam int unsigned STEP68 = FG68 % RG;
    localparam int unsigned STEPMAX = FG_MAX % RG;
    localparam int unsigned ROWS68 = FG68 / RG;
    localparam int unsigned ROWSMAX = FG_MAX / RG;
    localparam logic [NW:0] NRC = (NW + 1)'(NR);

    logic [NR-1:0][RG*GB-1:0] ring_q;
    logic [NW-1:0]            rd_row_q;
    logic [NW-1:0]            wr_row_q;
    logic [NW-1:0]            rd_row_d;
    logic [NW-1:0]            wr_row_d;
    logic [  NW:0]            row_adv;
    logic [AW-1:0]            fill_q;
    logic [PW-1:0]            phase_q;  // granule of the read position within its row
    logic [AW-1:0]            fg;
    logic [PW-1:0]            step;
    logic [  NW:0]            rows;
    logic                     head_pds;
    logic                     take_flit;
    logic [AW-1:0]            consume;
    logic [AW-1:0]            rest;
    logic [PW-1:0]            phase_d;
    logic                     restart;

    // Ring rows: datapath registers with a load enable (a gated clock in synthesis).
    for (genvar r = 0; r < NR; r++) begin : g_row
      dnb_tech_reg_en #(
          .WIDTH(RG * GB)
      ) u_row_reg (
          .clk_i(clk_i),
          .en_i (rdi.rx_valid && (wr_row_q == NW'(r))),
          .d_i  (rdi.rx_data),
          .q_o  (ring_q[r])
      );
    end

    // The rows from the read row on, then the granules from the read phase on.
    logic [RSTAGES:0][NR-1:0][RG*GB-1:0] rrot;
    logic [WR*RG-1:0][GB-1:0]            win;
    logic [   AG-1:0][GB-1:0]            acc;  // granule g: g granules after the read position

    assign rrot[0] = ring_q;

    for (genvar s = 0; s < RSTAGES; s++) begin : g_rrot
      for (genvar r = 0; r < NR; r++) begin : g_row
        localparam int unsigned From = (r + (1 << s)) % NR;

        assign rrot[s+1][r] = rd_row_q[s] ? rrot[s][From] : rrot[s][r];
      end
    end

    assign win = rrot[RSTAGES][WR-1:0];

    // Bits of phase_q above GW are zero (phase_q < RG) and are not read.
    logic [GW-1:0] ph;
    logic [WR*RG-1:0][GB-1:0] win_sh;
    assign ph     = GW'(phase_q);
    assign win_sh = win >> (ph * GB);

    for (genvar g = 0; g < AG; g++) begin : g_acc_gr
      if (g < WR * RG) begin : g_in
        assign acc[g] = win_sh[g];
      end else begin : g_out
        assign acc[g] = '0;
      end
    end

    logic [RG-1:0] zero_after;  // granule g+1 of the head's chunk is zero, or past its end
    logic [   1:0] head_frame;

    // The head granule sits at phase_q of its chunk, and the rest of that chunk is in the
    // ring (chunks arrive whole): granules 1 .. RG-1-phase_q after the read position.
    always_comb begin
      for (int unsigned g = 0; g < RG; g++) begin
        zero_after[g] = ((g + 1) >= (RG - 32'(phase_q))) || (acc[(g+1<AG)?g+1 : 0] == '0);
      end
    end

    assign fg   = lay256 ? AW'(FG_MAX) : AW'(FG68);
    assign step = lay256 ? PW'(STEPMAX) : PW'(STEP68);
    assign rows = lay256 ? (NW + 1)'(ROWSMAX) : (NW + 1)'(ROWS68);
    logic head_kind_pds;
    logic head_is_pds;
    logic head_is_near;

    assign head_kind_pds = (flit_kind(acc[0][8*H68_BYTES-1:0]) == FK_PDS);
    assign head_is_pds = (acc[0] == PDS_GRANULE);
    assign head_is_near = granule_near(acc[0]);
    assign head_frame = frame_decide(
        head_kind_pds, head_is_pds, head_is_near, &zero_after, crc_fmt
    );
    assign head_pds = (fill_q != '0) && head_frame[0];
    assign take_flit = !head_pds && (fill_q >= fg);
    assign restart = rdi.rx_valid && fresh;

    // A flit moves the read position by its size (whole rows and a phase step, with a carry
    // into the next row), a PDS to the start of the next row.
    always_comb begin
      consume = '0;
      phase_d = phase_q;
      row_adv = '0;
      if (take_flit) begin
        consume = fg;
        phase_d = phase_q + step;
        row_adv = rows;
        if (phase_d >= PW'(RG)) begin
          phase_d = phase_d - PW'(RG);
          row_adv = rows + (NW + 1)'(1);
        end
      end else if (head_pds) begin
        consume = AW'(RG) - AW'(phase_q);
        phase_d = '0;
        row_adv = (NW + 1)'(1);
      end
      if (restart) begin
        phase_d = '0;
      end
    end

    // row_adv < NR, so one conditional subtract gives the row modulo NR.
    always_comb begin
      logic [NW:0] r;
      logic [NW:0] w;
      r = (NW + 1)'(rd_row_q) + row_adv;
      w = (NW + 1)'(wr_row_q) + (NW + 1)'(1);
      rd_row_d = (r >= NRC) ? NW'(r - NRC) : NW'(r);
      wr_row_d = rdi.rx_valid ? ((w >= NRC) ? NW'(w - NRC) : NW'(w)) : wr_row_q;
      // The first chunk after a missed transfer slot starts a flit: the read position moves
      // to the row it is written to, and everything before it is dropped.
      if (restart) begin
        rd_row_d = wr_row_q;
      end
    end

    assign rest = restart ? '0 : fill_q - consume;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i || bypass) begin
        fill_q   <= '0;
        phase_q  <= '0;
        rd_row_q <= '0;
        wr_row_q <= '0;
      end else begin
        fill_q   <= rest + (rdi.rx_valid ? AW'(RG) : '0);
        phase_q  <= phase_d;
        rd_row_q <= rd_row_d;
        wr_row_q <= wr_row_d;
      end
    end

    always_comb begin
      ring_flit = '0;
      for (int unsigned g = 0; g < FG_MAX; g++) begin
        if (AW'(g) < fg) begin
          ring_flit[GB*g+:GB] = acc[g];
        end
      end
    end

    assign ring_valid = !bypass && take_flit;
    assign ring_take  = !bypass && take_flit;
    assign ring_cut   = !bypass && restart && (fill_q != consume);
    assign frame_err  = !bypass && head_pds && head_frame[1];
    assign overrun    = !bypass && rdi.rx_valid && ((rest + AW'(RG)) > AW'(AG));
  end else begin : g_queue
    // -------------------------------------------------------------------------------------
    // Chunk queue: 68-byte flits cut from chunks of at least 68 bytes
    // -------------------------------------------------------------------------------------
    localparam int unsigned QP = $clog2(CHUNKS);
    localparam int unsigned QC = $clog2(CHUNKS + 1);
    localparam int unsigned PW = $clog2(2 * RG) + 1;

    logic [   CHUNKS-1:0][RDI_BITS-1:0] mem_q;
    // Per granule of each chunk, classified when the chunk is written so that the framing
    // decision selects flags instead of comparing granules: all zero, exactly PDS_GRANULE, a
    // PDS with one kind bit cleared.
    logic [   CHUNKS-1:0][      RG-1:0] zero_q;
    logic [   CHUNKS-1:0][      RG-1:0] pds_q;
    logic [   CHUNKS-1:0][      RG-1:0] near_q;
    logic [   CHUNKS-1:0]               fresh_q;
    logic [       QP-1:0]               wr_q;
    logic [       QP-1:0]               rd_q;
    logic [       QP-1:0]               rd_next;
    logic [       QC-1:0]               count_q;
    logic [       PW-1:0]               phase_q;  // granule of the next flit in the head chunk
    logic [     2*RG-1:0][      GB-1:0] window;
    logic                               have_head;
    logic                               have_next;
    logic                               head_pds;
    logic                               fits;
    logic                               take_flit;
    logic                               drop_cut;
    logic [       PW-1:0]               ph_after;
    logic                               pds_after;
    logic [          1:0]               pops;
    logic [       PW-1:0]               phase_d;
    logic [   FG_MAX-1:0][      GB-1:0] cut;
    logic                               out_valid_q;
    logic [FLIT_BITS-1:0]               out_flit_q;

    assign rd_next   = (rd_q == QP'(CHUNKS - 1)) ? '0 : rd_q + 1'b1;
    assign have_head = (count_q != '0);
    assign have_next = (count_q >= QC'(2));
    assign window    = {mem_q[rd_next], mem_q[rd_q]};

    // The flit starts at granule phase_q of the head chunk (phase_q < RG): one mux of RG
    // inputs per granule, selected by a register.
    for (genvar g = 0; g < FG_MAX; g++) begin : g_cut
      assign cut[g] = window[PW'(phase_q+PW'(g))];
    end
    // Padding checks from the stored zero flags of the head chunk: every granule after the
    // head (or after the granule following the flit) to the chunk's end is zero.
    logic [RG-1:0] head_mask;
    logic [RG-1:0] after_mask;
    logic [   1:0] head_frame;
    logic [   1:0] after_frame;
    logic [8*H68_BYTES-1:0] after_gr;  // kind bits of the granule after the flit

    always_comb begin
      for (int unsigned g = 0; g < RG; g++) begin
        head_mask[g]  = (g <= 32'(phase_q)) || zero_q[rd_q][g];
        after_mask[g] = (g <= 32'(phase_q) + FG_MAX) || zero_q[rd_q][g];
      end
    end

    // The granule after the flit is used only when it lies in the head chunk.
    localparam int unsigned GW = (RG > 1) ? $clog2(RG) : 1;

    logic [PW-1:0] after_idx;
    logic [GW-1:0] head_idx;
    logic [GW-1:0] after_in;

    assign after_idx = phase_q + PW'(FG_MAX);
    assign head_idx  = GW'(phase_q);
    assign after_in  = (after_idx < PW'(RG)) ? GW'(after_idx) : '0;
    assign after_gr  = window[(after_idx<PW'(2*RG))?after_idx : '0][8*H68_BYTES-1:0];
    logic head_kind_pds;
    logic after_kind_pds;

    assign head_kind_pds = (flit_kind(cut[0][8*H68_BYTES-1:0]) == FK_PDS);
    assign after_kind_pds = (flit_kind(after_gr) == FK_PDS);
    assign head_frame = frame_decide(
        head_kind_pds, pds_q[rd_q][head_idx], near_q[rd_q][head_idx], &head_mask, crc_fmt
    );
    assign after_frame = frame_decide(
        after_kind_pds, pds_q[rd_q][after_in], near_q[rd_q][after_in], &after_mask, crc_fmt
    );
    assign head_pds = have_head && head_frame[0];
    assign fits = (phase_q + PW'(FG_MAX)) <= PW'(RG);
    assign take_flit = have_head && !head_pds && (fits || (have_next && !fresh_q[rd_next]));
    assign drop_cut = have_head && !head_pds && !fits && have_next && fresh_q[rd_next];
    assign ph_after = phase_q + PW'(FG_MAX);
    // A PDS right behind the flit, in the same chunk, is taken with it.
    assign pds_after = (ph_after < PW'(RG)) && after_frame[0];

    always_comb begin
      pops    = 2'd0;
      phase_d = phase_q;
      if (take_flit) begin
        if (ph_after >= PW'(RG)) begin
          pops    = 2'd1;
          phase_d = ph_after - PW'(RG);
        end else if (pds_after) begin
          pops    = 2'd1;
          phase_d = '0;
        end else begin
          phase_d = ph_after;
        end
      end else if (head_pds || drop_cut) begin
        pops    = 2'd1;
        phase_d = '0;
      end
    end

    // Per granule of the received chunk: all zero, exactly PDS_GRANULE, a PDS with one kind
    // bit cleared.
    logic [RG-1:0] rx_zero;
    logic [RG-1:0] rx_pds;
    logic [RG-1:0] rx_near;

    for (genvar g = 0; g < RG; g++) begin : g_rx_flags
      assign rx_zero[g] = (rdi.rx_data[GB*g+:GB] == '0);
      assign rx_pds[g]  = (rdi.rx_data[GB*g+:GB] == PDS_GRANULE);
      assign rx_near[g] = granule_near(rdi.rx_data[GB*g+:GB]);
    end

    // Queue entries: datapath registers with a load enable (a gated clock in synthesis).
    for (genvar e = 0; e < CHUNKS; e++) begin : g_entry
      dnb_tech_reg_en #(
          .WIDTH(RDI_BITS + 3 * RG + 1)
      ) u_entry_reg (
          .clk_i(clk_i),
          .en_i (rdi.rx_valid && (wr_q == QP'(e))),
          .d_i  ({rdi.rx_data, rx_zero, rx_pds, rx_near, fresh}),
          .q_o  ({mem_q[e], zero_q[e], pds_q[e], near_q[e], fresh_q[e]})
      );
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i || bypass) begin
        wr_q    <= '0;
        rd_q    <= '0;
        count_q <= '0;
        phase_q <= '0;
      end else begin
        if (rdi.rx_valid) begin
          wr_q <= (wr_q == QP'(CHUNKS - 1)) ? '0 : wr_q + 1'b1;
        end
        if (pops != 2'd0) begin
          rd_q <= rd_next;
        end
        count_q <= count_q + QC'(rdi.rx_valid) - QC'(pops);
        phase_q <= phase_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        out_valid_q <= 1'b0;
      end else begin
        out_valid_q <= take_flit && !bypass;
      end
    end

    dnb_tech_reg_en #(
        .WIDTH(FLIT_BITS)
    ) u_out_reg (
        .clk_i(clk_i),
        .en_i (take_flit),
        .d_i  (FLIT_BITS'(cut)),
        .q_o  (out_flit_q)
    );

    assign ring_valid = out_valid_q;
    assign ring_take = !bypass && take_flit;
    assign ring_flit = out_flit_q;
    assign ring_cut = drop_cut;
    assign frame_err  = !bypass && ((head_pds && head_frame[1]) ||
                                    (take_flit && pds_after && after_frame[1]));
    assign overrun = !bypass && rdi.rx_valid && (count_q == QC'(CHUNKS)) && (pops == 2'd0);
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  if (BYPASS_OK) begin : g_bypass
    logic bypass_dp;

    assign bypass_dp = fmt256_supported(CFG) && (fmt_q[CpDp] != FMT_68);
    assign out.valid = bypass ? rdi.rx_valid : ring_valid;
    assign out.flit  = bypass_dp ? FLIT_BITS'(rdi.rx_data) : ring_flit;
  end else begin : g_ring
    assign out.valid = ring_valid;
    assign out.flit  = ring_flit;
  end

  // A flit cut short by a missed transfer slot is dropped here (and so would be the data of a
  // chunk that found no room, which the checker asserts never happens); the next flit is marked
  // bad so that the retry receiver enters its error state and a replay resends what was lost.
  // Until the first flit since the flush has been taken the gearbox has no flit alignment yet:
  // after a retrain or an L1 exit it may join the partner's chunk stream inside a flit, and
  // what it then cuts or finds misframed is the tail of a flit sent before this receive path
  // ran, not a flit of the stream it receives. That is dropped without a mark, so the next
  // flit (the partner's replay start, aligned by the PDS and the empty transfer slot before
  // it) is taken as good.
  logic aligned_q;  // a flit has been taken since the flush
  logic lost_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || bypass) begin
      aligned_q <= 1'b0;
    end else if (ring_take) begin
      aligned_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      lost_q <= 1'b0;
    end else if (overrun || ((ring_cut || frame_err) && (aligned_q || ring_take))) begin
      lost_q <= 1'b1;
    end else if (out.valid) begin
      lost_q <= 1'b0;
    end
  end

  assign out.fmt    = fmt_e'(fmt_q[CpCtl]);
  assign out.bad    = lost_q && !bypass;
  assign out.replay = 1'b0;

endmodule
