// dnb_axis_seq: random AXI4-Stream packet generator (part of dnb_axi_agent_pkg). A packet is 1
// to max_beats beats of one TDEST (0 .. dest_count-1) ending with TLAST; TKEEP is all ones
// except on the TLAST beat, which keeps 1 to bus_bytes bytes from byte 0. With bad_keep_pct a
// packet's TLAST beat (or a middle beat) gets a TKEEP pattern outside that rule instead.
class dnb_axis_seq;
  int unsigned bus_bytes;
  int unsigned max_beats = 12;
  int unsigned dest_count = 4;
  int unsigned short_last_pct = 50;  // TLAST beats with fewer than bus_bytes bytes
  int unsigned bad_keep_pct = 0;
  int unsigned serial;

  function new(int unsigned bus_bytes_i);
    bus_bytes = bus_bytes_i;
    serial = 0;
  endfunction

  function bit [MAX_STRB_BITS-1:0] ones(int unsigned n);
    bit [MAX_STRB_BITS-1:0] m = '0;
    for (int unsigned b = 0; b < n; b++) m[b] = 1'b1;
    return m;
  endfunction

  // Append one packet's beats to q.
  function void packet(ref dnb_axis_beat q[$]);
    int unsigned n;
    bit [7:0] dest;
    int unsigned bad_at;
    n = $urandom_range(max_beats, 1);
    dest = 8'($urandom_range(dest_count - 1));
    bad_at = (dnb_axi_seq::pct(bad_keep_pct) != 0) ? $urandom_range(n - 1) : n;
    for (int unsigned k = 0; k < n; k++) begin
      dnb_axis_beat b = new();
      for (int unsigned w = 0; w < MAX_DATA_BITS / 32; w++) b.data[32*w+:32] = $urandom;
      b.dest = dest;
      b.user = 8'($urandom);
      b.last = (k + 1 == n);
      b.keep = ones(bus_bytes);
      if (b.last && dnb_axi_seq::pct(short_last_pct) != 0) begin
        b.keep = ones($urandom_range(bus_bytes, 1));
      end
      if (k == bad_at) begin
        // A hole in TKEEP: byte 0 or a middle byte cleared.
        b.keep[$urandom_range(bus_bytes/2)] = 1'b0;
        if (b.keep == ones(bus_bytes) || (b.keep & (b.keep + 1)) == 0) b.keep[0] = 1'b0;
        if (b.keep == 0) b.keep[bus_bytes-1] = 1'b1;
      end
      b.serial = serial++;
      q.push_back(b);
    end
  endfunction
endclass
