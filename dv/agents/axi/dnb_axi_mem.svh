// dnb_axi_mem: sparse byte memory behind a subordinate agent (part of dnb_axi_agent_pkg).
// A byte never written reads as a fixed hash of its address, so reads return varied data.
class dnb_axi_mem;
  bit [7:0] mem[bit [MAX_ADDR_BITS-1:0]];

  function bit [7:0] read_byte(bit [MAX_ADDR_BITS-1:0] a);
    bit [31:0] h;
    if (mem.exists(a)) return mem[a];
    h = 32'(a) * 32'h9E3779B1 ^ 32'(a >> 32);
    return h[31:24] ^ h[23:16] ^ h[15:8] ^ h[7:0];
  endfunction

  function void write_byte(bit [MAX_ADDR_BITS-1:0] a, bit [7:0] d);
    mem[a] = d;
  endfunction

  // Write beat k of t: every byte lane whose strobe is set, at the beat's bus-aligned address.
  function void write_beat(dnb_axi_txn t, int unsigned k, int unsigned bus_bytes);
    bit [MAX_ADDR_BITS-1:0] base;
    base = t.beat_addr(k) & ~MAX_ADDR_BITS'(bus_bytes - 1);
    for (int unsigned b = 0; b < bus_bytes; b++) begin
      if (t.strb[k][b]) write_byte(base + MAX_ADDR_BITS'(b), t.data[k][8*b+:8]);
    end
  endfunction

  // Data of beat k of t: every byte lane of the bus, from the beat's bus-aligned address.
  function bit [MAX_DATA_BITS-1:0] read_beat(dnb_axi_txn t, int unsigned k, int unsigned bus_bytes);
    bit [MAX_ADDR_BITS-1:0] base;
    bit [MAX_DATA_BITS-1:0] d;
    base = t.beat_addr(k) & ~MAX_ADDR_BITS'(bus_bytes - 1);
    d = '0;
    for (int unsigned b = 0; b < bus_bytes; b++) d[8*b+:8] = read_byte(base + MAX_ADDR_BITS'(b));
    return d;
  endfunction
endclass
