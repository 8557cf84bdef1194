// dnb_axi_chk: AXI4 protocol checker (input only), for any AXI4 port of the design or of a
// test bench. Concurrent assertions:
//  - valid is low in reset; once high, valid holds with stable payload until ready (all five
//    channels);
//  - burst rules on AW and AR: BURST not reserved; SIZE within the bus; WRAP has 2, 4, 8 or 16
//    beats and an address aligned to SIZE; FIXED at most 16 beats; INCR stays inside one 4 KB
//    page;
//  - WLAST marks the burst's last beat, and each W beat's WSTRB sets only byte lanes that the
//    beat may use by the AXI rules for its burst's address, size, burst type and beat number
//    (a W burst that leads its AW is checked when the AW arrives);
//  - exclusive accesses (AMBA AXI protocol specification, exclusive accesses section): an
//    exclusive AW or AR has at most 16 beats, a power of two bytes in all, at most 128, at an
//    address aligned to that total; EXOKAY answers only an exclusive request; with EXCL_PAIR,
//    an exclusive write starts only when no exclusive read of its ID is outstanding, and has
//    the address, size and length of the latest exclusive read of its ID, if there was one;
//  - one response per request: a B only for an ID with a write whose AW and last W beat were
//    taken, an R only for an ID with a read outstanding, RLAST on exactly the LEN+1-th beat of
//    the oldest read of that ID (so same-ID R bursts keep request order);
//  - at the end of the simulation (final), with END_CHECK, nothing is left outstanding.
// The bookkeeping checks are registered: a violation at edge t is reported at edge t+1.
// Hooking: bind or instantiate with every port connected to the port's signals (flat ports of
// dnb_d2d_top or the fields of a dnb_axi_if / dnb_axi_vif).
module dnb_axi_chk #(
    parameter int unsigned ID_BITS   = 8,
    parameter int unsigned ADDR_BITS = 48,
    parameter int unsigned DATA_BITS = 1024,
    parameter bit          END_CHECK = 1'b1,
    parameter bit          EXCL_PAIR = 1'b1,
    parameter string       NAME      = "axi"
) (
    // Clock and reset of the port
    input logic                   clk_i,
    input logic                   rst_ni,
    // AW
    input logic [    ID_BITS-1:0] aw_id,
    input logic [  ADDR_BITS-1:0] aw_addr,
    input logic [            7:0] aw_len,
    input logic [            2:0] aw_size,
    input logic [            1:0] aw_burst,
    input logic                   aw_lock,
    input logic [            3:0] aw_cache,
    input logic [            2:0] aw_prot,
    input logic [            3:0] aw_qos,
    input logic [            3:0] aw_region,
    input logic                   aw_valid,
    input logic                   aw_ready,
    // W
    input logic [  DATA_BITS-1:0] w_data,
    input logic [DATA_BITS/8-1:0] w_strb,
    input logic                   w_last,
    input logic                   w_valid,
    input logic                   w_ready,
    // B
    input logic [    ID_BITS-1:0] b_id,
    input logic [            1:0] b_resp,
    input logic                   b_valid,
    input logic                   b_ready,
    // AR
    input logic [    ID_BITS-1:0] ar_id,
    input logic [  ADDR_BITS-1:0] ar_addr,
    input logic [            7:0] ar_len,
    input logic [            2:0] ar_size,
    input logic [            1:0] ar_burst,
    input logic                   ar_lock,
    input logic [            3:0] ar_cache,
    input logic [            2:0] ar_prot,
    input logic [            3:0] ar_qos,
    input logic [            3:0] ar_region,
    input logic                   ar_valid,
    input logic                   ar_ready,
    // R
    input logic [    ID_BITS-1:0] r_id,
    input logic [  DATA_BITS-1:0] r_data,
    input logic [            1:0] r_resp,
    input logic                   r_last,
    input logic                   r_valid,
    input logic                   r_ready
);
  localparam int unsigned NID = 1 << ID_BITS;
  localparam int unsigned MAX_SIZE = $clog2(DATA_BITS / 8);
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] BurstRsvd = 2'b11;
  localparam logic [1:0] RespExokay = 2'b01;
  localparam int unsigned SB = DATA_BITS / 8;
  localparam int unsigned EXCL_MAX_BYTES = 128;
  localparam int unsigned EXCL_MAX_BEATS = 16;

  // Address, length, size and burst of a write, kept until its W burst is checked.
  typedef struct packed {
    logic [ADDR_BITS-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
  } burst_t;

  // Byte lanes beat k of a burst may use (AMBA AXI4 burst address and byte lane rules): the
  // first beat (and every beat of FIXED) from the start address's lane to the end of its
  // aligned size; later INCR and WRAP beats the whole aligned size at their address.
  function automatic logic [SB-1:0] lane_mask(burst_t b, int unsigned k);
    longint unsigned nb = longint'(1) << b.size;
    longint unsigned start = longint'(b.addr);
    longint unsigned aligned = (start / nb) * nb;
    longint unsigned wrap_bytes = nb * (longint'(b.len) + 1);
    longint unsigned wrap_base = (start / wrap_bytes) * wrap_bytes;
    longint unsigned a;
    longint unsigned lo;
    longint unsigned hi;
    logic [SB-1:0] m;
    if (k == 0 || b.burst == BurstFixed) begin
      a = start;
    end else begin
      a = aligned + longint'(k) * nb;
      if (b.burst == BurstWrap && a >= wrap_base + wrap_bytes) a -= wrap_bytes;
    end
    lo = a % longint'(SB);
    hi = ((a / nb) * nb) % longint'(SB) + nb - 1;
    m  = '0;
    for (int unsigned i = 0; i < SB; i++) m[i] = (longint'(i) >= lo) && (longint'(i) <= hi);
    return m;
  endfunction

  // Restrictions on one exclusive request.
  function automatic bit excl_ok(logic [ADDR_BITS-1:0] addr, logic [7:0] len, logic [2:0] size);
    int unsigned beats = int'(len) + 1;
    int unsigned bytes = beats << size;
    if (beats > EXCL_MAX_BEATS || bytes > EXCL_MAX_BYTES) return 1'b0;
    if ((bytes & (bytes - 1)) != 0) return 1'b0;
    return (addr & ADDR_BITS'(bytes - 1)) == '0;
  endfunction

  // Burst rules of one request.
  function automatic bit burst_ok(logic [ADDR_BITS-1:0] addr, logic [7:0] len, logic [2:0] size,
                                  logic [1:0] burst);
    logic [12:0] start;
    logic [20:0] bytes;
    if (burst == BurstRsvd) return 1'b0;
    if (int'(size) > MAX_SIZE) return 1'b0;
    if (burst == BurstWrap) begin
      if (!(len inside {8'd1, 8'd3, 8'd7, 8'd15})) return 1'b0;
      return (addr & ADDR_BITS'((1 << size) - 1)) == '0;
    end
    if (burst == BurstFixed) return len <= 8'd15;
    start = {1'b0, addr[11:0] & ~12'((1 << size) - 1)};
    bytes = 21'((int'(len) + 1) << size);
    return 21'(start) + bytes <= 21'd4096;
  endfunction

  // Handshake rules ---------------------------------------------------------------------------
  // Set at the first rising edge: $past has no value before it.
  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  a_reset_valid :
  assert property (@(posedge clk_i) started_q && !rst_ni && $past(
      !rst_ni
  ) |-> !aw_valid && !w_valid && !ar_valid && !b_valid && !r_valid)
  else $error("%s: valid high in reset", NAME);

  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid && !aw_ready |=>
                   aw_valid && $stable(
      {aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos, aw_region}
  ))
  else $error("%s: AW dropped or changed before AWREADY", NAME);

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid && !w_ready |=>
                   w_valid && $stable(
      {w_data, w_strb, w_last}
  ))
  else $error("%s: W dropped or changed before WREADY", NAME);

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid && !b_ready |=>
                   b_valid && $stable(
      {b_id, b_resp}
  ))
  else $error("%s: B dropped or changed before BREADY", NAME);

  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid && !ar_ready |=>
                   ar_valid && $stable(
      {ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos, ar_region}
  ))
  else $error("%s: AR dropped or changed before ARREADY", NAME);

  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid && !r_ready |=>
                   r_valid && $stable(
      {r_id, r_data, r_resp, r_last}
  ))
  else $error("%s: R dropped or changed before RREADY", NAME);

  // Burst rules -------------------------------------------------------------------------------
  a_aw_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid |-> burst_ok(
      aw_addr, aw_len, aw_size, aw_burst
  ))
  else
    $error(
        "%s: illegal AW burst addr=%h len=%0d size=%0d burst=%0d",
        NAME,
        aw_addr,
        aw_len,
        aw_size,
        aw_burst
    );

  a_ar_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid |-> burst_ok(
      ar_addr, ar_len, ar_size, ar_burst
  ))
  else
    $error(
        "%s: illegal AR burst addr=%h len=%0d size=%0d burst=%0d",
        NAME,
        ar_addr,
        ar_len,
        ar_size,
        ar_burst
    );

  a_aw_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid && aw_lock |-> excl_ok(
      aw_addr, aw_len, aw_size
  ))
  else $error("%s: illegal exclusive AW addr=%h len=%0d size=%0d", NAME, aw_addr, aw_len, aw_size);

  a_ar_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid && ar_lock |-> excl_ok(
      ar_addr, ar_len, ar_size
  ))
  else $error("%s: illegal exclusive AR addr=%h len=%0d size=%0d", NAME, ar_addr, ar_len, ar_size);

  // Bookkeeping: WLAST, one response per request, R order per ID ------------------------------
  int unsigned aw_len_q[$];  // beats of AWs whose W burst has not ended
  int unsigned w_early_q[$];  // beat counts of W bursts that ended before their AW
  int unsigned w_count;  // beats of the W burst in progress
  int unsigned b_owed[NID];  // writes with AW and last W taken, B not yet, per ID
  int unsigned rd_len_q[NID][$];  // beats of outstanding reads per ID, oldest first
  int unsigned r_count[NID];  // beats received of the oldest read per ID
  int unsigned wr_open;  // writes with AW taken and no B yet
  int unsigned rd_open;  // reads with AR taken and no RLAST yet
  burst_t aw_info_q[$];  // fields of the AWs in aw_len_q, same order
  logic [SB-1:0] w_early_strb_q[$];  // WSTRB of W beats taken before their AW, in order
  logic aw_lock_q[$];  // LOCK of the AWs in aw_len_q
  logic b_lock_q[NID][$];  // per ID: LOCK of the writes owed a B, oldest first
  logic rd_lock_q[NID][$];  // per ID: LOCK of the outstanding reads, oldest first
  int unsigned excl_rd_open[NID];  // per ID: exclusive reads outstanding
  logic excl_rd_seen[NID];  // per ID: an exclusive read was taken
  burst_t excl_rd_last[NID];  // per ID: fields of the latest exclusive read
  logic err_strb_q;
  logic err_exokay_q;
  logic err_pair_q;
  int unsigned err_beat_q;
  logic err_wlast_q;
  logic err_b_q;
  logic err_r_q;
  logic err_rlast_q;
  int unsigned err_info_q;

  initial begin
    err_wlast_q = 1'b0;
    err_b_q = 1'b0;
    err_r_q = 1'b0;
    err_rlast_q = 1'b0;
    err_info_q = 0;
    err_strb_q = 1'b0;
    err_exokay_q = 1'b0;
    err_pair_q = 1'b0;
    err_beat_q = 0;
    w_count = 0;
    wr_open = 0;
    rd_open = 0;
    for (int i = 0; i < NID; i++) begin
      b_owed[i] = 0;
      r_count[i] = 0;
      excl_rd_open[i] = 0;
      excl_rd_seen[i] = 1'b0;
    end
  end

  // WSTRB of beat k of burst b inside its lanes; else flag the error.
  function automatic void check_strb(burst_t b, int unsigned k, logic [SB-1:0] strb);
    if ((strb & ~lane_mask(b, k)) != '0) begin
      err_strb_q <= 1'b1;
      err_beat_q <= k;
    end
  endfunction

  // An exclusive write taken on AW with ID id and fields b (EXCL_PAIR rules).
  function automatic void check_pair(int unsigned id, burst_t b);
    if (!EXCL_PAIR) return;
    if (excl_rd_open[id] != 0) begin
      err_pair_q <= 1'b1;
      err_info_q <= id;
    end else if (excl_rd_seen[id] && (excl_rd_last[id].addr != b.addr ||
                                      excl_rd_last[id].len != b.len ||
                                      excl_rd_last[id].size != b.size)) begin
      err_pair_q <= 1'b1;
      err_info_q <= id;
    end
  endfunction

  // One rising edge of bookkeeping (a function, so that its blocking updates of the tables
  // are not taken for register assignments).
  function automatic void step();
    int unsigned n;
    int unsigned id;
    logic lock;  // the lock flag of the request a response completes
    err_wlast_q <= 1'b0;
    err_b_q <= 1'b0;
    err_r_q <= 1'b0;
    err_rlast_q <= 1'b0;
    err_strb_q <= 1'b0;
    err_exokay_q <= 1'b0;
    err_pair_q <= 1'b0;
    if (!rst_ni) begin
      aw_len_q.delete();
      aw_info_q.delete();
      aw_lock_q.delete();
      w_early_q.delete();
      w_early_strb_q.delete();
      w_count = 0;
      wr_open = 0;
      rd_open = 0;
      for (int i = 0; i < NID; i++) begin
        b_owed[i]  = 0;
        r_count[i] = 0;
        rd_len_q[i].delete();
        rd_lock_q[i].delete();
        b_lock_q[i].delete();
        excl_rd_open[i] = 0;
        excl_rd_seen[i] = 1'b0;
      end
    end else begin
      // B first: a B in the same cycle as the last W beat of its write is an error.
      if (b_valid && b_ready) begin
        id = int'(b_id);
        if (b_owed[id] == 0) begin
          err_b_q <= 1'b1;
          err_info_q <= id;
        end else begin
          b_owed[id]--;
          wr_open--;
          // The pop stands apart from the condition: a side effect inside a condition runs
          // as often as the simulator evaluates the term (expression coverage adds passes).
          lock = 1'b1;
          if (b_lock_q[id].size() != 0) lock = b_lock_q[id].pop_front();
          if (!lock && b_resp == RespExokay) begin
            err_exokay_q <= 1'b1;
            err_info_q   <= id;
          end
        end
      end
      if (aw_valid && aw_ready) begin
        burst_t ab;
        ab.addr  = aw_addr;
        ab.len   = aw_len;
        ab.size  = aw_size;
        ab.burst = aw_burst;
        wr_open++;
        if (aw_lock) check_pair(int'(aw_id), ab);
        if (w_early_q.size() != 0) begin
          n = w_early_q.pop_front();
          if (n != int'(aw_len) + 1) begin
            err_wlast_q <= 1'b1;
            err_info_q  <= n;
          end
          for (int unsigned k = 0; k < n; k++) check_strb(ab, k, w_early_strb_q.pop_front());
          b_owed[int'(aw_id)]++;
          b_lock_q[int'(aw_id)].push_back(aw_lock);
        end else begin
          aw_len_q.push_back(int'(aw_len) + 1);
          // The AW's ID is needed when its W burst ends: keep it beside the length.
          aw_len_q[aw_len_q.size()-1] |= int'(aw_id) << 16;
          aw_info_q.push_back(ab);
          aw_lock_q.push_back(aw_lock);
          // Beats of a W burst that started before this AW (its own) are checked now.
          for (int unsigned k = 0; w_early_strb_q.size() != 0; k++) begin
            check_strb(ab, k, w_early_strb_q.pop_front());
          end
        end
      end
      if (w_valid && w_ready) begin
        w_count++;
        if (aw_len_q.size() != 0) begin
          n = aw_len_q[0] & 32'hFFFF;
          check_strb(aw_info_q[0], w_count - 1, w_strb);
          if (w_last != (w_count == n)) begin
            err_wlast_q <= 1'b1;
            err_info_q  <= w_count;
          end
          if (w_count == n || w_last) begin
            b_owed[aw_len_q[0]>>16]++;
            b_lock_q[aw_len_q[0]>>16].push_back(aw_lock_q[0]);
            void'(aw_len_q.pop_front());
            void'(aw_info_q.pop_front());
            void'(aw_lock_q.pop_front());
            w_count = 0;
          end
        end else begin
          w_early_strb_q.push_back(w_strb);
          if (w_last) begin
            w_early_q.push_back(w_count);
            w_count = 0;
          end
        end
      end
      if (ar_valid && ar_ready) begin
        rd_open++;
        rd_len_q[int'(ar_id)].push_back(int'(ar_len) + 1);
        rd_lock_q[int'(ar_id)].push_back(ar_lock);
        if (ar_lock) begin
          excl_rd_open[int'(ar_id)]++;
          excl_rd_seen[int'(ar_id)] = 1'b1;
          excl_rd_last[int'(ar_id)].addr = ar_addr;
          excl_rd_last[int'(ar_id)].len = ar_len;
          excl_rd_last[int'(ar_id)].size = ar_size;
          excl_rd_last[int'(ar_id)].burst = ar_burst;
        end
      end
      if (r_valid && r_ready) begin
        id = int'(r_id);
        if (rd_len_q[id].size() == 0) begin
          err_r_q <= 1'b1;
          err_info_q <= id;
        end else begin
          r_count[id]++;
          if (r_last != (r_count[id] == rd_len_q[id][0])) begin
            err_rlast_q <= 1'b1;
            err_info_q  <= id;
          end
          if (r_resp == RespExokay && !rd_lock_q[id][0]) begin
            err_exokay_q <= 1'b1;
            err_info_q   <= id;
          end
          if (r_last || r_count[id] == rd_len_q[id][0]) begin
            void'(rd_len_q[id].pop_front());
            lock = rd_lock_q[id].pop_front();
            if (lock && excl_rd_open[id] != 0) excl_rd_open[id]--;
            r_count[id] = 0;
            rd_open--;
          end
        end
      end
    end
  endfunction

  always @(posedge clk_i) step();

  a_wlast :
  assert property (@(posedge clk_i) !err_wlast_q)
  else $error("%s: WLAST not on the burst's last beat (beat %0d)", NAME, err_info_q);

  a_b_owed :
  assert property (@(posedge clk_i) !err_b_q)
  else $error("%s: B for ID %0h without a completed write outstanding", NAME, err_info_q);

  a_r_owed :
  assert property (@(posedge clk_i) !err_r_q)
  else $error("%s: R for ID %0h without a read outstanding", NAME, err_info_q);

  a_rlast :
  assert property (@(posedge clk_i) !err_rlast_q)
  else $error("%s: RLAST not on the last beat of ID %0h's oldest read", NAME, err_info_q);

  a_wstrb_lanes :
  assert property (@(posedge clk_i) !err_strb_q)
  else
    $error("%s: WSTRB of W beat %0d sets a byte lane outside the beat's lanes", NAME, err_beat_q);

  a_exokay :
  assert property (@(posedge clk_i) !err_exokay_q)
  else $error("%s: EXOKAY for ID %0h answers a request that is not exclusive", NAME, err_info_q);

  a_excl_pair :
  assert property (@(posedge clk_i) !err_pair_q)
  else
    $error(
        "%s: exclusive write of ID %0h while its exclusive read is outstanding, or unlike it",
        NAME,
        err_info_q
    );

  // Nothing outstanding at the end: every request got its response.
  final begin
    if (END_CHECK && (wr_open != 0 || rd_open != 0 || aw_len_q.size() != 0)) begin
      $error("%s: at the end %0d writes and %0d reads outstanding, %0d W bursts owed", NAME,
             wr_open, rd_open, aw_len_q.size());
    end
  end
endmodule
