// dnb_axis_beat: one AXI4-Stream beat (part of dnb_axi_agent_pkg), at the widest width of any
// shipped configuration; a driver uses the low bits of its port.
class dnb_axis_beat;
  bit              [MAX_DATA_BITS-1:0] data;
  bit              [MAX_STRB_BITS-1:0] keep;
  bit                                  last;
  bit              [              7:0] dest;
  bit              [              7:0] user;
  int unsigned                         serial;
  longint unsigned                     t_hs;  // cycle of the handshake (monitor)

  function string str();
    return
        $sformatf("beat#%0d dest=%0h user=%0h last=%0b keep=%0h", serial, dest, user, last, keep);
  endfunction
endclass
