// dnb_axi_monitor: passive AXI4 monitor (part of dnb_axi_agent_pkg). At each rising edge it
// records the handshakes of the port into queues that a scoreboard drains:
//   wr_q  complete write requests (AW fields with their W beats; W may lead its AW),
//   b_q   B responses (id, resp[0]),
//   ar_q  read requests (AR fields),
//   r_q   R beats (id, data[0], resp[0], last[0]).
// It also counts W beats per cycle window for throughput figures (w_beats, w_first, w_last).
class dnb_axi_monitor #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW  = 48,
    parameter int unsigned DW  = 1024
);
  typedef virtual dnb_axi_vif #(
      .ID_BITS  (IDW),
      .ADDR_BITS(AW),
      .DATA_BITS(DW)
  ) vif_t;

  vif_t vif;
  string name;
  longint unsigned cyc;
  dnb_axi_txn aw_pend[$];  // AWs still taking W beats
  bit [MAX_DATA_BITS-1:0] wd_q[$];
  bit [MAX_STRB_BITS-1:0] ws_q[$];
  bit wl_q[$];
  dnb_axi_txn wr_q[$];
  dnb_axi_txn b_q[$];
  dnb_axi_txn ar_q[$];
  dnb_axi_txn r_q[$];
  int unsigned n_aw;
  int unsigned n_ar;
  longint unsigned w_beats;  // W handshakes
  longint unsigned w_cyc_first;  // cycle of the first W handshake
  longint unsigned w_cyc_last;  // cycle of the latest W handshake
  bit keep;  // record into the queues (else only count)

  function new(vif_t v, string n);
    vif = v;
    name = n;
    cyc = 0;
    n_aw = 0;
    n_ar = 0;
    w_beats = 0;
    w_cyc_first = 0;
    w_cyc_last = 0;
    keep = 1;
  endfunction

  function dnb_axi_txn take_aw();
    dnb_axi_txn t = new();
    t.is_write = 1;
    t.id = MAX_ID_BITS'(vif.aw_id);
    t.addr = MAX_ADDR_BITS'(vif.aw_addr);
    t.len = vif.aw_len;
    t.size = vif.aw_size;
    t.burst = vif.aw_burst;
    t.lock = vif.aw_lock;
    t.cache = vif.aw_cache;
    t.prot = vif.aw_prot;
    t.qos = vif.aw_qos;
    t.region = vif.aw_region;
    t.serial = n_aw++;
    t.t_start = cyc;
    return t;
  endfunction

  function dnb_axi_txn take_ar();
    dnb_axi_txn t = new();
    t.is_write = 0;
    t.id = MAX_ID_BITS'(vif.ar_id);
    t.addr = MAX_ADDR_BITS'(vif.ar_addr);
    t.len = vif.ar_len;
    t.size = vif.ar_size;
    t.burst = vif.ar_burst;
    t.lock = vif.ar_lock;
    t.cache = vif.ar_cache;
    t.prot = vif.ar_prot;
    t.qos = vif.ar_qos;
    t.region = vif.ar_region;
    t.serial = n_ar++;
    t.t_start = cyc;
    return t;
  endfunction

  function void sample ();
    dnb_axi_txn t;
    cyc++;
    if (!vif.rst_ni) return;
    if (vif.aw_valid && vif.aw_ready) aw_pend.push_back(take_aw());
    if (vif.w_valid && vif.w_ready) begin
      if (w_beats == 0) w_cyc_first = cyc;
      w_cyc_last = cyc;
      w_beats++;
      wd_q.push_back(MAX_DATA_BITS'(vif.w_data));
      ws_q.push_back(MAX_STRB_BITS'(vif.w_strb));
      wl_q.push_back(vif.w_last);
    end
    while (aw_pend.size() != 0 && wd_q.size() >= aw_pend[0].beats()) begin
      t = aw_pend.pop_front();
      for (int unsigned k = 0; k < t.beats(); k++) begin
        t.data.push_back(wd_q.pop_front());
        t.strb.push_back(ws_q.pop_front());
        t.last.push_back(wl_q.pop_front());
      end
      t.t_end = cyc;
      if (keep) wr_q.push_back(t);
    end
    if (vif.ar_valid && vif.ar_ready && keep) ar_q.push_back(take_ar());
    if (vif.b_valid && vif.b_ready && keep) begin
      t = new();
      t.is_write = 1;
      t.id = MAX_ID_BITS'(vif.b_id);
      t.resp.push_back(vif.b_resp);
      t.t_end = cyc;
      b_q.push_back(t);
    end
    if (vif.r_valid && vif.r_ready && keep) begin
      t = new();
      t.is_write = 0;
      t.id = MAX_ID_BITS'(vif.r_id);
      t.data.push_back(MAX_DATA_BITS'(vif.r_data));
      t.resp.push_back(vif.r_resp);
      t.last.push_back(vif.r_last);
      t.t_end = cyc;
      r_q.push_back(t);
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      sample ();
    end
  endtask
endclass
