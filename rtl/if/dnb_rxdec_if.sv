// dnb_rxdec_if: the retry receiver's decision for each received flit, to the unpacker, link clock.
// The RX gearbox presents a flit in cycle T to both the CRC checker and the unpacker. In cycle
// T+1 both hold it in their first-stage registers, and the retry receiver decides, from the CRC
// stage-1 register, the CRC result and its own state, combinationally in that cycle:
//  - valid: a flit is decided this cycle (the flit presented in cycle T).
//  - deliver: the flit is good and in order (DATA with the expected sequence number, or CTRL or
//    IDLE); the unpacker puts its slots on the FDI and its acks and credits on their outputs in
//    cycle T+2. With deliver low (bad, duplicate, or waiting for replay start) the unpacker drops
//    everything the flit carried.
interface dnb_rxdec_if;
  logic valid;
  logic deliver;

  modport retry_rx(output valid, deliver);
  modport unpacker(input valid, deliver);
  modport monitor(input valid, deliver);
endinterface
