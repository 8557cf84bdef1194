// dnb_axi_txn: one AXI4 burst (part of dnb_axi_agent_pkg): the request (AW or AR fields), its
// beats (W data and strobes, or R data) and its responses (BRESP, or RRESP per beat).
// Widths are the widest of any shipped configuration (MAX_* of the package); a driver uses the
// low bits of its port. Beat addresses and byte lanes follow the AMBA AXI4 burst rules.
class dnb_axi_txn;
  bit is_write;
  bit [MAX_ID_BITS-1:0] id;
  bit [MAX_ADDR_BITS-1:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit [3:0] region;
  bit [MAX_DATA_BITS-1:0] data[$];  // one entry per beat (W data, or R data as received)
  bit [MAX_STRB_BITS-1:0] strb[$];  // W strobes per beat
  bit [1:0] resp[$];  // RRESP per beat, or BRESP in entry 0
  bit last[$];  // RLAST per beat as received
  int unsigned serial;  // order of creation or of observation, for messages
  longint unsigned t_start;  // time of the request handshake (monitor)
  longint unsigned t_end;  // time of the last handshake of the burst (monitor)

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  function int unsigned size_bytes();
    return 1 << size;
  endfunction

  // Address of beat k (AMBA AXI4 burst address rules; FIXED repeats the start address).
  function bit [MAX_ADDR_BITS-1:0] beat_addr(int unsigned k);
    bit [MAX_ADDR_BITS-1:0] nb;
    bit [MAX_ADDR_BITS-1:0] aligned;
    bit [MAX_ADDR_BITS-1:0] wrap_bytes;
    bit [MAX_ADDR_BITS-1:0] wrap_base;
    bit [MAX_ADDR_BITS-1:0] a;
    nb = MAX_ADDR_BITS'(size_bytes());
    aligned = addr & ~(nb - 1);
    if (burst == BURST_FIXED || k == 0) return addr;
    if (burst == BURST_INCR) return aligned + MAX_ADDR_BITS'(k) * nb;
    wrap_bytes = nb * MAX_ADDR_BITS'(beats());
    wrap_base = addr & ~(wrap_bytes - 1);
    a = aligned + MAX_ADDR_BITS'(k) * nb;
    if (a >= wrap_base + wrap_bytes) a -= wrap_bytes;
    return a;
  endfunction

  // Byte lanes [lo, hi] that beat k uses on a bus of bus_bytes (narrow and unaligned
  // transfers: the first beat of an unaligned burst starts at the address's lane).
  function void lanes(int unsigned k, int unsigned bus_bytes, output int unsigned lo,
                      output int unsigned hi);
    bit [MAX_ADDR_BITS-1:0] a;
    bit [MAX_ADDR_BITS-1:0] aligned;
    a = beat_addr(k);
    aligned = a & ~MAX_ADDR_BITS'(size_bytes() - 1);
    lo = int'(a % MAX_ADDR_BITS'(bus_bytes));
    hi = int'(aligned % MAX_ADDR_BITS'(bus_bytes)) + size_bytes() - 1;
  endfunction

  // Strobe mask of the lanes beat k may use.
  function bit [MAX_STRB_BITS-1:0] lane_mask(int unsigned k, int unsigned bus_bytes);
    int unsigned lo;
    int unsigned hi;
    bit [MAX_STRB_BITS-1:0] m;
    lanes(k, bus_bytes, lo, hi);
    m = '0;
    for (int unsigned b = lo; b <= hi; b++) m[b] = 1'b1;
    return m;
  endfunction

  // Copy of the request fields only (no beats, no responses).
  function dnb_axi_txn copy_req();
    dnb_axi_txn t = new();
    t.is_write = is_write;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.lock = lock;
    t.cache = cache;
    t.prot = prot;
    t.qos = qos;
    t.region = region;
    t.serial = serial;
    return t;
  endfunction

  // Request fields other than the ID are equal.
  function bit same_req(dnb_axi_txn o);
    return is_write == o.is_write && addr == o.addr && len == o.len && size == o.size &&
        burst == o.burst && lock == o.lock && cache == o.cache && prot == o.prot &&
        qos == o.qos && region == o.region;
  endfunction

  // o is this request as the partner may replay it (protocol section): unchanged, or for an
  // exclusive read an ordinary read with the other fields equal (exclusive fallback).
  function bit replayed_as(dnb_axi_txn o);
    bit fields;
    if (same_req(o)) return 1'b1;
    fields = addr == o.addr && len == o.len && size == o.size && burst == o.burst;
    fields = fields && cache == o.cache && prot == o.prot && qos == o.qos && region == o.region;
    return fields && !is_write && !o.is_write && lock && !o.lock;
  endfunction

  function string req_str();
    return $sformatf(
        "%s#%0d id=%0h addr=%0h len=%0d size=%0d burst=%0d",
        is_write ? "W" : "R",
        serial,
        id,
        addr,
        len,
        size,
        burst
    );
  endfunction
endclass
