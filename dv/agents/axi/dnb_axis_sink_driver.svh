// dnb_axis_sink_driver: AXI4-Stream sink (part of dnb_axi_agent_pkg): TREADY random at
// ready_pct per cycle, driven just after each rising edge (nonblocking). The beats are recorded
// by a dnb_axis_monitor on the same port.
class dnb_axis_sink_driver #(
    parameter int unsigned DW = 1024,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
);
  typedef virtual dnb_axis_vif #(
      .DATA_BITS(DW),
      .DEST_BITS(DESTW),
      .USER_BITS(USERW)
  ) vif_t;

  vif_t        vif;
  int unsigned ready_pct;

  function new(vif_t v);
    vif = v;
    ready_pct = 80;
  endfunction

  function void cycle();
    if (!vif.rst_ni) begin
      vif.t_ready <= 1'b0;
      return;
    end
    vif.t_ready <= 1'(dnb_axi_seq::pct(ready_pct));
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      cycle();
    end
  endtask
endclass
