// dnb_axis_monitor: passive AXI4-Stream monitor (part of dnb_axi_agent_pkg): every handshake
// at a rising edge becomes a dnb_axis_beat in q, stamped with the monitor's cycle count.
class dnb_axis_monitor #(
    parameter int unsigned DW = 1024,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
);
  typedef virtual dnb_axis_vif #(
      .DATA_BITS(DW),
      .DEST_BITS(DESTW),
      .USER_BITS(USERW)
  ) vif_t;

  vif_t            vif;
  dnb_axis_beat    q       [$];
  longint unsigned cyc;
  int unsigned     n_beats;

  function new(vif_t v);
    vif = v;
    cyc = 0;
    n_beats = 0;
  endfunction

  function void sample ();
    dnb_axis_beat b;
    cyc++;
    if (!vif.rst_ni) return;
    if (vif.t_valid && vif.t_ready) begin
      b = new();
      b.data = MAX_DATA_BITS'(vif.t_data);
      b.keep = MAX_STRB_BITS'(vif.t_keep);
      b.last = vif.t_last;
      b.dest = 8'(vif.t_dest);
      b.user = 8'(vif.t_user);
      b.serial = n_beats++;
      b.t_hs = cyc;
      q.push_back(b);
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      sample ();
    end
  endtask
endclass
