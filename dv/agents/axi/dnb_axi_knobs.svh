// dnb_axi_knobs: traffic and timing settings shared by the AXI4 agents (part of
// dnb_axi_agent_pkg). Percentages are per cycle or per burst, chosen with $urandom.
class dnb_axi_knobs;
  // Request shape (random sequence)
  int unsigned id_count = 4;  // IDs used: 0 .. id_count-1
  int unsigned max_len = 15;  // longest INCR burst LEN
  int unsigned wrap_pct = 20;  // bursts that are WRAP
  int unsigned fixed_pct = 0;  // bursts that are FIXED
  int unsigned fixed_unaligned_pct = 0;  // FIXED bursts with an unaligned start address
  int unsigned narrow_pct = 25;  // bursts with SIZE below the bus width
  int unsigned unaligned_pct = 20;  // INCR bursts with an unaligned start address
  int unsigned sparse_pct = 20;  // W beats with random strobes inside their lanes
  int unsigned lock_pct = 5;  // reads that are exclusive (the read part of an exclusive pair)
  int unsigned excl_pair_pct = 0;  // writes that complete their ID's pending exclusive read
  bit [47:0] addr_base = 48'h0;  // address window
  bit [47:0] addr_span = 48'h10000;
  // Timing (drivers)
  int unsigned valid_gap_pct = 20;  // cycles a manager or source inserts before a valid
  int unsigned ready_pct = 80;  // cycles a ready is high when nothing else decides
  int unsigned max_outstanding = 64;
  int unsigned w_lead_pct = 10;  // writes whose W beats may start before AW is presented
  int unsigned w_gap_pct = 0;  // extra cycles without a W beat (slow write data)
  bit b_ready_hold = 0;  // BREADY held low (B responses queue at the subordinate)
  bit r_ready_hold = 0;  // RREADY held low
  // RREADY low from each AW handshake until a BVALID is seen, while writes are outstanding
  bit r_ready_wait_b = 0;
  // BREADY low from each AR handshake until an RVALID is seen, while reads are outstanding
  bit b_ready_wait_r = 0;
  // Subordinate responses
  int unsigned rsp_delay_max = 8;  // cycles a response waits at least 0, at most this
  int unsigned err_pct = 0;  // responses SLVERR
  int unsigned rsp_stall_pct = 0;  // responses that wait up to rsp_stall_max cycles more
  int unsigned rsp_stall_max = 0;
  int unsigned r_interleave_pct = 0;  // R beats that switch to another ready ID
  bit excl_support = 1;  // the subordinate has an exclusive access monitor per ID
  // ARREADY low while a write whose AW was taken still waits for its last W beat
  bit ar_ready_wait_wlast = 0;
endclass
