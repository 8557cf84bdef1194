// dnb_phy_rx_pack: narrow-mode byte packing between the deskew FIFO heads and the receive
// datapath and pattern compare (logical PHY section, mixed lane word widths).
//
// Function: in narrow mode (narrow_i, log2 of this die's word width over the partner's: 16-bit
//   words here and 8-bit words there, or 32 against 16 or 8) while the deskew is aligned,
//   every lock-step read holds W/8 of the partner's bytes per lane, each a data byte or not by
//   its valid byte's flag (set on every module the link uses). The data bytes are packed in
//   order (first byte first), W/8 to a word, across idle bytes; a sync
//   byte (valid byte SCR_SYNC_BYTE on module 0) always ends a word, a half one included, so a lost
//   data byte costs at most one scrambler resynchronization period. At most one word per read:
//   a read that would end two drops the bytes of the second (it is out of step already).
//   32-bit words: each output byte takes a held byte or one of the read's four bytes (5:1),
//   by selects computed once for all lanes from the read's byte flags. A word is a
//   data word; its valid word is the sync valid word or all ones. lfsr_reset_i and leaving
//   the aligned state empty the half word. Outside
//   narrow mode, and in narrow mode before alignment, the FIFO heads pass through unchanged.
// Latency: packed words one cycle after the read that completes them (register); pass-through
//   combinational. The output select is a register (narrow and aligned a cycle before).
// Handshakes: none; rd_o marks a word, there is no backpressure.
// Reset: synchronous for control (half-word flag, output strobe); word registers have enables.
module dnb_phy_rx_pack #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           M   = CFG.NUM_MODULES,
    localparam int unsigned           PL  = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned           W   = CFG.LANE_WORD_BITS,
    localparam int unsigned           WB  = W / 8
) (
    // Clock and reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Control: narrow mode (LTSM: log2 of the word width ratio, 0 when not narrow), deskew
    // aligned, scrambler reseed (LINKINIT)
    input  logic [  1:0]                narrow_i,
    input  logic [M-1:0]                mod_act_i,
    input  logic                        aligned_i,
    input  logic                        lfsr_reset_i,
    // Deskew FIFO heads and read strobes
    input  logic [M-1:0]                rd_i,
    input  logic [M-1:0][PL-1:0][W-1:0] lane_i,
    input  logic [M-1:0][ W-1:0]        vld_i,
    input  logic [M-1:0]                data_i,
    input  logic [M-1:0][WB-1:0]        bdata_i,
    // Words to the receive datapath and the pattern compare
    output logic [M-1:0]                rd_o,
    output logic [M-1:0][PL-1:0][W-1:0] lane_o,
    output logic [M-1:0][ W-1:0]        vld_o,
    output logic [M-1:0]                data_o
);

  if (!(WB inside {1, 2, 4})) begin : g_chk_w
    $error("dnb_phy_rx_pack: LANE_WORD_BITS must be 8, 16 or 32");
  end

  if (WB == 2) begin : g_pack
    localparam logic [W-1:0] SyncVld = W'(dnb_pkg::vld_sync_word(W));

    logic                        pk_on;  // narrow and aligned: reads go to the packer
    logic                        on_q;  // outputs from the pack register
    logic                        take;  // a read is packed in this cycle
    logic                        byte0_data;  // first byte is a data byte on every module
    logic                        byte1_data;  // second byte
    logic                        byte0_sync;  // first byte is a data byte with the sync byte
    logic                        byte1_sync;
    logic                        half_q;  // one data byte is held
    logic                        byte0_ends;  // the first byte ends a word
    logic                        held_after0;  // a byte is held after the first byte
    logic                        byte1_ends;  // the second byte ends a word
    logic                        held_after1;  // a byte is held after the second byte
    logic                        emit;
    logic                        emit_q;
    logic                        sync_q;
    logic [M-1:0][PL-1:0][  7:0] hold_q;
    logic [M-1:0][PL-1:0][W-1:0] word_q;

    assign pk_on = (narrow_i != '0) && aligned_i;
    assign take  = pk_on && rd_i[0];
    always_comb begin
      byte0_data = 1'b1;
      byte1_data = 1'b1;
      for (int unsigned m = 0; m < M; m++) begin
        byte0_data = byte0_data && (bdata_i[m][0] || !mod_act_i[m]);
        byte1_data = byte1_data && (bdata_i[m][1] || !mod_act_i[m]);
      end
    end
    assign byte0_sync = byte0_data && (vld_i[0][7:0] == dnb_pkg::SCR_SYNC_BYTE);
    assign byte1_sync = byte1_data && (vld_i[0][15:8] == dnb_pkg::SCR_SYNC_BYTE);
    // The bytes in order: a data byte completes a held one or is held, unless it is a sync
    // byte, which ends the word by itself.
    assign byte0_ends = byte0_data && (half_q || byte0_sync);
    assign held_after0 = byte0_data ? (!half_q && !byte0_sync) : half_q;
    assign byte1_ends = byte1_data && (held_after0 || byte1_sync);
    assign held_after1 = byte1_data ? (!held_after0 && !byte1_sync) : held_after0;
    assign emit = take && (byte0_ends || byte1_ends);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !pk_on || lfsr_reset_i) begin
        half_q <= 1'b0;
      end else if (take) begin
        half_q <= !(byte0_ends && byte1_ends) && held_after1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        on_q   <= 1'b0;
        emit_q <= 1'b0;
        sync_q <= 1'b0;
      end else begin
        on_q <= pk_on;
        emit_q <= emit;
        sync_q <= take && ((byte0_ends && (byte0_sync || (byte1_ends && byte1_sync)))
                           || (!byte0_ends && byte1_ends && byte1_sync));
      end
    end

    // Per lane: a word ended by the first byte is {b0, held or b0}; by the second {b1, held,
    // b0 (held by this read) or b1}; the held byte for later is the read's last data byte.
    for (genvar m = 0; m < M; m++) begin : g_m
      for (genvar k = 0; k < PL; k++) begin : g_k
        logic [7:0] b0;
        logic [7:0] b1;
        assign b0 = lane_i[m][k][7:0];
        assign b1 = lane_i[m][k][15:8];
        always_ff @(posedge clk_i) begin
          if (take && (byte0_data || byte1_data)) begin
            hold_q[m][k] <= byte1_data ? b1 : b0;
          end
        end
        always_ff @(posedge clk_i) begin
          if (emit) begin
            if (byte0_ends) begin
              word_q[m][k] <= {b0, half_q ? hold_q[m][k] : b0};
            end else if (held_after0) begin
              word_q[m][k] <= {b1, (byte0_data && !half_q) ? b0 : hold_q[m][k]};
            end else begin
              word_q[m][k] <= {b1, b1};
            end
          end
        end
      end
    end

    // Packed words while on_q; raw heads otherwise, except in the cycle the packer starts (its
    // first read is packed, not passed on).
    always_comb begin
      if (on_q) begin
        rd_o   = {M{emit_q}};
        lane_o = word_q;
        vld_o  = {M{sync_q ? SyncVld : '1}};
        data_o = '1;
      end else begin
        rd_o   = pk_on ? '0 : rd_i;
        lane_o = lane_i;
        vld_o  = vld_i;
        data_o = data_i;
      end
    end
  end else if (WB == 4) begin : g_pack4
    localparam logic [W-1:0] SyncVld = W'(dnb_pkg::vld_sync_word(W));
    localparam int unsigned SrcBits = 3;  // byte source: 0 .. 3 a read byte, 4 a held byte
    localparam logic [SrcBits-1:0] SrcHold = 3'd4;

    logic                                    pk_on;  // narrow and aligned: reads go to the packer
    logic                                    on_q;  // outputs from the pack register
    logic                                    take;  // a read is packed in this cycle
    logic [WB-1:0]                           bdata;  // byte is a data byte on every module
    logic [WB-1:0]                           bsync;  // byte is a data byte with the sync byte
    logic [   1:0]                           held_q;  // data bytes held for the next word
    logic [   1:0]                           held_next;
    logic                                    emit;
    logic                                    emit_sync;
    logic                                    emit_q;
    logic                                    sync_q;
    logic [WB-1:0][SrcBits-1:0]              out_src;  // per output byte: its source
    logic [WB-1:0][SrcBits-1:0]              hold_src;  // per held byte: its source
    logic [ M-1:0][     PL-1:0][WB-1:0][7:0] hold_q;
    logic [ M-1:0][     PL-1:0][ W-1:0]      word_q;

    assign pk_on = (narrow_i != '0) && aligned_i;
    assign take  = pk_on && rd_i[0];

    for (genvar b = 0; b < WB; b++) begin : g_flag
      always_comb begin
        bdata[b] = 1'b1;
        for (int unsigned m = 0; m < M; m++) begin
          bdata[b] = bdata[b] && (bdata_i[m][b] || !mod_act_i[m]);
        end
      end
      assign bsync[b] = bdata[b] && (vld_i[0][8*b+:8] == dnb_pkg::SCR_SYNC_BYTE);
    end

    // The read's data bytes in order: each fills the next free byte of the word being built;
    // a full word or a sync byte ends it. After the word the read ends, later data bytes are
    // held for the next one, unless they end a second word (dropped).
    always_comb begin
      logic [2:0] n;
      logic [2:0] nh;
      logic       done;
      n         = {1'b0, held_q};
      nh        = '0;
      done      = 1'b0;
      emit_sync = 1'b0;
      for (int unsigned s = 0; s < WB; s++) begin
        out_src[s]  = SrcHold;
        hold_src[s] = SrcHold;
      end
      for (int unsigned b = 0; b < WB; b++) begin
        if (bdata[b]) begin
          if (!done) begin
            out_src[n[1:0]]  = SrcBits'(b);
            hold_src[n[1:0]] = SrcBits'(b);
            n                = n + 3'd1;
            if ((n == 3'(WB)) || bsync[b]) begin
              done      = 1'b1;
              emit_sync = bsync[b];
            end
          end else begin
            hold_src[nh[1:0]] = SrcBits'(b);
            nh                = nh + 3'd1;
            if ((nh == 3'(WB)) || bsync[b]) begin
              nh        = '0;
              emit_sync = emit_sync || bsync[b];
            end
          end
        end
      end
      emit      = take && done;
      held_next = done ? nh[1:0] : n[1:0];
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !pk_on || lfsr_reset_i) begin
        held_q <= '0;
      end else if (take) begin
        held_q <= held_next;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        on_q   <= 1'b0;
        emit_q <= 1'b0;
        sync_q <= 1'b0;
      end else begin
        on_q   <= pk_on;
        emit_q <= emit;
        sync_q <= emit && emit_sync;
      end
    end

    // Per lane: the output word and the held bytes from the selects (a held byte, or byte
    // 0 .. 3 of the read).
    for (genvar m = 0; m < M; m++) begin : g_m
      for (genvar k = 0; k < PL; k++) begin : g_k
        logic [WB-1:0][7:0] out_b;
        logic [WB-1:0][7:0] hold_b;
        for (genvar s = 0; s < WB; s++) begin : g_s
          always_comb begin
            out_b[s]  = hold_q[m][k][s];
            hold_b[s] = hold_q[m][k][s];
            for (int unsigned b = 0; b < WB; b++) begin
              if (out_src[s] == SrcBits'(b)) out_b[s] = lane_i[m][k][8*b+:8];
              if (hold_src[s] == SrcBits'(b)) hold_b[s] = lane_i[m][k][8*b+:8];
            end
          end
        end
        always_ff @(posedge clk_i) begin
          if (take) begin
            hold_q[m][k] <= hold_b;
          end
        end
        always_ff @(posedge clk_i) begin
          if (emit) begin
            word_q[m][k] <= out_b;
          end
        end
      end
    end

    // Packed words while on_q; raw heads otherwise, except in the cycle the packer starts (its
    // first read is packed, not passed on).
    always_comb begin
      if (on_q) begin
        rd_o   = {M{emit_q}};
        lane_o = word_q;
        vld_o  = {M{sync_q ? SyncVld : '1}};
        data_o = '1;
      end else begin
        rd_o   = pk_on ? '0 : rd_i;
        lane_o = lane_i;
        vld_o  = vld_i;
        data_o = data_i;
      end
    end
  end else begin : g_pass
    // 8-bit lane words: no partner has narrower ones.
    logic unused_pass;
    assign unused_pass = ^{clk_i, rst_ni, narrow_i, mod_act_i, aligned_i, lfsr_reset_i, bdata_i};
    assign rd_o        = rd_i;
    assign lane_o      = lane_i;
    assign vld_o       = vld_i;
    assign data_o      = data_i;
  end

endmodule
