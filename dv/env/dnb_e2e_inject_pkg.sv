// dnb_e2e_inject_pkg: requests of the end-to-end tests to the bench's RDI rewrite monitors
// (dnb_e2e_rdi_rewrite, one per die's RDI receive side) and their results. A test raises
// seq_req[d] by n to have the next n DATA flits of the 256-byte format that die d receives
// rewritten with a wrong seq field and a CRC field that matches; each rewrite raises
// seq_done[d] and records the sequence numbers. Test bench only.
package dnb_e2e_inject_pkg;
  int unsigned seq_req[2] = '{0, 0};  // rewrites asked for, per receiving die
  int unsigned seq_done[2] = '{0, 0};  // rewrites made
  int unsigned seq_bad_orig[2] = '{0, 0};  // DATA flits whose own CRC did not check here
  logic [7:0] seq_orig[2];  // the last rewritten flit's seq field, as sent
  logic [7:0] seq_new[2];  // the seq field it was given
endpackage
