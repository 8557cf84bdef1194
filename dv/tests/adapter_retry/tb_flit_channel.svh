// Lossy flit channel of one direction: takes the flits the sending side's retry transmitter
// sends (with random backpressure on out.ready) and presents them, in order, to the receiving
// side's CRC checker and unpacker model after base_lat plus up to jitter cycles (no
// backpressure on the receive side). Faults, decided per flit as it leaves the channel, for
// DATA and CTRL flits alike:
//  - drop: bits of the CRC field flipped (the flit is lost to the CRC check);
//  - corrupt: a burst of 1..CRC-width bits flipped inside the covered bytes (always detected,
//    CRC section of the formats specification);
//  - remove: the flit vanishes (a lost RDI chunk or a framing slip); in the 256-byte format
//    always, in the 68-byte format only with seq_faults set;
//  - repeat (seq_faults): the flit is presented twice, the copy in the next cycle;
//  - swap (seq_faults): the flit changes places with the one after it (reordering);
//  - corrupt_all, corrupt_next_ack (the next N flits that carry an ack or nak),
//    corrupt_data_at (the DATA flit that many DATA flits from now), corrupt_replay_at (that
//    many DATA flits after the next replay-start CTRL flit).
//  - reject (reject_next): the next DATA flits that leave good are made ones the receiver must
//    reject (formats section, destinations), in turn: stack_id 1 (management stack, not
//    enabled), stack_id and proto_id 1 (reserved), a reserved slot type in slot 0; the CRC is
//    recomputed with the flit's sequence number (found from the good flit's syndrome), so only
//    the destination check can catch it, as it would a faulty partner's flit. (A slot type of
//    the other AXI destination is not checked by the receiver, by the specification, and is
//    not injected.)
// Removed, repeated and swapped flits reach the receiver unchanged, so only the sequence
// protection of both protected formats (the 256-byte header's seq, the 68-byte implicit
// number) can catch them. Raw format: no faults (Raw has no CRC). Each presented flit carries
// a corrupt tag for the unpacker model.
class tb_flit_channel;
  typedef tb_crc_model::flit_t flit_t;
  typedef struct {
    flit_t flit;
    int unsigned release_cyc;
    bit fixed;  // fate already decided: presented good (a repeat copy, a swapped flit)
  } entry_t;

  virtual tb_retry_side_if  tx_vif;
  virtual tb_retry_side_if  rx_vif;
  dnb_dv_pkg::dnb_dv_report rpt;
  string                    name;
  dnb_pkg::fmt_e            fmt;
  int unsigned              raw_bytes;
  entry_t                   q                                                        [$];
  int unsigned              last_release;
  // Knobs.
  int unsigned              base_lat;
  int unsigned              jitter;
  int unsigned              ready_pct;
  int unsigned              drop_pm;
  int unsigned              corrupt_pm;
  int unsigned              remove_pm;
  int unsigned              repeat_pm;
  int unsigned              swap_pm;
  bit                       seq_faults;
  bit                       corrupt_all;
  int unsigned              corrupt_next_ack;
  int unsigned              corrupt_data_at;
  int unsigned              corrupt_replay_at;
  bit                       replay_armed;
  // The flit presented in the current cycle.
  bit                       presented_corrupt;
  bit                       presented_reject;
  int unsigned              reject_next;
  int unsigned              reject_vars;  // variants cycled (3; fewer for debugging)
  int unsigned              n_reject_inj;
  int unsigned              n_reject_var                                             [3];
  // Counts.
  int unsigned              n_in;
  int unsigned              n_out;
  int unsigned              n_faulty;
  int unsigned              n_faulty_data;
  int unsigned              n_faulty_ctrl;
  int unsigned              n_faulty_ack;
  int unsigned              n_removed;
  int unsigned              n_removed_data;
  int unsigned              n_repeated;
  int unsigned              n_repeated_data;
  int unsigned              n_swapped;
  int unsigned              n_swapped_data;  // swaps of two DATA flits

  function new(string n, virtual tb_retry_side_if txv, virtual tb_retry_side_if rxv,
               dnb_dv_pkg::dnb_dv_report r);
    name = n;
    tx_vif = txv;
    rx_vif = rxv;
    rpt = r;
    base_lat = 6;
    jitter = 0;
    ready_pct = 100;
    clean();
    last_release = 0;
    presented_corrupt = 1'b0;
    presented_reject = 1'b0;
    reject_next = 0;
    if (!$value$plusargs("reject_vars=%d", reject_vars) || reject_vars == 0 || reject_vars > 3)
      reject_vars = 3;
    n_reject_inj = 0;
    for (int v = 0; v < 3; v++) n_reject_var[v] = 0;
    n_in = 0;
    n_out = 0;
    n_faulty = 0;
    n_faulty_data = 0;
    n_faulty_ctrl = 0;
    n_faulty_ack = 0;
    n_removed = 0;
    n_removed_data = 0;
    n_repeated = 0;
    n_repeated_data = 0;
    n_swapped = 0;
    n_swapped_data = 0;
    seq_faults = 1'b0;
  endfunction

  // Faults that only the sequence protection can catch: removed, repeated or swapped flits.
  function int unsigned n_seq_faults();
    return n_removed + n_repeated + n_swapped;
  endfunction

  function void configure(dnb_pkg::fmt_e f, int unsigned rb);
    fmt = f;
    raw_bytes = rb;
  endfunction

  // No faults from now on.
  function void clean();
    drop_pm = 0;
    corrupt_pm = 0;
    remove_pm = 0;
    repeat_pm = 0;
    swap_pm = 0;
    corrupt_all = 1'b0;
    corrupt_next_ack = 0;
    corrupt_data_at = 0;
    corrupt_replay_at = 0;
    replay_armed = 1'b0;
  endfunction

  function bit empty();
    return q.size() == 0;
  endfunction

  function void sample (int unsigned cyc);
    entry_t e;
    int unsigned rel;
    if (tx_vif.out_valid && tx_vif.out_ready) begin
      rel = cyc + base_lat + $urandom_range(jitter, 0);
      if (rel <= last_release) rel = last_release + 1;
      last_release = rel;
      e.flit = tx_vif.out_flit;
      e.release_cyc = rel;
      e.fixed = 1'b0;
      q.push_back(e);
      n_in++;
    end
  endfunction

  // Flip a burst inside the covered bytes (payload) or the CRC field (crc_field).
  function flit_t flip_burst(flit_t f, bit crc_field);
    int unsigned w;
    int unsigned cov;
    int unsigned len;
    int unsigned start;
    flit_t       r;
    r = f;
    w = tb_crc_model::crc_bits(fmt);
    cov = 8 * tb_crc_model::covered_bytes(fmt);
    len = $urandom_range(w, 1);
    start = crc_field ? cov + $urandom_range(w - len, 0) : $urandom_range(cov - len, 0);
    for (int unsigned k = 0; k < len; k++) begin
      if (k == 0 || k == len - 1 || $urandom_range(1, 0) != 0) begin
        r[tb_crc_model::serial_bit(start+k)] = ~r[tb_crc_model::serial_bit(start+k)];
      end
    end
    return r;
  endfunction

  // Syndrome of a flit: computed CRC XOR received field. The CRC is linear, so an error pattern
  // is detectable exactly when it changes the syndrome, whatever else (a sequence number)
  // enters the computation.
  function logic [31:0] syndrome(flit_t f);
    return tb_crc_model::compute(f, fmt) ^ tb_crc_model::field(f, fmt);
  endfunction

  // Sequence number a good DATA flit was sent with: the one whose SEQ_TERM is its syndrome.
  function logic [7:0] seq_of(flit_t f);
    for (int unsigned s = 0; s < 256; s++) begin
      if (tb_crc_model::seq_term(fmt, 8'(s)) == syndrome(f)) return 8'(s);
    end
    rpt.error($sformatf("%s: DATA flit whose syndrome is no sequence term", name));
    return '0;
  endfunction

  // The DATA flit f made unacceptable in variant v (see the header), with a good CRC.
  function flit_t make_reject(flit_t f, int unsigned v);
    flit_t       r;
    int unsigned smap;
    r = f;
    smap = (fmt == dnb_pkg::FMT_256) ? 36 : 4;
    case (v)
      0: begin
        r[2] = 1'b1;
        r[3] = 1'b0;
      end
      1: begin
        r[2] = 1'b1;
        r[3] = 1'b1;
      end
      default: r[smap+:3] = dnb_pkg::ST_RSVD;
    endcase
    return tb_crc_model::fill_seq(r, fmt, seq_of(f));
  endfunction

  // Decide the fate of a leaving flit: 0 good, 1 corrupt (CRC field or payload), 2 removed,
  // 3 repeated, 4 swapped with the next one.
  function int unsigned fate(flit_t f);
    bit                  is_data;
    bit                  is_ack;
    dnb_pkg::ctrl_slot_t c;
    if (fmt == dnb_pkg::FMT_RAW) return 0;
    is_data = tb_retry_flit::kind(f) == dnb_pkg::FK_DATA;
    is_ack  = tb_retry_flit::carries_ack(f, fmt, raw_bytes);
    if (tb_retry_flit::kind(f) == dnb_pkg::FK_CTRL) begin
      c = tb_retry_flit::ctrl(f, fmt, raw_bytes);
      if (c.replay_start) replay_armed = (corrupt_replay_at != 0);
    end
    if (corrupt_all) return 1;
    if (is_ack && corrupt_next_ack != 0) begin
      corrupt_next_ack--;
      return 1;
    end
    if (is_data && corrupt_data_at != 0) begin
      corrupt_data_at--;
      if (corrupt_data_at == 0) return 1;
    end
    if (is_data && replay_armed && corrupt_replay_at != 0) begin
      corrupt_replay_at--;
      if (corrupt_replay_at == 0) begin
        replay_armed = 1'b0;
        return 1;
      end
    end
    if ((fmt == dnb_pkg::FMT_256 || seq_faults) && $urandom_range(999, 0) < remove_pm) return 2;
    if (seq_faults && $urandom_range(999, 0) < repeat_pm) return 3;
    if (seq_faults && $urandom_range(999, 0) < swap_pm && q.size() != 0) return 4;
    if ($urandom_range(999, 0) < drop_pm + corrupt_pm) return 1;
    return 0;
  endfunction

  // Per thousand of the faults that hit the CRC field rather than the covered bytes.
  function int unsigned drop_share();
    if (drop_pm + corrupt_pm == 0) return 500;
    return (drop_pm * 1000) / (drop_pm + corrupt_pm);
  endfunction

  function void drive(int unsigned cyc);
    entry_t      e;
    int unsigned fa;
    flit_t       f;
    tx_vif.out_ready <= ($urandom_range(99, 0) < ready_pct);
    presented_corrupt = 1'b0;
    presented_reject  = 1'b0;
    rx_vif.rx_valid <= 1'b0;
    while (q.size() != 0 && q[0].release_cyc <= cyc + 1) begin
      e  = q.pop_front();
      fa = e.fixed ? 0 : fate(e.flit);
      f  = e.flit;
      if (fa == 4) begin
        // The next flit goes first; this one follows it, unchanged.
        n_swapped++;
        if (tb_retry_flit::kind(
                f
            ) == dnb_pkg::FK_DATA && tb_retry_flit::kind(
                q[0].flit
            ) == dnb_pkg::FK_DATA) begin
          n_swapped_data++;
        end
        e.fixed = 1'b1;
        e.release_cyc = cyc + 1;
        q[0].fixed = 1'b1;
        q.insert(1, e);
        continue;
      end
      if (fa == 3) begin
        n_repeated++;
        if (tb_retry_flit::kind(f) == dnb_pkg::FK_DATA) n_repeated_data++;
        e.fixed = 1'b1;
        e.release_cyc = cyc + 2;
        q.push_front(e);
        fa = 0;
      end
      if (fa == 2) begin
        n_removed++;
        if (tb_retry_flit::kind(f) == dnb_pkg::FK_DATA) n_removed_data++;
        continue;
      end
      if (fa == 1) begin
        n_faulty++;
        if (tb_retry_flit::kind(f) == dnb_pkg::FK_DATA) n_faulty_data++;
        if (tb_retry_flit::kind(f) == dnb_pkg::FK_CTRL) n_faulty_ctrl++;
        if (tb_retry_flit::carries_ack(f, fmt, raw_bytes)) n_faulty_ack++;
        f = flip_burst(f, $urandom_range(999, 0) < drop_share());
        if (syndrome(f) == syndrome(e.flit)) begin
          rpt.error($sformatf("%s: injected error not detectable by the model", name));
        end
      end
      presented_corrupt = (fa == 1);
      if (fa == 0 && reject_next != 0 && fmt != dnb_pkg::FMT_RAW && tb_retry_flit::kind(
              f
          ) == dnb_pkg::FK_DATA) begin
        f = make_reject(f, n_reject_inj % reject_vars);
        n_reject_var[n_reject_inj%reject_vars]++;
        n_reject_inj++;
        reject_next--;
        presented_reject = 1'b1;
      end
      rx_vif.rx_valid <= 1'b1;
      rx_vif.rx_flit  <= f;
      n_out++;
      break;
    end
  endfunction
endclass
