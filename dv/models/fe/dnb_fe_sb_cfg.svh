// Configuration of one direction of the sideband link model (dnb_fe_sb_link). The model reads
// it every sideband clock cycle.
//  - delay: sideband clock cycles from the transmitter's word to the receiver's (1 ..
//    DELAY_MAX; 4 in the specification's test bench).
//  - stall: while set, no packet starts on the receive side; packets sent meanwhile are held in
//    order and delivered after the stall (a packet already being delivered completes, so the
//    idle cycle between packets is kept). The link never reorders packets.
//  - corrupt_packets: each of the next N packets gets bit corrupt_bit of its word 0 flipped (a
//    check error at the receiver); drop_packets: the next N packets are removed.
//  - record: while set, every packet the transmitter sends is appended to sent (its words as
//    sent, before any drop or corruption, and whether the link dropped it).
//  - inject: packets the test adds; each is delivered whole on the receive side at the next
//    gap between packets (not during a stall), with an idle cycle after it, ahead of the
//    packets still held; packets_injected counts them. The test writes every word, the check
//    byte included (a replayed old packet, or one built by the formats section's rules).
//  - match: while set, drop_packets, corrupt_packets, repeat_packets and hold_packets count
//    and hit only the packets whose word 0 has class match_class (header bits [9:8]) and
//    opcode match_opcode (bits [7:0]); other packets pass untouched. Clear (the default): they
//    hit the next packets of any kind, as before.
//  - repeat_packets: each of the next N (matching) packets is delivered twice: the copy (its
//    words as delivered) follows at the next gap, as an injected packet does.
//  - hold_packets, hold_cycles: at the first word of each of the next N (matching) packets
//    the link stalls for hold_cycles sideband clock cycles (that packet and all sent after it
//    wait, in order, as with stall), then goes on.
//  - packets_repeated, packets_held: the packets repeated and held so far.
class dnb_fe_sb_cfg;
  localparam int unsigned DELAY_MAX = 1024;

  int unsigned             delay;
  bit                      stall;
  int unsigned             corrupt_packets;
  int unsigned             corrupt_bit;
  int unsigned             drop_packets;
  bit                      record;
  dnb_fe_sb_packet_t       sent             [$];
  dnb_fe_sb_packet_t       inject           [$];
  int unsigned             packets_injected;
  bit                      match;
  logic              [1:0] match_class;
  logic              [7:0] match_opcode;
  int unsigned             repeat_packets;
  int unsigned             hold_packets;
  int unsigned             hold_cycles;
  int unsigned             packets_repeated;
  int unsigned             packets_held;

  function new();
    delay = 4;
    stall = 1'b0;
    corrupt_packets = 0;
    corrupt_bit = 0;
    drop_packets = 0;
    record = 1'b0;
    packets_injected = 0;
    match = 1'b0;
    match_class = '0;
    match_opcode = '0;
    repeat_packets = 0;
    hold_packets = 0;
    hold_cycles = 0;
    packets_repeated = 0;
    packets_held = 0;
  endfunction

  // Whether the packet whose word 0 is w is hit by the counts above.
  function bit hits(logic [31:0] w);
    return !match || (w[9:8] == match_class && w[7:0] == match_opcode);
  endfunction
endclass
