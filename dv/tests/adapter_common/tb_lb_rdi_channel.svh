// RDI channel of one direction in the adapter loopback test, standing for the logical PHYs, the
// front ends and the lanes between the two adapters: every chunk the sending adapter hands over
// (rdi tx_valid && tx_ready) appears on the receiving adapter's rdi rx_valid/rx_data exactly
// delay cycles later, in order (receive side without backpressure). The transmit ready follows
// the lane cadence of the trained rate: one chunk every 2^(MAX_RATE - rate) cycles (rate section
// of the logical PHY), and only while the sending die's RDI state is ACTIVE. Optional
// corruption: per thousand chunks, corrupt_pm chunks get a burst of 1..burst_max flipped bits
// at a random position (the chunk counts as corrupted). flush() drops the chunks in flight
// (the PHY retrains). Checks the valid/ready hold rule of the RDI transmit side (interfaces
// section) while the sending die's RDI is ACTIVE. It also counts the chunks sent and, at
// 256-byte chunks, the DATA flits and their filled slots.
class tb_lb_rdi_channel;
  typedef struct {
    logic [2047:0] data;
    int unsigned   release_cyc;
  } entry_t;

  virtual tb_lb_side_if              tx_vif;
  virtual tb_lb_side_if              rx_vif;
  dnb_dv_pkg::dnb_dv_report          rpt;
  string                             name;
  int unsigned                       chunk_bits;
  int unsigned                       period;
  entry_t                            q            [$];
  // Knobs.
  int unsigned                       delay;
  int unsigned                       corrupt_pm;
  int unsigned                       burst_max;
  // Counts.
  int unsigned                       n_chunks;
  int unsigned                       n_data_flits;
  int unsigned                       n_data_slots;
  int unsigned                       n_corrupted;
  int unsigned                       n_flushed;
  bit                                prev_stall;
  logic                     [2047:0] prev_data;

  function new(string n, virtual tb_lb_side_if txv, virtual tb_lb_side_if rxv,
               dnb_dv_pkg::dnb_dv_report r, int unsigned cb, int unsigned d);
    name = n;
    tx_vif = txv;
    rx_vif = rxv;
    rpt = r;
    chunk_bits = cb;
    delay = d;
    period = 1;
    corrupt_pm = 0;
    burst_max = 8;
    n_chunks = 0;
    n_data_flits = 0;
    n_data_slots = 0;
    n_corrupted = 0;
    n_flushed = 0;
    prev_stall = 1'b0;
  endfunction

  // Cadence of the trained rate: max_rate and rate are rate indices.
  function void set_rate(int unsigned max_rate, int unsigned rate);
    period = 1 << (max_rate - rate);
  endfunction

  function void flush();
    n_flushed += q.size();
    q.delete();
  endfunction

  function logic [2047:0] corrupt(logic [2047:0] d);
    int unsigned len;
    int unsigned start;
    logic [2047:0] r;
    r = d;
    len = $urandom_range(burst_max, 1);
    start = $urandom_range(chunk_bits - len, 0);
    for (int unsigned k = 0; k < len; k++) begin
      if (k == 0 || k == len - 1 || $urandom_range(1, 0) != 0) r[start+k] = ~r[start+k];
    end
    return r;
  endfunction

  function void sample (int unsigned cyc);
    entry_t        e;
    logic   [44:0] smap;
    // The hold rule binds while the sending die's RDI is ACTIVE; when the PHY leaves ACTIVE
    // (retrain) the chunk on offer is lost with the chunks in flight.
    if (tx_vif.rdi_state_sts != dnb_pkg::RDI_ACTIVE) prev_stall = 1'b0;
    if (prev_stall) begin
      rpt.check(tx_vif.rdi_tx_valid && tx_vif.rdi_tx_data == prev_data, {
                $sformatf(
                    "%s: cycle %0d: rdi tx_valid=%0b (data %s) before tx_ready; ",
                    name,
                    cyc,
                    tx_vif.rdi_tx_valid,
                    tx_vif.rdi_tx_data == prev_data ? "unchanged" : "changed"
                ),
                $sformatf(
                    "state_req %s, link state %s",
                    tx_vif.rdi_state_req.name(),
                    tx_vif.lsm_state.name()
                )
                });
    end
    prev_stall = tx_vif.rdi_tx_valid && !tx_vif.rdi_tx_ready;
    prev_data  = tx_vif.rdi_tx_data;
    if (tx_vif.rdi_tx_valid && tx_vif.rdi_tx_ready) begin
      e.data = tx_vif.rdi_tx_data;  // bits above the chunk are zero
      n_chunks++;
      if (chunk_bits == 2048 && e.data[1:0] == dnb_pkg::FK_DATA) begin
        n_data_flits++;
        smap = e.data[80:36];
        for (int i = 0; i < 15; i++) if (smap[3*i+:3] != 3'd0) n_data_slots++;
      end
      if (corrupt_pm != 0 && $urandom_range(999, 0) < corrupt_pm) begin
        e.data = corrupt(e.data);
        n_corrupted++;
      end
      e.release_cyc = cyc + delay;
      q.push_back(e);
    end
  endfunction

  // Drives the receive side and the transmit ready for cycle cyc + 1.
  function void drive(int unsigned cyc);
    rx_vif.rdi_rx_valid <= 1'b0;
    if (q.size() != 0 && q[0].release_cyc <= cyc + 1) begin
      rx_vif.rdi_rx_valid <= 1'b1;
      rx_vif.rdi_rx_data  <= q[0].data;
      void'(q.pop_front());
    end
  endfunction

  function void drive_ready(int unsigned cyc, bit active);
    tx_vif.rdi_tx_ready <= active && ((cyc + 1) % period == 0);
  endfunction

  function bit empty();
    return q.size() == 0;
  endfunction
endclass
