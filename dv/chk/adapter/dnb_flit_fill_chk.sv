// dnb_flit_fill_chk: assertions for dnb_flit_fill, bound from dnb_adapter_bind.
//
// Checks: the flit register is either being filled or offered, never both; the fill within
//   the flit's slots; a move of 1 .. FILL_SLOTS slots, from one class, into the slots from the
//   fill position on, only while a DATA flit is started or filled; the head item's moved
//   slots below its size, the head's remaining slots within the class's count, a class count
//   of zero exactly with an empty FIFO; a DATA flit closed only full or with its
//   destination's emission condition and nothing of it left; an offered DATA flit's slots
//   filled from slot 0 without a gap; one kind of flit started at a time; the FDI item taken
//   only with ready and with at most the class's lead slots (the FIFO stores no more). The
//   item FIFOs carry dnb_sync_fifo_chk.
// Latency and handshakes: none; input-only module.
module dnb_flit_fill_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG        = dnb_cfg_pkg::DNB_CFG_RFCTL,
    parameter  int unsigned           NCL        = 3,
    parameter  int unsigned           FS         = 4,
    parameter  int unsigned           CW         = 6,
    parameter  int unsigned           FW         = 3,
    parameter  int unsigned           FILL_SLOTS = 2,
    localparam int unsigned           TypeBits   = 3,
    localparam int unsigned           LW         = dnb_pkg::LEAD_COUNT_BITS
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         flush_i,
    // FDI items
    input logic [NCL-1:0]               item_valid_i,
    input logic [NCL-1:0]               item_hdr_i,
    input logic [NCL-1:0][      LW-1:0] item_lead_count_i,
    input logic [NCL-1:0]               ready_o,
    // Fill state
    input logic                         valid_q,
    input logic                         build_q,
    input logic [ FW-1:0]               fill_q,
    input logic [ FW-1:0]               base,
    input logic                         moving,
    input logic [ CW-1:0]               n,
    input logic                         close,
    input logic                         dst,
    input logic [    1:0]               dst_go_i,
    input logic [ CW-1:0]               left,
    input logic [ FW-1:0]               fill_next,
    input logic                         start_ok_o,
    input logic                         start_ctrl_i,
    input logic                         start_idle_i,
    input logic                         start_data_i,
    // Per class
    input logic [NCL-1:0][      CW-1:0] occ_q,
    input logic [NCL-1:0][      CW-1:0] rem,
    input logic [NCL-1:0][      CW-1:0] hofs,
    input logic [NCL-1:0][      CW-1:0] head_slots,
    input logic [NCL-1:0][      CW-1:0] move_cnt_o,
    input logic [NCL-1:0][      FS-1:0] move_mine_o,
    // Offered flit
    input logic [    1:0]               kind_q,
    input logic [ FS-1:0][TypeBits-1:0] type_q
);
  import dnb_pkg::*;

  a_valid_build_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_q && build_q))
  else $error("dnb_flit_fill: flit offered while still being filled");

  a_fill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill_q) <= FS)
  else $error("dnb_flit_fill: fill %0d past the flit's %0d slots", fill_q, FS);

  a_move_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    (32'(n) <= FILL_SLOTS) && (32'(base) + 32'(n) <= FS) && ((n == '0) || moving))
  else $error("dnb_flit_fill: move of %0d slots at %0d", n, base);

  a_move_when :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    moving |-> (start_ok_o ? start_data_i : build_q))
  else $error("dnb_flit_fill: slots moved with no DATA flit started or being filled");

  a_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    (start_ctrl_i || start_idle_i || start_data_i) && start_ok_o |->
    $onehot(
      {start_ctrl_i, start_idle_i, start_data_i}
  ))
  else $error("dnb_flit_fill: more than one kind of flit started");

  logic [NCL-1:0] mover;
  for (genvar c = 0; c < NCL; c++) begin : g_class
    assign mover[c] = (move_cnt_o[c] != '0);

    a_hofs :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (head_slots[c] == '0) ? (hofs[c] == '0) : (hofs[c] < head_slots[c]))
    else $error("dnb_flit_fill: class %0d head offset %0d of %0d", c, hofs[c], head_slots[c]);

    a_rem_occ :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rem[c] <= occ_q[c]) && ((occ_q[c] == '0) == (head_slots[c] == '0)))
    else $error("dnb_flit_fill: class %0d count %0d against head %0d", c, occ_q[c], rem[c]);

    a_move_rem :
    assert property (@(posedge clk_i) disable iff (!rst_ni) move_cnt_o[c] <= rem[c])
    else $error("dnb_flit_fill: class %0d moved more than its head item holds", c);

    // The slots moved lie at base .. base + n - 1.
    a_move_place :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      mover[c] |-> (move_mine_o[c] == FS'(((1 << n) - 1) << base)))
    else $error("dnb_flit_fill: class %0d slots %b not at the fill position", c, move_mine_o[c]);

    // The FIFO stores the class's lead slots only (class_lead_slots_cfg).
    a_item_lead :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      item_valid_i[c] && !item_hdr_i[c] |->
      (32'(item_lead_count_i[c]) <= dnb_pkg::class_lead_slots_cfg(
        CFG, c
    )))
    else $error("dnb_flit_fill: class %0d item with %0d lead slots", c, item_lead_count_i[c]);

    a_item_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) item_valid_i[c] |-> ready_o[c])
    else $error("dnb_flit_fill: class %0d item taken without room", c);
  end

  a_one_mover :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mover))
  else $error("dnb_flit_fill: slots of two classes moved in one cycle");

  a_close_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    close |-> (32'(fill_next) == FS) || ((left == '0) && dst_go_i[dst]))
  else $error("dnb_flit_fill: partial flit closed without its emission condition");

  // An offered DATA flit: slots typed from 0 up to some point, empty after it.
  logic map_prefix;

  always_comb begin
    logic gap;
    gap        = 1'b0;
    map_prefix = 1'b1;
    for (int unsigned k = 0; k < FS; k++) begin
      if (type_q[k] == ST_EMPTY) gap = 1'b1;
      else if (gap) map_prefix = 1'b0;
    end
  end

  a_offer_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    valid_q && (kind_q == FK_DATA) |-> map_prefix && (type_q[0] != ST_EMPTY))
  else $error("dnb_flit_fill: offered DATA flit with a gap in its slot map");

endmodule
