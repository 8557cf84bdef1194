// tb_prot_excl_model: reference model of exclusive accesses as the requesting die's SoC sees
// them (part of tb_prot_pkg), written from the AMBA AXI protocol specification (exclusive
// accesses section) and the protocol section of this specification (exclusive accesses pass
// through the bridges, and the partner's subordinate decides). Keyed by the original AXI ID of
// the subordinate port, not by the tag the partner sees: a bridge that gives the read and the
// write of one pair different tags makes the partner's monitor answer differently from this
// model.
// Calls, in the order the requests take effect at the partner's memory (the tests that use it
// run one request at a time): excl_read() gives the expected RRESP, write() and local_write()
// record a write, excl_write() gives the expected BRESP and records the write when it
// succeeds. expect_byte() gives a byte's expected value when the model knows it.
class tb_prot_excl_model;
  bit support;  // the partner's subordinate has a monitor per ID
  bit [MAX_ADDR_BITS-1:0] mon_lo[int unsigned];  // original ID -> monitored range
  bit [MAX_ADDR_BITS-1:0] mon_hi[int unsigned];
  bit [7:0] mem[bit [MAX_ADDR_BITS-1:0]];  // bytes written through the model

  function new(bit support_i);
    support = support_i;
  endfunction

  function void range(dnb_axi_txn t, output bit [MAX_ADDR_BITS-1:0] lo,
                      output bit [MAX_ADDR_BITS-1:0] hi);
    lo = t.addr;
    hi = t.addr + MAX_ADDR_BITS'(t.beats() * t.size_bytes()) - 1;
  endfunction

  function void clear_byte(bit [MAX_ADDR_BITS-1:0] a);
    int unsigned ids[$];
    foreach (mon_lo[i]) if (a >= mon_lo[i] && a <= mon_hi[i]) ids.push_back(i);
    foreach (ids[i]) begin
      mon_lo.delete(ids[i]);
      mon_hi.delete(ids[i]);
    end
  endfunction

  // Every strobed byte of write t (bus of bus_bytes) is written.
  function void write(dnb_axi_txn t, int unsigned bus_bytes);
    bit [MAX_ADDR_BITS-1:0] base;
    for (int unsigned k = 0; k < t.beats(); k++) begin
      base = t.beat_addr(k) & ~MAX_ADDR_BITS'(bus_bytes - 1);
      for (int unsigned b = 0; b < bus_bytes; b++) begin
        if (t.strb[k][b]) begin
          mem[base+MAX_ADDR_BITS'(b)] = t.data[k][8*b+:8];
          clear_byte(base + MAX_ADDR_BITS'(b));
        end
      end
    end
  endfunction

  // Another manager of the partner's memory writes n bytes from a.
  function void local_write(bit [MAX_ADDR_BITS-1:0] a, int unsigned n, bit [MAX_DATA_BITS-1:0] d);
    for (int unsigned i = 0; i < n; i++) begin
      mem[a+MAX_ADDR_BITS'(i)] = d[8*i+:8];
      clear_byte(a + MAX_ADDR_BITS'(i));
    end
  endfunction

  function bit [1:0] excl_read(dnb_axi_txn t);
    bit [MAX_ADDR_BITS-1:0] lo;
    bit [MAX_ADDR_BITS-1:0] hi;
    if (!support) return RESP_OKAY;
    range(t, lo, hi);
    mon_lo[int'(t.id)] = lo;
    mon_hi[int'(t.id)] = hi;
    return RESP_EXOKAY;
  endfunction

  function bit [1:0] excl_write(dnb_axi_txn t, int unsigned bus_bytes);
    bit [MAX_ADDR_BITS-1:0] lo;
    bit [MAX_ADDR_BITS-1:0] hi;
    int unsigned id = int'(t.id);
    if (!support) begin
      write(t, bus_bytes);
      return RESP_OKAY;
    end
    range(t, lo, hi);
    if (mon_lo.exists(id) && mon_lo[id] == lo && mon_hi[id] == hi) begin
      write(t, bus_bytes);
      return RESP_EXOKAY;
    end
    return RESP_OKAY;
  endfunction

  function bit expect_byte(bit [MAX_ADDR_BITS-1:0] a, output bit [7:0] v);
    if (!mem.exists(a)) return 0;
    v = mem[a];
    return 1;
  endfunction
endclass
