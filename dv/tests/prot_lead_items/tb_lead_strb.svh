// tb_lead_strb: implied W strobes (part of tb_prot_lead_pkg), written from the formats section
// of the specification (protocol messages in slots, W strobes), apart from the design's and the
// agents' own address logic: with B = 2^AWSIZE bytes per transfer and D bytes per beat,
// transfer n starts at A_0 = AWADDR and, for n > 0, at floor(AWADDR/B)*B + n*B (INCR),
// Wb + ((AWADDR - Wb + n*B) mod L) with L = B*(AWLEN+1), Wb = floor(AWADDR/L)*L (WRAP), or
// AWADDR (FIXED); its byte lanes run from A_n mod D to (floor(A_n/B)*B + B - 1) mod D.
// Bus widths and sizes are powers of two, so the test bench's divisions are exact.
class tb_lead_strb;
  // Start address of transfer n of a burst.
  static function longint unsigned addr_n(longint unsigned awaddr, int unsigned size,
                                          bit [1:0] burst, int unsigned len, int unsigned n);
    longint unsigned b = longint'(1) << size;
    longint unsigned l = b * longint'(len + 1);
    longint unsigned wb = (awaddr / l) * l;
    if (n == 0 || burst == BURST_FIXED) return awaddr;
    if (burst == BURST_WRAP) return wb + ((awaddr - wb + longint'(n) * b) % l);
    return (awaddr / b) * b + longint'(n) * b;
  endfunction

  // Implied strobe of beat n on a bus of bus_bytes.
  static function bit [MAX_STRB_BITS-1:0] implied(longint unsigned awaddr, int unsigned size,
                                                  bit [1:0] burst, int unsigned len, int unsigned n,
                                                  int unsigned bus_bytes);
    longint unsigned b = longint'(1) << size;
    longint unsigned a = addr_n(awaddr, size, burst, len, n);
    int unsigned lo = int'(a % longint'(bus_bytes));
    int unsigned hi = int'(((a / b) * b + b - 1) % longint'(bus_bytes));
    bit [MAX_STRB_BITS-1:0] m = '0;
    for (int unsigned k = lo; k <= hi; k++) m[k] = 1'b1;
    return m;
  endfunction

  // Strobe bits of a bus of bus_bytes.
  static function bit [MAX_STRB_BITS-1:0] all_lanes(int unsigned bus_bytes);
    bit [MAX_STRB_BITS-1:0] m = '0;
    for (int unsigned k = 0; k < bus_bytes; k++) m[k] = 1'b1;
    return m;
  endfunction
endclass
