// tb_prot_fdi_loop: flit-level model of two dies' adapters and PHYs joined back to back, for
// the protocol layer tests. Written from the interfaces section (FDI) and the formats section
// (credits) of the specification; it has no CRC, retry or lanes.
//
// Per direction (die A to die B and B to A), link clock:
//  - transmit: per class, the sender's FDI items (a header item: 1 header slot, tx_data[127:0];
//    a beat item: its tx_lead_count lead header slots, tx_lead[0] first, then BEAT_SLOTS data
//    slots, slot k = tx_data[128k +: 128]) are taken with valid/ready into a class slot buffer;
//    tx_ready is registered and random at ready_pct, and low when the buffer could not take the
//    largest item;
//  - flits: FLIT_NUM flit times every FLIT_DEN cycles, spread evenly (the lane rate: one
//    256-byte flit per cycle at Baseband-DFE, a 68-byte flit per 4.25 cycles of 16 bytes at
//    RF-control: FLIT_NUM 4, FLIT_DEN 17). In a flit time (unless a random idle flit is sent,
//    idle_pct) one flit of up to FLIT_SLOTS slots is built from the class buffers, the first
//    class rotating per flit and each class giving as many slots as remain (so messages span
//    flits and classes interleave);
//  - receive: DELAY cycles after it was built, the flit's slots appear on the receiver's rx_slot
//    per class, compacted and in order, with rx_hdr, for one cycle;
//  - credits (formats and adapter sections): with HDR_CREDITS (256-byte flits) the receiver's
//    cred_released counts, delayed by DELAY cycles, are copied to the sender's cred_partner one
//    class per cycle in rotation (as flit headers carry them). Without it (68-byte flits have no
//    header field) counts travel only in CTRL flits: when a count has changed and no CTRL flit
//    has gone for CREDIT_TIMEOUT cycles, or none has gone for 16 x CREDIT_TIMEOUT + 15 cycles
//    (the periodic resend), the next flit time of that direction carries a CTRL flit instead of
//    slots, and its three counts reach the sender DELAY cycles later;
//  - check (rpt): per class and direction, the slots taken from the sender since link up minus
//    the count last given to its cred_partner (modulo 4096) never exceed CREDIT_SLOTS: the
//    sender only sends with credits, so the receiver's pool never overflows. A B header item
//    of the response class costs no credit (formats section, credits: the receiver holds B
//    headers outside its pool), so its slot is carried but not counted.
//  - link loss: while link_up_i is low both fdi.link_up are low, every buffer and flit in
//    flight is dropped, cred_partner is zero and the credit check restarts.
// Counters for the tests: slots per class and direction, data flits, CTRL flits.
module tb_prot_fdi_loop #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter int unsigned DELAY = 14,
    parameter int unsigned FLIT_NUM = 1,
    parameter int unsigned FLIT_DEN = 1,
    parameter bit HDR_CREDITS = 1'b1,
    parameter int unsigned CREDIT_TIMEOUT = 64
) (
    // Link clock and reset
    input logic              clk_i,
    input logic              rst_ni,
    // Link state set by the test
    input logic              link_up_i,
    // The two dies' FDIs (this model is their adapter)
          dnb_fdi_if.adapter fdi_a,
          dnb_fdi_if.adapter fdi_b
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;
  import dnb_dv_pkg::*;

  localparam int unsigned NCL = NUM_CLASSES;
  localparam int unsigned BS = beat_slots(CFG);
  localparam int unsigned FS = flit_slots(CFG);
  localparam int unsigned POOL = CFG.CREDIT_SLOTS;
  localparam int unsigned ML = MAX_LEAD_SLOTS;
  localparam int unsigned BUF_LIMIT = 2 * FS + BS + ML;
  localparam int unsigned CNTW = $clog2(FS + 1);

  typedef struct {
    bit hdr;
    bit [SLOT_BITS-1:0] slot;
  } slot_t;

  typedef struct {
    longint unsigned due;
    slot_t s[NCL][$];
  } flit_t;

  dnb_dv_report rpt;

  // Knobs, set by the test through the hierarchy.
  int unsigned ready_pct;
  int unsigned idle_pct;

  // State per direction d: 0 is A to B, 1 is B to A.
  slot_t buf_q[2][NCL][$];
  flit_t fly_q[2][$];
  bit [11:0] cred_dly[2][$];  // {class counts} per cycle, flattened below
  bit [11:0] cred_hist[2][NCL][$];  // receiver's cred_released history per class
  bit [11:0] sent_cnt[2][NCL];  // slots taken from the sender since link up, mod 4096
  bit [11:0] given[2][NCL];  // count last given to the sender's cred_partner
  longint unsigned slots_tx[2][NCL];
  longint unsigned flits[2];
  longint unsigned cyc;
  int unsigned first_cl[2];
  int unsigned rot;
  int unsigned flit_acc;  // flit times owed, times FLIT_DEN
  // CTRL-flit credit path, per direction: counts in flight {due, counts}, last sent, age.
  longint unsigned ctrl_due[2][$];
  bit [NCL-1:0][11:0] ctrl_cnt[2][$];
  bit [NCL-1:0][11:0] ctrl_last[2];
  longint unsigned ctrl_age[2];
  longint unsigned ctrl_flits[2];

  initial begin
    rpt = new("fdi_loop");
    ready_pct = 100;
    idle_pct = 0;
    cyc = 0;
    rot = 0;
    flit_acc = 0;
    for (int d = 0; d < 2; d++) begin
      first_cl[d] = 0;
      flits[d] = 0;
      ctrl_flits[d] = 0;
      ctrl_age[d] = 0;
      ctrl_last[d] = '0;
      for (int c = 0; c < NCL; c++) begin
        sent_cnt[d][c] = 0;
        given[d][c] = 0;
        slots_tx[d][c] = 0;
      end
    end
  end

  // Drop every buffered and flying slot of both directions.
  function automatic void flush();
    for (int d = 0; d < 2; d++) begin
      fly_q[d].delete();
      for (int c = 0; c < NCL; c++) begin
        buf_q[d][c].delete();
        cred_hist[d][c].delete();
        sent_cnt[d][c] = 0;
        given[d][c] = 0;
      end
      ctrl_due[d].delete();
      ctrl_cnt[d].delete();
      ctrl_last[d] = '0;
      ctrl_age[d]  = 0;
    end
  endfunction

  // The receiver's released counts that travel against direction d (direction 0 carries
  // die B's counts for die A's sending, so they come from fdi_b).
  function automatic bit [NCL-1:0][11:0] released(int d);
    bit [NCL-1:0][11:0] r;
    for (int c = 0; c < NCL; c++) r[c] = d == 0 ? fdi_b.cred_released[c] : fdi_a.cred_released[c];
    return r;
  endfunction

  // One flit time of the flits carrying direction d's credits (the partner's flits): a CTRL
  // flit when its counts are due, else a data flit of direction e (the same flit stream).
  function automatic void flit_time(int e);
    int d = 1 - e;  // the credits of direction d ride in direction e's flits
    bit [NCL-1:0][11:0] r = released(d);
    if (!HDR_CREDITS && ((r != ctrl_last[d] && ctrl_age[d] >= CREDIT_TIMEOUT) ||
                         ctrl_age[d] >= 16 * CREDIT_TIMEOUT + 15)) begin
      ctrl_due[d].push_back(cyc + DELAY);
      ctrl_cnt[d].push_back(r);
      ctrl_last[d] = r;
      ctrl_age[d]  = 0;
      ctrl_flits[e]++;
    end else if ($urandom_range(99) >= idle_pct) begin
      build(e);
    end
  endfunction

  // Take one sender's accepted items (handshakes of this edge) into its class buffers and
  // check that it held credits for them.
  function automatic void take(int d, logic [NCL-1:0] valid, logic [NCL-1:0] ready,
                               logic [NCL-1:0] hdr, logic [NCL-1:0][CFG.AXI_DATA_BITS-1:0] data,
                               logic [NCL-1:0][LEAD_COUNT_BITS-1:0] lead_count,
                               logic [NCL-1:0][ML-1:0][SLOT_BITS-1:0] lead);
    for (int c = 0; c < NCL; c++) begin
      if (valid[c] && ready[c]) begin
        int unsigned nl = hdr[c] ? 0 : int'(lead_count[c]);
        int unsigned n = hdr[c] ? 1 : nl + BS;
        rpt.check(nl <= ML, $sformatf("dir %0d class %0d: %0d lead slots", d, c, nl));
        for (int unsigned k = 0; k < nl && k < ML; k++) begin
          slot_t s;
          s.hdr  = 1'b1;
          s.slot = lead[c][k];
          buf_q[d][c].push_back(s);
        end
        for (int unsigned k = 0; k < n - nl; k++) begin
          slot_t s;
          s.hdr  = hdr[c];
          s.slot = data[c][SLOT_BITS*k+:SLOT_BITS];
          buf_q[d][c].push_back(s);
        end
        if (!(c == int'(CL_RSP) && hdr[c] && data[c][3:0] == 4'(MSG_B))) sent_cnt[d][c] += 12'(n);
        slots_tx[d][c] += n;
        rpt.check(12'(sent_cnt[d][c] - given[d][c]) <= 12'(POOL), $sformatf(
                  "dir %0d class %0d: %0d slots unreturned, pool %0d",
                  d,
                  c,
                  12'(sent_cnt[d][c] - given[d][c]),
                  POOL
                  ));
      end
    end
  endfunction

  // Build one flit of direction d from the class buffers.
  function automatic void build(int d);
    flit_t f;
    int unsigned room = FS;
    f.due = cyc + DELAY;
    for (int i = 0; i < NCL; i++) begin
      int c = (first_cl[d] + i) % NCL;
      while (room != 0 && buf_q[d][c].size() != 0) begin
        f.s[c].push_back(buf_q[d][c].pop_front());
        room--;
      end
    end
    first_cl[d] = (first_cl[d] + 1) % NCL;
    if (room != FS) begin
      fly_q[d].push_back(f);
      flits[d]++;
    end
  endfunction

  // Drive the receiver's rx_* of direction d (the flit due now, or nothing).
  function automatic void deliver_b(flit_t f, bit have);
    for (int c = 0; c < NCL; c++) begin
      logic [FS-1:0] h = '0;
      int unsigned n = have ? f.s[c].size() : 0;
      for (int unsigned i = 0; i < n; i++) begin
        h[i] = f.s[c][i].hdr;
        fdi_b.rx_slot[c][i] <= f.s[c][i].slot;
      end
      fdi_b.rx_count[c] <= CNTW'(n);
      fdi_b.rx_hdr[c]   <= h;
    end
  endfunction

  function automatic void deliver_a(flit_t f, bit have);
    for (int c = 0; c < NCL; c++) begin
      logic [FS-1:0] h = '0;
      int unsigned n = have ? f.s[c].size() : 0;
      for (int unsigned i = 0; i < n; i++) begin
        h[i] = f.s[c][i].hdr;
        fdi_a.rx_slot[c][i] <= f.s[c][i].slot;
      end
      fdi_a.rx_count[c] <= CNTW'(n);
      fdi_a.rx_hdr[c]   <= h;
    end
  endfunction

  function automatic bit buf_room(int d, int c);
    return buf_q[d][c].size() + BS + ML <= BUF_LIMIT && $urandom_range(99) < ready_pct;
  endfunction

  // One rising edge of the model (a function: its queue updates are blocking by design).
  function automatic void step();
    flit_t f;
    bit have;
    cyc++;
    if (!rst_ni || !link_up_i) begin
      flush();
      fdi_a.link_up <= 1'b0;
      fdi_b.link_up <= 1'b0;
      fdi_a.tx_ready <= '0;
      fdi_b.tx_ready <= '0;
      fdi_a.rx_count <= '0;
      fdi_b.rx_count <= '0;
      fdi_a.cred_partner <= '0;
      fdi_b.cred_partner <= '0;
    end else begin
      fdi_a.link_up <= 1'b1;
      fdi_b.link_up <= 1'b1;
      take(0, fdi_a.tx_valid, fdi_a.tx_ready, fdi_a.tx_hdr, fdi_a.tx_data, fdi_a.tx_lead_count,
           fdi_a.tx_lead);
      take(1, fdi_b.tx_valid, fdi_b.tx_ready, fdi_b.tx_hdr, fdi_b.tx_data, fdi_b.tx_lead_count,
           fdi_b.tx_lead);
      // Flit times.
      for (int d = 0; d < 2; d++) ctrl_age[d]++;
      flit_acc += FLIT_NUM;
      if (flit_acc >= FLIT_DEN) begin
        flit_acc -= FLIT_DEN;
        flit_time(0);
        flit_time(1);
      end
      // Delivery: A to B on fdi_b, B to A on fdi_a.
      have = fly_q[0].size() != 0 && fly_q[0][0].due <= cyc;
      if (have) f = fly_q[0].pop_front();
      deliver_b(f, have);
      have = fly_q[1].size() != 0 && fly_q[1][0].due <= cyc;
      if (have) f = fly_q[1].pop_front();
      deliver_a(f, have);
      // Credits: B's released counts go back to A (direction 0), A's to B (direction 1).
      for (int c = 0; c < NCL; c++) begin
        cred_hist[0][c].push_back(fdi_b.cred_released[c]);
        cred_hist[1][c].push_back(fdi_a.cred_released[c]);
      end
      rot = (rot + 1) % NCL;
      for (int c = 0; c < NCL; c++) begin
        for (int d = 0; d < 2; d++) begin
          bit [11:0] v;
          if (cred_hist[d][c].size() > DELAY) v = cred_hist[d][c].pop_front();
          else v = given[d][c];
          if (HDR_CREDITS && c == rot) given[d][c] = v;
        end
      end
      for (int d = 0; d < 2; d++) begin
        while (!HDR_CREDITS && ctrl_due[d].size() != 0 && ctrl_due[d][0] <= cyc) begin
          bit [NCL-1:0][11:0] v = ctrl_cnt[d].pop_front();
          void'(ctrl_due[d].pop_front());
          for (int c = 0; c < NCL; c++) given[d][c] = v[c];
        end
      end
      fdi_a.cred_partner <= {given[0][2], given[0][1], given[0][0]};
      fdi_b.cred_partner <= {given[1][2], given[1][1], given[1][0]};
      for (int c = 0; c < NCL; c++) begin
        fdi_a.tx_ready[c] <= buf_room(0, c);
        fdi_b.tx_ready[c] <= buf_room(1, c);
      end
    end
  endfunction

  always @(posedge clk_i) step();
endmodule
