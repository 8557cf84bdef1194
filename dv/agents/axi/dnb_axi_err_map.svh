// dnb_axi_err_map: address windows a subordinate answers with an error response (part of
// dnb_axi_agent_pkg). Each window is a byte range [lo, hi] with its response, SLVERR or DECERR;
// windows never overlap. It is bench configuration: the subordinate driver answers from it and
// a reference model predicts from the same object, never from the design.
// Response rules (the subordinate driver's, and what a model predicts):
//  - a read beat whose transfer address lies in a window gets that window's response; the other
//    beats get the read's own response (a read may so mix OKAY and error beats);
//  - a write with any transfer address in a window gets DECERR when one of them is in a DECERR
//    window, else SLVERR; such a write changes no byte of the memory.
class dnb_axi_err_map;
  bit [MAX_ADDR_BITS-1:0] lo[$];
  bit [MAX_ADDR_BITS-1:0] hi[$];
  bit [1:0] code[$];

  function int unsigned size();
    return lo.size();
  endfunction

  // Adds [base, base + bytes - 1] with response c; returns 0 (and adds nothing) when the range
  // overlaps a window already there.
  function bit add(bit [MAX_ADDR_BITS-1:0] base, int unsigned bytes, bit [1:0] c);
    bit [MAX_ADDR_BITS-1:0] top = base + MAX_ADDR_BITS'(bytes) - 1;
    if (bytes == 0) return 0;
    foreach (lo[i]) if (base <= hi[i] && top >= lo[i]) return 0;
    lo.push_back(base);
    hi.push_back(top);
    code.push_back(c);
    return 1;
  endfunction

  // n_slv SLVERR and n_dec DECERR windows at random inside [span_base, span_base + span), each
  // gran-aligned and 1 to max_bytes / gran granules long (a window that would overlap another is
  // drawn again, at most 64 times).
  function void add_random(int unsigned n_slv, int unsigned n_dec,
                           bit [MAX_ADDR_BITS-1:0] span_base, bit [MAX_ADDR_BITS-1:0] span,
                           int unsigned gran, int unsigned max_bytes);
    int unsigned granules = int'(span / MAX_ADDR_BITS'(gran));
    int unsigned max_len = (max_bytes / gran) < 1 ? 1 : max_bytes / gran;
    for (int unsigned i = 0; i < n_slv + n_dec; i++) begin
      bit [1:0] c = (i < n_slv) ? RESP_SLVERR : RESP_DECERR;
      for (int unsigned tries = 0; tries < 64; tries++) begin
        int unsigned len = $urandom_range(max_len, 1);
        int unsigned at = $urandom_range(granules - len);
        if (add(span_base + MAX_ADDR_BITS'(at) * MAX_ADDR_BITS'(gran), len * gran, c)) break;
      end
    end
  endfunction

  // Response of the window holding byte address a; OKAY when none does.
  function bit [1:0] code_at(bit [MAX_ADDR_BITS-1:0] a);
    foreach (lo[i]) if (a >= lo[i] && a <= hi[i]) return code[i];
    return RESP_OKAY;
  endfunction

  function string str();
    string s = "";
    foreach (lo[i]) begin
      s = {
        s, $sformatf(" %s [%0h, %0h]", code[i] == RESP_DECERR ? "DECERR" : "SLVERR", lo[i], hi[i])
      };
    end
    return (s == "") ? " none" : s;
  endfunction
endclass
