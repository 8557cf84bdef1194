// dnb_e2e_flit_pkg: the flit logs of the end-to-end bench's RDI flit monitors
// (dnb_e2e_flit_mon), read by the retry monitor (dnb_e2e_retry_mon). Each monitor appends one
// record per flit it cuts from its die's chunk stream, in order, at the clock edge that takes
// the flit's last chunk; the retry monitor drains the logs half a cycle later.
package dnb_e2e_flit_pkg;
  localparam int unsigned MAX_FLIT_BITS = 2048;

  // Receive-side verdict of one flit.
  typedef enum logic [1:0] {
    FV_SENT,    // transmit side: a flit sent
    FV_GOOD,    // receive side: CRC good (or Raw format)
    FV_BAD,     // receive side: CRC bad, or good but rejected (destination, slot type)
    FV_DROPPED  // receive side: DATA flit dropped unchecked in the error state
  } flit_verdict_e;

  typedef struct {
    longint unsigned cyc;  // link clock cycle of the monitor's count
    int unsigned epoch;  // link resets seen by the monitor (sequence numbers restart)
    flit_verdict_e verdict;
    bit crc_bad;  // receive side: the CRC check failed (not only rejected)
    logic [1:0] fmt;  // format code (formats section)
    logic [MAX_FLIT_BITS-1:0] bytes;  // the flit, zero beyond its size
    // Retry monitor's marks of a sent flit: a nak sent after every replay start of the partner
    // arrived; replay starts the sender had sent, this one included.
    bit fresh_nak;
    longint unsigned replay_no;
  } flit_rec_t;

  // [die]: flits die d sent on its RDI, and flits die d received on its RDI.
  flit_rec_t tx_log[2][$];
  flit_rec_t rx_log[2][$];
endpackage
