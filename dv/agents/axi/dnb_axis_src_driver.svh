// dnb_axis_src_driver: AXI4-Stream source (part of dnb_axi_agent_pkg). Beats given to send()
// leave in order with random valid gaps (valid_gap_pct); TVALID holds with stable payload until
// TREADY. cycle() per rising edge: sample the handshake, then drive (nonblocking).
class dnb_axis_src_driver #(
    parameter int unsigned DW = 1024,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
);
  typedef virtual dnb_axis_vif #(
      .DATA_BITS(DW),
      .DEST_BITS(DESTW),
      .USER_BITS(USERW)
  ) vif_t;

  vif_t         vif;
  dnb_axis_beat q             [$];
  bit           busy;
  int unsigned  valid_gap_pct;
  int unsigned  n_sent;
  bit           enabled;

  function new(vif_t v);
    vif = v;
    busy = 0;
    valid_gap_pct = 20;
    n_sent = 0;
    enabled = 1;
  endfunction

  function void send(dnb_axis_beat b);
    q.push_back(b);
  endfunction

  function bit idle();
    return q.size() == 0 && !busy;
  endfunction

  function void cycle();
    dnb_axis_beat b;
    if (!vif.rst_ni) begin
      vif.t_valid <= 1'b0;
      busy = 0;
      return;
    end
    if (vif.t_valid && vif.t_ready) begin
      busy = 0;
      n_sent++;
    end
    if (busy) return;
    if (!enabled || q.size() == 0 || dnb_axi_seq::pct(valid_gap_pct) != 0) begin
      vif.t_valid <= 1'b0;
      return;
    end
    b = q.pop_front();
    vif.t_valid <= 1'b1;
    vif.t_data  <= DW'(b.data);
    vif.t_keep  <= (DW / 8)'(b.keep);
    vif.t_last  <= b.last;
    vif.t_dest  <= DESTW'(b.dest);
    vif.t_user  <= USERW'(b.user);
    busy = 1;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      cycle();
    end
  endtask
endclass
