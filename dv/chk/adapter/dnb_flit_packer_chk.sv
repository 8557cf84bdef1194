// dnb_flit_packer_chk: assertions for dnb_flit_packer, bound from dnb_adapter_bind.
//
// Checks: FDI transmit valid/ready (the protocol layer holds valid and payload until ready;
//   tx_ready is low while stopped or in link reset); the flit output holds valid and flit
//   until ready; the arbiter grant is one-hot or zero; each flit slot belongs to at most one
//   class and the classes together give at most the flit's slot count; slot-map consistency
//   of every emitted flit (no reserved type, no slot typed past the format's slot count, an
//   empty slot is all zero, CTRL and IDLE flits have an empty slot map, a DATA flit has at
//   least one slot, no PDS kind, reserved header bits and bytes past a 68-byte flit zero,
//   stack ID 0, protocol ID 1 exactly on DATA flits of stream slots, no mixed destinations);
//   bounded partial-flit wait: per destination, slots buffered (or in a flit still being
//   filled) for more than partial_timeout_i + one arbiter round + 2 flits, counted in cycles
//   in which the output can move, without a DATA flit of that destination leaving, are an
//   error (adapter section, partial-flit bound; a flit counts FLIT_SLOTS cycles where it is
//   filled over several cycles). Where it is, cnt and mine are each cycle's move.
// Latency and handshakes: none; input-only module.
module dnb_flit_packer_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG      = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           NCL      = dnb_pkg::NUM_CLASSES,
    localparam int unsigned           FS       = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned           BeatBits = CFG.AXI_DATA_BITS,
    localparam int unsigned           FlitBits = 8 * dnb_cfg_pkg::flit_max_bytes(CFG),
    localparam int unsigned           CW       = dnb_pkg::SLOT_CNT_BITS
) (
    // Clock, reset and link control of the checked packer
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              link_reset_i,
    input logic                              stop_i,
    input logic                              lay256,
    input logic [      CW-1:0]               fs_eff,
    // FDI transmit
    input logic [     NCL-1:0]               tx_valid,
    input logic [     NCL-1:0]               tx_ready,
    input logic [     NCL-1:0]               tx_hdr,
    input logic [     NCL-1:0][BeatBits-1:0] tx_data,
    // Flit output
    input logic                              out_valid,
    input logic                              out_ready,
    input logic [FlitBits-1:0]               out_flit,
    // Arbitration and allocation
    input logic [       NCL:0]               arb_grant,
    input logic                              alloc_valid,
    input logic [     NCL-1:0][      CW-1:0] cnt,
    input logic [     NCL-1:0][      FS-1:0] mine,
    // Partial-flit bound: control values and class buffer occupancies
    input logic [         7:0]               partial_timeout_i,
    input logic [        15:0]               arb_weight_i,
    input logic [     NCL-1:0][      CW-1:0] occ,
    // A flit under construction holds the destination's slots (multi-cycle fill)
    input logic [         1:0]               build_dst
);
  import dnb_pkg::*;

  localparam int unsigned SB = dnb_cfg_pkg::SLOT_BITS;
  localparam int unsigned H256Bits = 8 * H256_BYTES;
  localparam int unsigned H68Bits = 8 * H68_BYTES;
  localparam int unsigned F68Bits = 8 * FLIT68_BYTES;

  // ---------------------------------------------------------------------------------------
  // FDI transmit handshake
  // ---------------------------------------------------------------------------------------
  for (genvar c = 0; c < NCL; c++) begin : g_fdi
    a_fdi_tx_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i)
      tx_valid[c] && !tx_ready[c] |=> tx_valid[c] && $stable(
        tx_hdr[c]
    ) && $stable(
        tx_data[c]
    ))
    else $error("dnb_flit_packer: FDI class %0d valid or payload changed before ready", c);

    a_fdi_tx_stop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stop_i || link_reset_i) |-> !tx_ready[c])
    else $error("dnb_flit_packer: FDI class %0d ready while stopped", c);
  end

  // ---------------------------------------------------------------------------------------
  // Flit output handshake
  // ---------------------------------------------------------------------------------------
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i)
    out_valid && !out_ready |=> out_valid && $stable(
      out_flit
  ))
  else $error("dnb_flit_packer: flit valid or content changed before ready");

  // ---------------------------------------------------------------------------------------
  // Arbitration and slot allocation
  // ---------------------------------------------------------------------------------------
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(arb_grant))
  else $error("dnb_flit_packer: arbiter grant not one-hot: %b", arb_grant);

  for (genvar k = 0; k < FS; k++) begin : g_own
    a_slot_owner_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> $onehot0(
        {mine[2][k], mine[1][k], mine[0][k]}
    ))
    else $error("dnb_flit_packer: flit slot %0d given to more than one class", k);
  end

  a_alloc_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid |-> (7'(cnt[0]) + 7'(cnt[1]) + 7'(cnt[2]) <= 7'(fs_eff)) &&
                  (7'(cnt[0]) + 7'(cnt[1]) + 7'(cnt[2]) != 7'd0))
  else $error("dnb_flit_packer: slots allocated outside 1 .. the flit's slot count");

  // ---------------------------------------------------------------------------------------
  // Slot-map consistency of the emitted flit
  // ---------------------------------------------------------------------------------------
  logic map_ok;
  logic upper_set;  // bytes past a 68-byte flit are set

  if (FlitBits > F68Bits) begin : g_upper
    assign upper_set = |out_flit[FlitBits-1:F68Bits];
  end else begin : g_no_upper
    assign upper_set = 1'b0;
  end

  always_comb begin
    logic        [1:0] kind;
    logic        [2:0] t;
    logic              any;
    int unsigned       nslots;
    int unsigned       hbits;
    map_ok = 1'b1;
    any    = 1'b0;
    kind   = out_flit[1:0];
    nslots = lay256 ? FS : SLOTS68;
    hbits  = lay256 ? H256Bits : H68Bits;
    if (kind == FK_PDS) map_ok = 1'b0;
    // Stack ID 0; protocol ID 1 exactly on a DATA flit of stream slots (formats section,
    // destinations): a flit never mixes the memory-mapped and the stream destination.
    if (out_flit[2] != 1'b0) map_ok = 1'b0;
    if (out_flit[3] && (kind != FK_DATA)) map_ok = 1'b0;
    for (int unsigned k = 0; k < FS; k++) begin
      t = lay256 ? out_flit[36+3*k+:3] : ((k < SLOTS68) ? out_flit[4+3*k+:3] : 3'd0);
      if (t == ST_RSVD) map_ok = 1'b0;
      if ((t != ST_EMPTY) && (out_flit[3] != ((t == ST_STR_H) || (t == ST_STR_D)))) begin
        map_ok = 1'b0;
      end
      if ((t != ST_EMPTY) && (kind != FK_DATA)) map_ok = 1'b0;
      if ((t != ST_EMPTY) && (k >= nslots)) map_ok = 1'b0;
      if (t != ST_EMPTY) any = 1'b1;
      // CTRL slot 0 carries the credit fields; every other empty slot is zero.
      if ((t == ST_EMPTY) && (k < nslots) && !((kind == FK_CTRL) && (k == 0)) &&
          (out_flit[hbits + SB * k +: SB] != '0)) begin
        map_ok = 1'b0;
      end
    end
    if ((kind == FK_DATA) && !any) map_ok = 1'b0;
    if (lay256 && (out_flit[95:81] != '0)) map_ok = 1'b0;
    if (!lay256 && upper_set) map_ok = 1'b0;
  end

  a_slot_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i) out_valid |-> map_ok)
  else $error("dnb_flit_packer: emitted flit's slot map inconsistent: %h", out_flit[95:0]);

  // ---------------------------------------------------------------------------------------
  // Bounded partial-flit wait, per destination
  // ---------------------------------------------------------------------------------------
  // Counted: cycles in which the flit register can move (empty or taken) while the
  // destination has slots buffered and no DATA flit of it leaves. The arbiter round is the
  // budgets of all four requesters (weight + 1 each) and one more grant per requester.
  localparam int unsigned NumDst = 2;
  localparam int unsigned DstStr = 1;  // AXI4-Stream (protocol ID 1); 0: memory-mapped
  localparam int unsigned KindLsb = 0;
  localparam int unsigned ProtoIdBit = 3;

  int unsigned wait_bound;
  logic [NumDst-1:0] dst_buf;
  logic [NumDst-1:0] dst_out;
  logic out_moves;
  logic out_data;

  // Where the flit is filled over several cycles (the flit spans several RDI chunks), each
  // flit of the round takes up to FillCycles counted cycles (one slot per cycle at worst).
  localparam int unsigned FillCycles = (dnb_cfg_pkg::fmt256_supported(
      CFG
  ) || (dnb_cfg_pkg::rdi_bytes(
      CFG
  ) >= dnb_cfg_pkg::flit_max_bytes(
      CFG
  ))) ? 1 : FS;

  always_comb begin
    int unsigned flits;
    flits = 2 + (NCL + 1);
    for (int unsigned r = 0; r <= NCL; r++) begin
      flits = flits + 32'(arb_weight_i[4*r+:4]) + 1;
    end
    wait_bound = 32'(partial_timeout_i) + FillCycles * flits;
  end

  assign dst_buf[0]      = (occ[CL_REQ] != '0) || (occ[CL_RSP] != '0) || build_dst[0];
  assign dst_buf[DstStr] = (occ[CL_STR] != '0) || build_dst[DstStr];
  assign out_moves       = !out_valid || out_ready;
  assign out_data        = out_valid && out_ready && (out_flit[KindLsb+:2] == FK_DATA);
  assign dst_out[0]      = out_data && !out_flit[ProtoIdBit];
  assign dst_out[DstStr] = out_data && out_flit[ProtoIdBit];

  for (genvar d = 0; d < NumDst; d++) begin : g_wait
    int unsigned waited;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || link_reset_i || !dst_buf[d] || dst_out[d]) begin
        waited <= 0;
      end else if (out_moves) begin
        waited <= waited + 1;
      end
    end

    a_partial_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i) waited <= wait_bound)
    else
      $error(
          "dnb_flit_packer: destination %0d slots waited %0d cycles (bound %0d)",
          d,
          waited,
          wait_bound
      );
  end

endmodule
