// dnb_e2e_corrupt_pkg: requests of the end-to-end tests to the bench's flit corrupters
// (dnb_e2e_rdi_corrupt, one per die's RDI receive side) and their results. A test raises
// req[d][k] by n to have the next n flits of kind k that die d receives corrupted by one
// flipped bit; each corruption raises done[d][k]. Kinds: a DATA
// flit (a bit of slot 0), a CTRL flit with replay start (a bit of slot 0 that no field of the
// CTRL slot uses), an IDLE flit (the same bit). Test bench only.
package dnb_e2e_corrupt_pkg;
  typedef enum int unsigned {
    CK_DATA,
    CK_REPLAY,
    CK_IDLE,
    CK_NUM
  } kind_e;
  int unsigned req[2][CK_NUM] = '{'{0, 0, 0}, '{0, 0, 0}};  // asked, per receiving die and kind
  int unsigned done[2][CK_NUM] = '{'{0, 0, 0}, '{0, 0, 0}};  // made
endpackage
