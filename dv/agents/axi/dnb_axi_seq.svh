// dnb_axi_seq: random AXI4 burst generator (part of dnb_axi_agent_pkg). Every burst it makes is
// legal AMBA AXI4: WRAP with 2, 4, 8 or 16 beats at an address aligned to SIZE, INCR inside
// one 4 KB page, FIXED of at most 16 beats (aligned to SIZE, or unaligned for
// knobs.fixed_unaligned_pct of them), SIZE up to the bus width, strobes only inside each beat's
// byte lanes. Data and strobes are filled with $urandom (randomize() is kept off this path).
// Exclusive accesses follow the restrictions of the AMBA AXI protocol specification (exclusive
// accesses section): knobs.lock_pct of the reads are exclusive INCR bursts of at most 16 beats
// and 128 bytes, a power of two bytes in all, at an address aligned to that total; the ID's
// exclusive read is then pending, and knobs.excl_pair_pct of the writes complete one pending
// pair: same ID, address, size, length and burst, LOCK set (the manager driver holds such a
// write until its exclusive read has completed).
class dnb_axi_seq;
  dnb_axi_knobs knobs;
  int unsigned  bus_bytes;
  int unsigned  serial;
  dnb_axi_txn   excl_rd[int unsigned];  // ID -> exclusive read whose write has not been made

  function new(dnb_axi_knobs k, int unsigned bus_bytes_i);
    knobs = k;
    bus_bytes = bus_bytes_i;
    serial = 0;
  endfunction

  static function int unsigned pct(int unsigned p);
    return ($urandom_range(99) < p) ? 1 : 0;
  endfunction

  // A burst with the given fields; data and strobes random (full strobes unless sparse).
  function dnb_axi_txn make(bit is_write, bit [MAX_ID_BITS-1:0] id, bit [MAX_ADDR_BITS-1:0] addr,
                            bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    dnb_axi_txn t = new();
    t.is_write = is_write;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.lock = 1'b0;
    t.cache = 4'($urandom);
    t.prot = 3'($urandom);
    t.qos = 4'($urandom);
    t.region = 4'($urandom);
    t.serial = serial++;
    if (is_write) fill_data(t);
    return t;
  endfunction

  // W data and strobes: random data; strobes are the beat's lanes, or a random subset of
  // them (possibly empty) when sparse_pct picks the beat.
  function void fill_data(dnb_axi_txn t);
    t.data.delete();
    t.strb.delete();
    for (int unsigned k = 0; k < t.beats(); k++) begin
      bit [MAX_DATA_BITS-1:0] d;
      bit [MAX_STRB_BITS-1:0] m;
      for (int unsigned w = 0; w < MAX_DATA_BITS / 32; w++) d[32*w+:32] = $urandom;
      m = t.lane_mask(k, bus_bytes);
      if (pct(knobs.sparse_pct) != 0) begin
        for (int unsigned b = 0; b < MAX_STRB_BITS; b++) begin
          if (m[b] && $urandom_range(1) == 0) m[b] = 1'b0;
        end
      end
      t.data.push_back(d);
      t.strb.push_back(m);
    end
  endfunction

  // An exclusive read: INCR, 1 to 16 beats (a power of two), at most 128 bytes in all, at an
  // address aligned to the total.
  function dnb_axi_txn excl_read(bit [MAX_ID_BITS-1:0] id);
    int unsigned max_size = $clog2(bus_bytes < 128 ? bus_bytes : 128);
    int unsigned size = $urandom_range(max_size);
    int unsigned max_lg = 7 - size;
    int unsigned lg = $urandom_range(max_lg < 4 ? max_lg : 4);
    int unsigned total = (1 << size) << lg;
    bit [MAX_ADDR_BITS-1:0] addr;
    dnb_axi_txn t;
    addr = knobs.addr_base + (MAX_ADDR_BITS'($urandom) % knobs.addr_span);
    addr = addr & ~MAX_ADDR_BITS'(total - 1);
    t = make(1'b0, id, addr, 8'((1 << lg) - 1), 3'(size), BURST_INCR);
    t.lock = 1'b1;
    return t;
  endfunction

  // The exclusive write that completes the pair of an exclusive read r.
  function dnb_axi_txn excl_write(dnb_axi_txn r);
    dnb_axi_txn t = make(1'b1, r.id, r.addr, r.len, r.size, r.burst);
    t.lock  = 1'b1;
    t.cache = r.cache;
    t.prot  = r.prot;
    return t;
  endfunction

  // One random legal burst.
  function dnb_axi_txn next(bit is_write);
    bit [2:0] max_size;
    bit [2:0] size;
    bit [1:0] burst;
    bit [7:0] len;
    bit [MAX_ADDR_BITS-1:0] addr;
    int unsigned nb;
    int unsigned room;
    dnb_axi_txn t;
    bit [MAX_ID_BITS-1:0] id;
    id = MAX_ID_BITS'($urandom_range(knobs.id_count - 1));
    if (is_write && excl_rd.size() != 0 && pct(knobs.excl_pair_pct) != 0) begin
      int unsigned ids[$];
      foreach (excl_rd[i]) ids.push_back(i);
      id = MAX_ID_BITS'(ids[$urandom_range(ids.size()-1)]);
      t  = excl_write(excl_rd[int'(id)]);
      excl_rd.delete(int'(id));
      return t;
    end
    if (!is_write && pct(knobs.lock_pct) != 0) begin
      t = excl_read(id);
      excl_rd[int'(id)] = t;
      return t;
    end
    max_size = 3'($clog2(bus_bytes));
    size = (pct(knobs.narrow_pct) != 0) ? 3'($urandom_range(int'(max_size))) : max_size;
    nb = 1 << size;
    addr = knobs.addr_base + (MAX_ADDR_BITS'($urandom) % knobs.addr_span);
    if (pct(knobs.wrap_pct) != 0) begin
      burst = BURST_WRAP;
      len   = 8'((2 << $urandom_range(3)) - 1);
      addr  = addr & ~MAX_ADDR_BITS'(nb - 1);
    end else if (pct(knobs.fixed_pct) != 0) begin
      burst = BURST_FIXED;
      len   = 8'($urandom_range(knobs.max_len < 15 ? knobs.max_len : 15));
      // AXI4 allows an unaligned FIXED burst: every beat uses the start address's lanes.
      if (knobs.fixed_unaligned_pct == 0 || pct(knobs.fixed_unaligned_pct) == 0) begin
        addr = addr & ~MAX_ADDR_BITS'(nb - 1);
      end
    end else begin
      burst = BURST_INCR;
      if (pct(knobs.unaligned_pct) == 0) addr = addr & ~MAX_ADDR_BITS'(nb - 1);
      // Beats that fit before the 4 KB boundary, counted from the aligned start.
      room = (4096 - (int'(addr[11:0]) & ~int'(nb - 1))) / nb;
      len  = 8'($urandom_range(knobs.max_len));
      if (int'(len) + 1 > room) len = 8'(room - 1);
    end
    return make(is_write, id, addr, len, size, burst);
  endfunction
endclass
