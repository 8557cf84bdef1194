// Configuration of one direction of the sideband link model (dnb_fe_sb_link). The model reads
// it every sideband clock cycle.
//  - delay: sideband clock cycles from the transmitter's word to the receiver's (1 ..
//    DELAY_MAX; 4 in the specification's test bench).
//  - stall: while set, no packet starts on the receive side; packets sent meanwhile are held in
//    order and delivered after the stall (a packet already being delivered completes, so the
//    idle cycle between packets is kept). The link never reorders packets.
//  - corrupt_packets: each of the next N packets gets bit corrupt_bit of its word 0 flipped (a
//    check error at the receiver); drop_packets: the next N packets are removed.
class dnb_fe_sb_cfg;
  localparam int unsigned DELAY_MAX = 1024;

  int unsigned delay;
  bit          stall;
  int unsigned corrupt_packets;
  int unsigned corrupt_bit;
  int unsigned drop_packets;

  function new();
    delay = 4;
    stall = 1'b0;
    corrupt_packets = 0;
    corrupt_bit = 0;
    drop_packets = 0;
  endfunction
endclass
