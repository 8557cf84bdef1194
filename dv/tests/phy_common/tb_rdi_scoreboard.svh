// Scoreboard of one direction of the PHY pair: the chunks the sending die's RDI accepted
// (push(), from tb_rdi_driver) must appear on the receiving die's RDI receive side, in order,
// bit for bit. A mismatch is reported with the byte and the module and logical lane it travels
// on (striping rule of the logical PHY section; half width halves the lanes and puts the upper
// half of the chunk in the second lane word), so that a lane fault can be located.
class tb_rdi_scoreboard #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned RB = dnb_cfg_pkg::rdi_bytes(CFG);
  localparam int unsigned M = CFG.NUM_MODULES;
  typedef logic [8*RB-1:0] chunk_t;

  virtual dnb_rdi_if #(.CFG(CFG)) rx_vif;
  virtual tb_pair_if              pif;
  dnb_dv_pkg::dnb_dv_report       rpt;
  chunk_t                         exp_q      [$];
  time                            push_t_q   [$];
  int unsigned                    checked;
  int unsigned                    mismatches;
  time                            period;
  int unsigned                    lat_min;
  int unsigned                    lat_max;
  int unsigned                    lat_n;

  function new(string name, virtual dnb_rdi_if #(.CFG(CFG)) rx, virtual tb_pair_if p);
    rpt = new(name);
    rx_vif = rx;
    pif = p;
    checked = 0;
    mismatches = 0;
    period = 0;
    clear_latency();
  endfunction

  function void clear_latency();
    lat_min = '1;
    lat_max = 0;
    lat_n   = 0;
  endfunction

  function void push(chunk_t c);
    exp_q.push_back(c);
    push_t_q.push_back($time);
  endfunction

  function int unsigned pending();
    return exp_q.size();
  endfunction

  // Describe where the first differing bytes travel.
  function string where(chunk_t got, chunk_t exp, bit half);
    string s = "";
    int unsigned shown = 0;
    int unsigned lact = half ? CFG.LANES / 2 : CFG.LANES;
    for (int unsigned b = 0; b < RB && shown < 4; b++) begin
      if (got[8*b+:8] !== exp[8*b+:8]) begin
        int unsigned bb = (half && b >= RB / 2) ? b - RB / 2 : b;
        s = {
          s,
          $sformatf(
              " byte %0d (module %0d logical lane %0d): exp %02h got %02h;",
              b,
              bb % M,
              (bb / M) % lact,
              exp[8*b+:8],
              got[8*b+:8]
          )
        };
        shown++;
      end
    end
    return s;
  endfunction

  task run();
    time t_prev = 0;
    forever begin
      @(posedge pif.lclk);
      if (t_prev != 0 && period == 0) period = $time - t_prev;
      t_prev = $time;
      if (pif.lrst_n && rx_vif.rx_valid) begin
        if (exp_q.size() == 0) begin
          rpt.error("chunk received with none outstanding");
        end else begin
          chunk_t e = exp_q.pop_front();
          time t = push_t_q.pop_front();
          if (period != 0) begin
            int unsigned lat = int'(($time - t) / period);
            if (lat < lat_min) lat_min = lat;
            if (lat > lat_max) lat_max = lat;
            lat_n++;
          end
          rpt.check(rx_vif.rx_data === e, $sformatf(
                    "chunk %0d differs:%s", checked, where(rx_vif.rx_data, e, rx_vif.half_width)));
          if (rx_vif.rx_data !== e) mismatches++;
          checked++;
        end
      end
    end
  endtask
endclass
