// dnb_prot_tracker_pin_chk: free-list and pin assertions for dnb_prot_tracker, bound from
// dnb_prot_trk_bind.
//
// Checks, per direction: a checker-side set of the tags on the free list (reset: the ordinary
//   tags; a pop takes a tag that is on it, a push adds one that is not) holds exactly the
//   ordinary tags with nothing outstanding, and its size is the free list's fill, so no tag is
//   on the list twice, lost from it, or on it while in use; exclusive tags never enter it.
//   Pins: no two valid pins have the same owner ID; a read allocated as exclusive takes an
//   exclusive tag, and its ID's pin when the ID owns one. Exclusive fallback: an exclusive read
//   of an ID without a pin that has waited more than EXCL_WAIT cycles (counted here from its
//   take) is never allocated as exclusive; a read is allocated as ordinary while exclusive only
//   after that wait, only without a pin, and then on an ordinary tag.
// Latency and handshakes: none; input-only module.
module dnb_prot_tracker_pin_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned N = CFG.OUTSTANDING,
    localparam int unsigned NTG = dnb_cfg_pkg::tag_count(CFG),
    localparam int unsigned TW = dnb_cfg_pkg::tag_bits(CFG),
    localparam int unsigned FW = $clog2(N) + 1,
    localparam int unsigned IDW = CFG.AXI_ID_BITS,
    localparam int unsigned CW = $clog2(N + 1),
    localparam int unsigned XT = dnb_cfg_pkg::EXCL_TAGS,
    localparam int unsigned XWAIT = dnb_cfg_pkg::EXCL_WAIT
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    // Free lists: pops (the tag popped), pushes (the tag pushed), fill pointers, counts
    input logic                    wr_pop,
    input logic [ TW-1:0]          wr_pop_tag,
    input logic                    wr_push,
    input logic [ TW-1:0]          wr_push_tag,
    input logic [ FW-1:0]          wr_free_rd_q,
    input logic [ FW-1:0]          wr_free_wr_q,
    input logic [NTG-1:0][ CW-1:0] wr_cnt_q,
    input logic                    rd_pop,
    input logic [ TW-1:0]          rd_pop_tag,
    input logic                    rd_push,
    input logic [ TW-1:0]          rd_push_tag,
    input logic [ FW-1:0]          rd_free_rd_q,
    input logic [ FW-1:0]          rd_free_wr_q,
    input logic [NTG-1:0][ CW-1:0] rd_cnt_q,
    // Pins
    input logic [ XT-1:0]          x_v_q,
    input logic [ XT-1:0][IDW-1:0] x_owner_q,
    // Read allocation: the request register (take, valid, AxLOCK), its ID's pin, the answer
    input logic                    rq_take,
    input logic                    rq_v_q,
    input logic                    rq_lock_q,
    input logic [IDW-1:0]          rq_id_q,
    input logic                    rd_x_have,
    input logic                    rd_excl,
    input logic                    rd_alloc,
    input logic [ TW-1:0]          rd_tag
);
  // Tags 0 to N-1 are ordinary (on the free lists when idle), N to N+XT-1 the pins.
  // Free-list sets ------------------------------------------------------------------------------
  logic [NTG-1:0] wr_on_q;
  logic [NTG-1:0] rd_on_q;
  // The model starts at the first reset: before it the free lists hold random power-up values.
  logic           reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NTG; t++) begin
        wr_on_q[t] <= (t < N);
        rd_on_q[t] <= (t < N);
      end
    end else if (reset_seen) begin
      if (wr_pop) begin
        if (!wr_on_q[wr_pop_tag])
          $error("dnb_prot_tracker: write tag %0d popped, not free", wr_pop_tag);
        wr_on_q[wr_pop_tag] <= 1'b0;
      end
      if (wr_push) begin
        if (wr_on_q[wr_push_tag])
          $error("dnb_prot_tracker: write tag %0d pushed twice", wr_push_tag);
        wr_on_q[wr_push_tag] <= 1'b1;
      end
      if (rd_pop) begin
        if (!rd_on_q[rd_pop_tag])
          $error("dnb_prot_tracker: read tag %0d popped, not free", rd_pop_tag);
        rd_on_q[rd_pop_tag] <= 1'b0;
      end
      if (rd_push) begin
        if (rd_on_q[rd_push_tag])
          $error("dnb_prot_tracker: read tag %0d pushed twice", rd_push_tag);
        rd_on_q[rd_push_tag] <= 1'b1;
      end
    end
  end

  int wr_on_n;
  int rd_on_n;

  always_comb begin
    wr_on_n = 0;
    rd_on_n = 0;
    for (int unsigned t = 0; t < NTG; t++) begin
      wr_on_n += int'(wr_on_q[t]);
      rd_on_n += int'(rd_on_q[t]);
    end
  end

  a_wr_list_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_on_n == int'(FW'(wr_free_wr_q - wr_free_rd_q)))
  else
    $error(
        "dnb_prot_tracker: write free list holds %0d entries, %0d distinct free tags",
        FW'(wr_free_wr_q - wr_free_rd_q),
        wr_on_n
    );

  a_rd_list_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_on_n == int'(FW'(rd_free_wr_q - rd_free_rd_q)))
  else
    $error(
        "dnb_prot_tracker: read free list holds %0d entries, %0d distinct free tags",
        FW'(rd_free_wr_q - rd_free_rd_q),
        rd_on_n
    );

  for (genvar t = 0; t < NTG; t++) begin : g_tag
    a_wr_free_iff_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_on_q[t] == ((t < N) && (wr_cnt_q[t] == '0)))
    else
      $error(
          "dnb_prot_tracker: write tag %0d on the free list %0b with %0d outstanding",
          t,
          wr_on_q[t],
          wr_cnt_q[t]
      );

    a_rd_free_iff_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_on_q[t] == ((t < N) && (rd_cnt_q[t] == '0)))
    else
      $error(
          "dnb_prot_tracker: read tag %0d on the free list %0b with %0d outstanding",
          t,
          rd_on_q[t],
          rd_cnt_q[t]
      );
  end

  // Pins --------------------------------------------------------------------------------------
  int unsigned owners_dup;
  int unsigned own_n;
  int unsigned own_x;

  always_comb begin
    owners_dup = 0;
    own_n = 0;
    own_x = 0;
    for (int unsigned x = 0; x < XT; x++) begin
      for (int unsigned y = x + 1; y < XT; y++) begin
        owners_dup += int'(x_v_q[x] && x_v_q[y] && (x_owner_q[x] == x_owner_q[y]));
      end
      if (x_v_q[x] && (x_owner_q[x] == rq_id_q)) begin
        own_n++;
        own_x = x;
      end
    end
  end

  a_pin_owner_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owners_dup == 0)
  else $error("dnb_prot_tracker: two pins have the same owner ID");

  a_pin_have :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_v_q |-> rd_x_have == (own_n != 0))
  else $error("dnb_prot_tracker: read ID %0h pin held %0b, owners %0d", rq_id_q, rd_x_have, own_n);

  a_pin_reuse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_alloc && rd_excl && (own_n != 0) |-> (int'(rd_tag) == int'(N + own_x)))
  else $error("dnb_prot_tracker: exclusive read on tag %0d, its ID's pin is %0d", rd_tag, own_x);

  a_excl_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_alloc && rd_excl |-> rq_lock_q && (int'(rd_tag) >= int'(N)))
  else $error("dnb_prot_tracker: exclusive read on ordinary tag %0d", rd_tag);

  // Exclusive fallback --------------------------------------------------------------------------
  // Cycles the registered read has waited: 1 in the cycle after its take.
  int unsigned waited_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waited_q <= 0;
    end else if (rq_take) begin
      waited_q <= 1;
    end else if (rq_v_q && (waited_q <= XWAIT)) begin
      waited_q <= waited_q + 1;
    end
  end

  a_pin_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rq_v_q && rq_lock_q && !rd_x_have && (waited_q > XWAIT) |-> !rd_excl)
  else $error("dnb_prot_tracker: exclusive read waits for a pin past %0d cycles", XWAIT);

  a_fallback_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_alloc && rq_lock_q && !rd_excl |-> !rd_x_have && (waited_q > XWAIT))
  else
    $error(
        "dnb_prot_tracker: exclusive read sent as ordinary after %0d cycles, pin held %0b",
        waited_q,
        rd_x_have
    );

  a_fallback_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_alloc && rq_lock_q && !rd_excl |-> (int'(rd_tag) < int'(N)))
  else $error("dnb_prot_tracker: exclusive fallback read on exclusive tag %0d", rd_tag);

endmodule
