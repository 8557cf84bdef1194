// dnb_prot_tracker_chk: assertions for dnb_prot_tracker, bound from dnb_prot_trk_bind.
//
// Checks, per direction: tag allocation is unique: a new ID takes a tag with nothing
//   outstanding, an ID that holds a tag takes that tag, and no two tags in use hold the same
//   ID; the ID lookup registered with the waiting request (loaded, bypassed and kept current by
//   the tracker) equals a search of the tag table in every cycle; one response per request: a
//   completion or drain only retires a tag with a request outstanding, the totals equal the
//   sums of the per-tag counts and stay within OUTSTANDING; a completion and a drain never
//   retire in one cycle.
// Latency and handshakes: none; input-only module.
module dnb_prot_tracker_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned N = CFG.OUTSTANDING,
    localparam int unsigned NTG = dnb_cfg_pkg::tag_count(CFG),
    localparam int unsigned TW = dnb_cfg_pkg::tag_bits(CFG),
    localparam int unsigned IDW = CFG.AXI_ID_BITS,
    localparam int unsigned CW = $clog2(N + 1)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    // Write side
    input logic                    wq_v_q,
    input logic                    wr_alloc,
    input logic                    wr_hit,
    input logic [ TW-1:0]          wr_hit_tag,
    input logic [ TW-1:0]          wr_tag,
    input logic [IDW-1:0]          wr_alloc_id,
    input logic                    wr_retire,
    input logic [ TW-1:0]          wr_retire_tag,
    input logic                    wr_done,
    input logic                    drain_wr_take,
    input logic [NTG-1:0][IDW-1:0] wr_id_q,
    input logic [NTG-1:0][ CW-1:0] wr_cnt_q,
    input logic [    7:0]          wr_total_q,
    // Read side
    input logic                    rq_v_q,
    input logic                    rd_alloc,
    input logic                    rd_hit,
    input logic [ TW-1:0]          rd_hit_tag,
    input logic [ TW-1:0]          rd_tag,
    input logic [IDW-1:0]          rd_alloc_id,
    input logic                    rd_step,
    input logic [ TW-1:0]          rd_step_tag,
    input logic                    rd_beat,
    input logic                    drain_rd_take,
    input logic [NTG-1:0][IDW-1:0] rd_id_q,
    input logic [NTG-1:0][ CW-1:0] rd_cnt_q,
    input logic [    7:0]          rd_total_q
);

  int wr_sum;
  int rd_sum;
  int wr_used;
  int rd_used;

  always_comb begin
    wr_sum  = 0;
    rd_sum  = 0;
    wr_used = 0;
    rd_used = 0;
    for (int unsigned i = 0; i < NTG; i++) begin
      wr_sum += int'(wr_cnt_q[i]);
      rd_sum += int'(rd_cnt_q[i]);
      wr_used += int'(wr_cnt_q[i] != '0);
      rd_used += int'(rd_cnt_q[i] != '0);
    end
  end

  // Allocation ------------------------------------------------------------------------------
  a_wr_new_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_alloc && !wr_hit |-> (wr_cnt_q[wr_tag] == '0))
  else $error("dnb_prot_tracker: write tag %0d allocated to a new ID while in use", wr_tag);

  a_wr_hit_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_alloc && wr_hit |-> (wr_cnt_q[wr_tag] != '0) && (wr_id_q[wr_tag] == wr_alloc_id))
  else $error("dnb_prot_tracker: write ID %0d given a tag of another ID", wr_alloc_id);

  a_rd_new_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_alloc && !rd_hit |-> (rd_cnt_q[rd_tag] == '0))
  else $error("dnb_prot_tracker: read tag %0d allocated to a new ID while in use", rd_tag);

  a_rd_hit_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_alloc && rd_hit |-> (rd_cnt_q[rd_tag] != '0) && (rd_id_q[rd_tag] == rd_alloc_id))
  else $error("dnb_prot_tracker: read ID %0d given a tag of another ID", rd_alloc_id);

  // No ID in two tags in use, and the waiting request's registered lookup is a search of the
  // tag table.
  int wr_dup;
  int rd_dup;
  int wr_found;
  int rd_found;
  int wr_found_tag;
  int rd_found_tag;

  always_comb begin
    wr_dup = 0;
    rd_dup = 0;
    wr_found = 0;
    rd_found = 0;
    wr_found_tag = 0;
    rd_found_tag = 0;
    for (int unsigned t = 0; t < NTG; t++) begin
      for (int unsigned u = t + 1; u < NTG; u++) begin
        wr_dup += int'((wr_cnt_q[t] != '0) && (wr_cnt_q[u] != '0) && (wr_id_q[t] == wr_id_q[u]));
        rd_dup += int'((rd_cnt_q[t] != '0) && (rd_cnt_q[u] != '0) && (rd_id_q[t] == rd_id_q[u]));
      end
      if ((wr_cnt_q[t] != '0) && (wr_id_q[t] == wr_alloc_id)) begin
        wr_found++;
        wr_found_tag = int'(t);
      end
      if ((rd_cnt_q[t] != '0) && (rd_id_q[t] == rd_alloc_id)) begin
        rd_found++;
        rd_found_tag = int'(t);
      end
    end
  end

  a_wr_id_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_dup == 0)
  else $error("dnb_prot_tracker: an ID holds two write tags in use");

  a_rd_id_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_dup == 0)
  else $error("dnb_prot_tracker: an ID holds two read tags in use");

  a_wr_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_v_q |-> (wr_hit == (wr_found != 0)) && (!wr_hit || (int'(wr_hit_tag) == wr_found_tag)))
  else
    $error(
        "dnb_prot_tracker: write ID %0h lookup hit %0b tag %0d, tag table %0d tag %0d",
        wr_alloc_id,
        wr_hit,
        wr_hit_tag,
        wr_found,
        wr_found_tag
    );

  a_rd_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rq_v_q |-> (rd_hit == (rd_found != 0)) && (!rd_hit || (int'(rd_hit_tag) == rd_found_tag)))
  else
    $error(
        "dnb_prot_tracker: read ID %0h lookup hit %0b tag %0d, tag table %0d tag %0d",
        rd_alloc_id,
        rd_hit,
        rd_hit_tag,
        rd_found,
        rd_found_tag
    );

  // One response per request ------------------------------------------------------------------
  a_wr_retire_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_retire |-> (wr_cnt_q[wr_retire_tag] != '0))
  else $error("dnb_prot_tracker: write response for tag %0d with none outstanding", wr_retire_tag);

  a_rd_step_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_step |-> (rd_cnt_q[rd_step_tag] != '0))
  else $error("dnb_prot_tracker: read beat for tag %0d with none outstanding", rd_step_tag);

  a_wr_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(wr_total_q) == wr_sum) && (int'(wr_total_q) <= int'(N)))
  else $error("dnb_prot_tracker: write total %0d, per-tag sum %0d", wr_total_q, wr_sum);

  a_rd_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(rd_total_q) == rd_sum) && (int'(rd_total_q) <= int'(N)))
  else $error("dnb_prot_tracker: read total %0d, per-tag sum %0d", rd_total_q, rd_sum);

  a_wr_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_done && drain_wr_take))
  else $error("dnb_prot_tracker: write completion and drain in one cycle");

  a_rd_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_beat && drain_rd_take))
  else $error("dnb_prot_tracker: read beat and drain in one cycle");

endmodule
