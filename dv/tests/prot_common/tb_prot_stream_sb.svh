// tb_prot_stream_sb: AXI4-Stream scoreboard of one direction (part of tb_prot_pkg): the beats
// taken on one die's stream input against the beats on the partner's stream output. Reference
// model (protocol section of the specification): beats arrive in order with the same TDEST,
// TUSER and TLAST; TKEEP is all ones on a beat without TLAST, and on a TLAST beat the input's
// TKEEP when it is contiguous from byte 0, else all ones (an unsupported pattern is carried as
// all ones); TDATA is equal on every byte the expected TKEEP keeps.
class tb_prot_stream_sb;
  dnb_dv_report rpt;
  int unsigned bus_bytes;
  dnb_axis_beat exp_q[$];
  int unsigned n_in;
  int unsigned n_out;
  int unsigned n_bad_keep;

  function new(string name, int unsigned bus_bytes_i);
    rpt = new(name);
    bus_bytes = bus_bytes_i;
    n_in = 0;
    n_out = 0;
    n_bad_keep = 0;
  endfunction

  function bit [MAX_STRB_BITS-1:0] all_ones();
    bit [MAX_STRB_BITS-1:0] m = '0;
    for (int unsigned b = 0; b < bus_bytes; b++) m[b] = 1'b1;
    return m;
  endfunction

  // The TKEEP the output must show for an input beat.
  function bit [MAX_STRB_BITS-1:0] exp_keep(dnb_axis_beat b);
    bit [MAX_STRB_BITS-1:0] k = b.keep & all_ones();
    if (!b.last) return all_ones();
    if (k != 0 && (k & (k + 1)) == 0) return k;
    return all_ones();
  endfunction

  virtual function void beat_in(dnb_axis_beat b);
    dnb_axis_beat e = new();
    e.data = b.data;
    e.keep = exp_keep(b);
    if ((b.keep & all_ones()) != e.keep) n_bad_keep++;
    e.last   = b.last;
    e.dest   = b.dest;
    e.user   = b.user;
    e.serial = n_in++;
    e.t_hs   = b.t_hs;
    exp_q.push_back(e);
  endfunction

  virtual function void beat_out(dnb_axis_beat b);
    dnb_axis_beat e;
    bit ok;
    n_out++;
    if (exp_q.size() == 0) begin
      rpt.error($sformatf("stream beat out with none sent: %s", b.str()));
      return;
    end
    e  = exp_q.pop_front();
    ok = (b.keep == e.keep) && (b.last == e.last) && (b.dest == e.dest) && (b.user == e.user);
    for (int unsigned i = 0; i < bus_bytes; i++) begin
      if (e.keep[i] && b.data[8*i+:8] != e.data[8*i+:8]) ok = 0;
    end
    rpt.check(ok, $sformatf("stream beat %0d: got %s, expected %s", e.serial, b.str(), e.str()));
  endfunction

  // Beats still expected at the output.
  virtual function int unsigned pending();
    return exp_q.size();
  endfunction

  virtual function void final_check();
    rpt.check(exp_q.size() == 0, $sformatf("%0d stream beats never arrived", exp_q.size()));
    rpt.info($sformatf(
             "stream beats in %0d out %0d (unsupported TKEEP %0d)", n_in, n_out, n_bad_keep));
    rpt.summary();
  endfunction
endclass
