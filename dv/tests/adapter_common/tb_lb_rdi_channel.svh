// RDI channel of one direction in the adapter loopback test, standing for the logical PHYs, the
// front ends and the lanes between the two adapters: every chunk the sending adapter hands over
// (rdi tx_valid && tx_ready) appears on the receiving adapter's rdi rx_valid/rx_data exactly
// delay cycles later, in order (receive side without backpressure). The transmit ready follows
// the lane cadence of the trained rate: one chunk every 2^(MAX_RATE - rate) cycles (rate section
// of the logical PHY), and only while the sending die's RDI state is ACTIVE. Optional
// corruption: per thousand chunks, corrupt_pm chunks get a burst of 1..burst_max flipped bits
// at a random position (the chunk counts as corrupted). flush() drops the chunks in flight
// (the PHY retrains). Checks the valid/ready hold rule of the RDI transmit side (interfaces
// section) while the sending die's RDI is ACTIVE. It also counts the chunks sent and, at
// 256-byte chunks, the DATA flits and their filled slots.
// Framing model (set_flit_bytes): from the "flits on the raw boundary" section of the formats
// specification it follows the flit boundaries in the chunks as sent (flits back to back on
// 4-byte granules; a PDS granule, then zero bytes to the end of the chunk, ends the chunk's
// flits; the first chunk after the sending die's TX gearbox flush starts a flit at byte 0, the
// flush beginning in the first cycle the sending die's link state is not LS_ACTIVE and no
// chunk is taken, adapter section, gearboxes) and checks that every PDS granule has its other
// bits zero and is followed by zero bytes only. With it, faults that hit one flit:
//  - header flip (hdr_flip_arm): bit hdr_flip_bit of the first header that starts in the next
//    chunk (with hdr_flip_at0: only a header at byte 0) is inverted, whatever its kind; with
//    hdr_flip_pds the next PDS granule instead, wherever it is in its chunk;
//  - credit loss by corruption (cred_kill): every CTRL flit whose credits-valid bit is set gets
//    that bit inverted (the CRC then drops the flit), so the credit update it carried is lost;
//  - credit loss by erasure (cred_erase): every CTRL flit is replaced by a good IDLE flit
//    (all-zero bytes with the CRC of the reference model, tb_crc_model), so the update it
//    carried vanishes without any error the receiver could see (a CTRL flit has no sequence
//    number).
class tb_lb_rdi_channel;
  typedef struct {
    logic [2047:0] data;
    int unsigned   release_cyc;
  } entry_t;

  virtual tb_lb_side_if              tx_vif;
  virtual tb_lb_side_if              rx_vif;
  dnb_dv_pkg::dnb_dv_report          rpt;
  string                             name;
  int unsigned                       chunk_bits;
  int unsigned                       period;
  entry_t                            q              [  $];
  // Knobs.
  int unsigned                       delay;
  int unsigned                       corrupt_pm;
  int unsigned                       burst_max;
  bit                                hdr_flip_arm;
  bit                                hdr_flip_at0;
  bit                                hdr_flip_pds;
  int unsigned                       hdr_flip_bit;
  bit                                cred_kill;
  bit                                cred_erase;
  // Framing model: flit size (0: off), kind of the flit in progress at the start of the next
  // chunk and its bytes already sent.
  int unsigned                       flit_bytes;
  bit                                in_flit;
  logic                     [   1:0] cur_kind;
  int unsigned                       cur_done;
  bit                                cur_erase;
  logic                     [   7:0] erase_bytes    [256];
  // Counts.
  int unsigned                       n_chunks;
  int unsigned                       n_data_flits;
  int unsigned                       n_data_slots;
  int unsigned                       n_corrupted;
  int unsigned                       n_flushed;
  int unsigned                       n_hdr_flips;
  int unsigned                       n_hdr_flip_kind[  4];
  int unsigned                       n_hdr_flip_bit [ 96];
  int unsigned                       n_cred_killed;
  int unsigned                       n_cred_erased;
  int unsigned                       n_flits_seen   [  4];
  int unsigned                       n_pds_bad;
  bit                                prev_stall;
  logic                     [2047:0] prev_data;

  function new(string n, virtual tb_lb_side_if txv, virtual tb_lb_side_if rxv,
               dnb_dv_pkg::dnb_dv_report r, int unsigned cb, int unsigned d);
    name = n;
    tx_vif = txv;
    rx_vif = rxv;
    rpt = r;
    chunk_bits = cb;
    delay = d;
    period = 1;
    corrupt_pm = 0;
    burst_max = 8;
    n_chunks = 0;
    n_data_flits = 0;
    n_data_slots = 0;
    n_corrupted = 0;
    n_flushed = 0;
    n_hdr_flips = 0;
    n_cred_killed = 0;
    n_cred_erased = 0;
    cred_erase = 1'b0;
    cur_erase = 1'b0;
    n_pds_bad = 0;
    for (int k = 0; k < 4; k++) n_hdr_flip_kind[k] = 0;
    for (int k = 0; k < 4; k++) n_flits_seen[k] = 0;
    for (int k = 0; k < 96; k++) n_hdr_flip_bit[k] = 0;
    hdr_flip_arm = 1'b0;
    hdr_flip_at0 = 1'b0;
    hdr_flip_pds = 1'b0;
    hdr_flip_bit = 0;
    cred_kill = 1'b0;
    flit_bytes = 0;
    in_flit = 1'b0;
    prev_stall = 1'b0;
  endfunction

  // Start following flit boundaries of flits of fb bytes (68 or 256), from a chunk boundary.
  function void set_flit_bytes(int unsigned fb);
    tb_crc_model::flit_t f;
    flit_bytes = fb;
    in_flit = 1'b0;
    f = tb_crc_model::fill('0, (fb == 256) ? dnb_pkg::FMT_256 : dnb_pkg::FMT_68);
    for (int b = 0; b < 256; b++) erase_bytes[b] = f[8*b+:8];
  endfunction

  function int unsigned hdr_bytes();
    return (flit_bytes == 256) ? dnb_pkg::H256_BYTES : dnb_pkg::H68_BYTES;
  endfunction

  // PDS header bytes: two, four at 256-byte flits (formats section).
  function int unsigned pds_bytes();
    return (flit_bytes == 256) ? 4 : 2;
  endfunction

  // Follows the flits of one chunk as sent (d before any fault) and applies the flit faults to
  // r. Byte b of the chunk is d[8b +: 8].
  function void frame(logic [2047:0] d, ref logic [2047:0] r, input int unsigned cyc);
    int unsigned       cb;
    int unsigned       pos;
    int unsigned       n;
    int unsigned       cbit;
    bit                first;
    logic        [1:0] k;
    cb = chunk_bits / 8;
    pos = 0;
    first = 1'b1;
    // Rest of a flit that started in an earlier chunk.
    if (in_flit) begin
      n = flit_bytes - cur_done;
      if (n > cb) n = cb;
      // Credit loss: the credits-valid bit is bit 24 of slot 0, just after the header.
      cbit = hdr_bytes() + 3;
      if (cur_erase) begin
        for (int unsigned b = 0; b < n; b++) r[8*b+:8] = erase_bytes[cur_done+b];
      end else if (cred_kill && cur_kind == dnb_pkg::FK_CTRL && cbit >= cur_done &&
                   cbit < cur_done + n && d[8*(cbit-cur_done)]) begin
        r[8*(cbit-cur_done)] = ~r[8*(cbit-cur_done)];
        n_cred_killed++;
      end
      cur_done += n;
      pos = n;
      if (cur_done == flit_bytes) in_flit = 1'b0;
    end
    while (pos < cb && !in_flit) begin
      k = d[8*pos+:2];
      n_flits_seen[k]++;
      if (hdr_flip_arm && (hdr_flip_pds ? k == dnb_pkg::FK_PDS :
                                          first && (!hdr_flip_at0 || pos == 0))) begin
        r[8*pos+hdr_flip_bit] = ~r[8*pos+hdr_flip_bit];
        hdr_flip_arm = 1'b0;
        n_hdr_flips++;
        n_hdr_flip_kind[k]++;
        n_hdr_flip_bit[hdr_flip_bit]++;
      end
      first = 1'b0;
      if (k == dnb_pkg::FK_PDS) begin
        // The rest of the chunk is padding: all zero after the kind field (the bits above the
        // chunk are zero).
        if ((d >> (8 * pos + 2)) != '0) begin
          n_pds_bad++;
          rpt.error($sformatf(
                    "%s: cycle %0d: PDS at chunk byte %0d, non-zero bits after it (bytes 15..0 %h)",
                    name,
                    cyc,
                    pos,
                    d[127:0]
                    ));
        end
        pos = cb;
        break;
      end
      n = flit_bytes;
      if (n > cb - pos) n = cb - pos;
      cbit = hdr_bytes() + 3;
      cur_erase = cred_erase && k == dnb_pkg::FK_CTRL;
      if (cur_erase) begin
        n_cred_erased++;
        for (int unsigned b = 0; b < n; b++) r[8*(pos+b)+:8] = erase_bytes[b];
      end else if (cred_kill && k == dnb_pkg::FK_CTRL && cbit < n && d[8*(pos+cbit)]) begin
        r[8*(pos+cbit)] = ~r[8*(pos+cbit)];
        n_cred_killed++;
      end
      cur_kind = k;
      cur_done = n;
      in_flit  = (n < flit_bytes);
      pos += n;
    end
  endfunction

  // Cadence of the trained rate: max_rate and rate are rate indices.
  function void set_rate(int unsigned max_rate, int unsigned rate);
    period = 1 << (max_rate - rate);
  endfunction

  function void flush();
    n_flushed += q.size();
    q.delete();
  endfunction

  function logic [2047:0] corrupt(logic [2047:0] d);
    int unsigned len;
    int unsigned start;
    logic [2047:0] r;
    r = d;
    len = $urandom_range(burst_max, 1);
    start = $urandom_range(chunk_bits - len, 0);
    for (int unsigned k = 0; k < len; k++) begin
      if (k == 0 || k == len - 1 || $urandom_range(1, 0) != 0) r[start+k] = ~r[start+k];
    end
    return r;
  endfunction

  function void sample (int unsigned cyc);
    entry_t        e;
    logic   [44:0] smap;
    // The hold rule binds while the sending die's RDI is ACTIVE; when the PHY leaves ACTIVE
    // (retrain) the chunk on offer is lost with the chunks in flight.
    if (tx_vif.rdi_state_sts != dnb_pkg::RDI_ACTIVE) prev_stall = 1'b0;
    if (prev_stall) begin
      rpt.check(tx_vif.rdi_tx_valid && tx_vif.rdi_tx_data == prev_data, {
                $sformatf(
                    "%s: cycle %0d: rdi tx_valid=%0b (data %s) before tx_ready; ",
                    name,
                    cyc,
                    tx_vif.rdi_tx_valid,
                    tx_vif.rdi_tx_data == prev_data ? "unchanged" : "changed"
                ),
                $sformatf(
                    "state_req %s, link state %s",
                    tx_vif.rdi_state_req.name(),
                    tx_vif.lsm_state.name()
                )
                });
    end
    prev_stall = tx_vif.rdi_tx_valid && !tx_vif.rdi_tx_ready;
    prev_data  = tx_vif.rdi_tx_data;
    if (!(tx_vif.rdi_tx_valid && tx_vif.rdi_tx_ready) && tx_vif.lsm_state != dnb_pkg::LS_ACTIVE)
    begin
      in_flit = 1'b0;
    end
    if (tx_vif.rdi_tx_valid && tx_vif.rdi_tx_ready) begin
      e.data = tx_vif.rdi_tx_data;  // bits above the chunk are zero
      n_chunks++;
      if (chunk_bits == 2048 && e.data[1:0] == dnb_pkg::FK_DATA) begin
        n_data_flits++;
        smap = e.data[80:36];
        for (int i = 0; i < 15; i++) if (smap[3*i+:3] != 3'd0) n_data_slots++;
      end
      if (flit_bytes != 0) frame(tx_vif.rdi_tx_data, e.data, cyc);
      if (corrupt_pm != 0 && $urandom_range(999, 0) < corrupt_pm) begin
        e.data = corrupt(e.data);
        n_corrupted++;
      end
      e.release_cyc = cyc + delay;
      q.push_back(e);
    end
  endfunction

  // Drives the receive side and the transmit ready for cycle cyc + 1.
  function void drive(int unsigned cyc);
    rx_vif.rdi_rx_valid <= 1'b0;
    if (q.size() != 0 && q[0].release_cyc <= cyc + 1) begin
      rx_vif.rdi_rx_valid <= 1'b1;
      rx_vif.rdi_rx_data  <= q[0].data;
      void'(q.pop_front());
    end
  endfunction

  function void drive_ready(int unsigned cyc, bit active);
    tx_vif.rdi_tx_ready <= active && ((cyc + 1) % period == 0);
  endfunction

  function bit empty();
    return q.size() == 0;
  endfunction
endclass
