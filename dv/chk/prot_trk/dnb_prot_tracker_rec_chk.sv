// dnb_prot_tracker_rec_chk: read record list assertions for dnb_prot_tracker, bound from
// dnb_prot_trk_bind.
//
// Checks: a checker-side list per read tag of {record, beats} in allocation order (a model of
//   the tracker's per-tag record lists) holds as many reads as the tag's count; an allocation
//   takes a record not in use; a retirement returns the tag's oldest record; the beats the
//   oldest read still owes give rd_beat_last on every beat and drain_beats on every drained read,
//   and in every cycle each tag's registered head beats and last flag; the records in use number
//   the read total. So no record is on the free list twice or while in
//   use, and no list loses, repeats or reorders a read.
// Latency and handshakes: none; input-only module.
module dnb_prot_tracker_rec_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned N = CFG.OUTSTANDING,
    localparam int unsigned NTG = dnb_cfg_pkg::tag_count(CFG),
    localparam int unsigned TW = dnb_cfg_pkg::tag_bits(CFG),
    localparam int unsigned RW = $clog2(N),
    localparam int unsigned CW = $clog2(N + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    // Allocation: tag, the record it takes, the read's beats
    input logic                   rd_alloc,
    input logic [ TW-1:0]         rd_tag,
    input logic [ RW-1:0]         rec_new,
    input logic [    8:0]         alloc_beats,
    // Completion: a beat or a drained read of rd_step_tag, retirement and its record
    input logic                   rd_beat,
    input logic                   rd_beat_last,
    input logic                   drain_rd_take,
    input logic [    8:0]         drain_beats,
    input logic [ TW-1:0]         rd_step_tag,
    input logic                   rd_retire,
    input logic [ RW-1:0]         ret_rec,
    // Per tag: the oldest read's beats still owed and last-beat flag
    input logic [NTG-1:0][   8:0] head_rem_q,
    input logic [NTG-1:0]         head_last_q,
    // Counts
    input logic [NTG-1:0][CW-1:0] rd_cnt_q,
    input logic [    7:0]         rd_total_q
);

  int unsigned ref_rec[NTG][$];  // per tag: records of its reads, oldest first
  int unsigned ref_rem[NTG];  // per tag: beats the oldest read still owes
  int unsigned ref_beats[NTG][$];  // per tag: beats of each read, oldest first
  logic [N-1:0] used_q;  // records in use
  // The model starts at the first reset: before it the tracker's registers hold their random
  // power-up values, which no list describes.
  logic reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    int unsigned t;
    int unsigned rem[NTG];  // ref_rem after this cycle
    rem = ref_rem;
    if (!rst_ni) begin
      used_q <= '0;
      for (int unsigned i = 0; i < NTG; i++) begin
        ref_rec[i].delete();
        ref_beats[i].delete();
        rem[i] = 0;
      end
    end else if (reset_seen) begin
      for (int unsigned i = 0; i < NTG; i++) begin
        if ((ref_rec[i].size() != 0) &&
            ((int'(head_rem_q[i]) != int'(ref_rem[i])) || (head_last_q[i] != (ref_rem[i] == 1))))
          $error(
              "dnb_prot_tracker: read tag %0d head owes %0d beats (last %0b), %0d expected",
              i,
              head_rem_q[i],
              head_last_q[i],
              ref_rem[i]
          );
        if (ref_rec[i].size() != int'(rd_cnt_q[i]))
          $error(
              "dnb_prot_tracker: read tag %0d counts %0d reads, its list %0d",
              i,
              rd_cnt_q[i],
              ref_rec[i].size()
          );
      end
      if ($countones(used_q) != int'(rd_total_q))
        $error(
            "dnb_prot_tracker: %0d read records in use, %0d reads outstanding",
            $countones(
                used_q
            ),
            rd_total_q
        );
      // Head side first: a list that empties in this cycle restarts at a read allocated in it.
      t = int'(rd_step_tag);
      if ((rd_beat || drain_rd_take) && (ref_rec[t].size() != 0)) begin
        if (rd_beat && (rd_beat_last != (ref_rem[t] == 1)))
          $error(
              "dnb_prot_tracker: tag %0d beat last %0b with %0d beats owed",
              t,
              rd_beat_last,
              ref_rem[t]
          );
        if (drain_rd_take && (int'(drain_beats) != int'(ref_rem[t])))
          $error(
              "dnb_prot_tracker: tag %0d drained with %0d beats, %0d owed",
              t,
              drain_beats,
              ref_rem[t]
          );
        if (rd_retire != (drain_rd_take || (ref_rem[t] == 1)))
          $error(
              "dnb_prot_tracker: tag %0d retirement %0b with %0d beats owed",
              t,
              rd_retire,
              ref_rem[t]
          );
        if (rd_retire) begin
          if (int'(ret_rec) != int'(ref_rec[t][0]))
            $error(
                "dnb_prot_tracker: tag %0d retires record %0d, its oldest is %0d",
                t,
                ret_rec,
                ref_rec[t][0]
            );
          used_q[ref_rec[t][0]] <= 1'b0;
          void'(ref_rec[t].pop_front());
          void'(ref_beats[t].pop_front());
          rem[t] = (ref_beats[t].size() != 0) ? ref_beats[t][0] : 0;
        end else begin
          rem[t] = ref_rem[t] - 1;
        end
      end
      if (rd_alloc) begin
        t = int'(rd_tag);
        if (used_q[rec_new])
          $error("dnb_prot_tracker: read record %0d allocated while in use", rec_new);
        used_q[rec_new] <= 1'b1;
        if (ref_rec[t].size() == 0) rem[t] = int'(alloc_beats);
        ref_rec[t].push_back(int'(rec_new));
        ref_beats[t].push_back(int'(alloc_beats));
      end
    end
    ref_rem <= rem;
  end

endmodule
