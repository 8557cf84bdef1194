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
class dnb_fe_sb_cfg;
  localparam int unsigned DELAY_MAX = 1024;

  int unsigned       delay;
  bit                stall;
  int unsigned       corrupt_packets;
  int unsigned       corrupt_bit;
  int unsigned       drop_packets;
  bit                record;
  dnb_fe_sb_packet_t sent             [$];
  dnb_fe_sb_packet_t inject           [$];
  int unsigned       packets_injected;

  function new();
    delay = 4;
    stall = 1'b0;
    corrupt_packets = 0;
    corrupt_bit = 0;
    drop_packets = 0;
    record = 1'b0;
    packets_injected = 0;
  endfunction
endclass
