// dnb_rxdec_if: the retry receiver's decision for each received flit, to the unpacker, link clock.
// The RX gearbox presents a flit in cycle T to both the CRC checker and the unpacker. In cycle
// T+1 both hold it in their first-stage registers, and the retry receiver decides, from the CRC
// stage-1 register, the CRC result and its own state, combinationally in that cycle:
//  - valid: a flit is decided this cycle (the flit presented in cycle T).
//  - deliver: the flit is good and in order (DATA with the expected sequence number, or CTRL or
//    IDLE); the unpacker puts its slots on the FDI and its acks and credits on their outputs in
//    cycle T+2. With deliver low (bad, rejected, duplicate, or waiting for replay start) the
//    unpacker drops everything the flit carried. A delivered flit is never dropped later.
//  - reject: with valid, the flit passed its CRC check but its destination is not enabled or a
//    slot type is reserved (formats section); deliver is low. For the count and error log.
interface dnb_rxdec_if;
  logic valid;
  logic deliver;
  logic reject;

  modport retry_rx(output valid, deliver, reject);
  modport unpacker(input valid, deliver, reject);
  modport monitor(input valid, deliver, reject);
endinterface
