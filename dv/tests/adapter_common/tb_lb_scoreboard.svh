// Scoreboard of one direction of the adapter loopback test: per class, the slots of every FDI
// item the sending die's adapter accepted (a header item is one header slot, a beat item
// BEAT_SLOTS data slots in beat order), which the receiving die's adapter must put on its FDI
// exactly once, in order per class, unchanged and with the header mark (interfaces section, FDI;
// formats section, protocol messages in slots). Also measures the FDI-to-FDI latency of beat
// items: handshake cycle of the item to the cycle its last slot is on rx_slot. A fall of either
// die's link_up ends the slots outstanding then (the protocol layers complete the requests they
// belong to): sender_drop() (the sending die's link_up fell) lets them go missing, in order,
// while the receiving die's link is still up; link_drop() (the receiving die's link_up fell)
// ends every outstanding slot, none of which may arrive afterwards.
class tb_lb_scoreboard;
  dnb_dv_pkg::dnb_dv_report rpt;
  string name;
  tb_lb_slot_t exp_q[3][$];
  int unsigned n_items[3];
  int unsigned n_slots[3];
  int unsigned n_delivered[3];
  int unsigned n_link_lost;  // slots ended by a fall of link_up
  int unsigned droppable[3];  // first slots per class that may go missing
  // Latency of beat items since the last lat_reset().
  int unsigned lat_n;
  int unsigned lat_min;
  int unsigned lat_max;
  longint unsigned lat_sum;

  function new(string sb_name, dnb_dv_pkg::dnb_dv_report report);
    name = sb_name;
    rpt  = report;
    for (int c = 0; c < 3; c++) begin
      n_items[c] = 0;
      n_slots[c] = 0;
      n_delivered[c] = 0;
    end
    n_link_lost = 0;
    for (int c = 0; c < 3; c++) droppable[c] = 0;
    lat_reset();
  endfunction

  function void lat_reset();
    lat_n   = 0;
    lat_min = '1;
    lat_max = 0;
    lat_sum = 0;
  endfunction

  // One accepted FDI item of class c: its slots in order; last marks the item's last slot.
  function void sent(int c, tb_lb_slot_t s);
    exp_q[c].push_back(s);
    n_slots[c]++;
    if (s.last) n_items[c]++;
  endfunction

  // One received slot of class c in cycle cyc.
  function void delivered(int c, bit hdr, logic [127:0] data, int unsigned cyc);
    tb_lb_slot_t e;
    int          pos;
    if (exp_q[c].size() == 0) begin
      rpt.error($sformatf(
                "%s class %0d: slot %h delivered with nothing outstanding", name, c, data[31:0]));
      return;
    end
    e = exp_q[c][0];
    if (e.data == data && e.hdr == hdr) begin
      rpt.check(1'b1, "");
      void'(exp_q[c].pop_front());
      if (droppable[c] != 0) droppable[c]--;
      n_delivered[c]++;
      if (e.last && !e.hdr) begin
        lat_n++;
        lat_sum += cyc - e.cycle;
        if (cyc - e.cycle < lat_min) lat_min = cyc - e.cycle;
        if (cyc - e.cycle > lat_max) lat_max = cyc - e.cycle;
      end
      return;
    end
    pos = -1;
    foreach (exp_q[c][i]) if (pos < 0 && exp_q[c][i].data == data) pos = i;
    if (pos > 0 && pos <= int'(droppable[c]) && exp_q[c][pos].hdr == hdr) begin
      // The sender's link fell after these were accepted: they were ended there.
      rpt.check(1'b1, "");
      n_link_lost += pos;
      for (int i = 0; i <= pos; i++) void'(exp_q[c].pop_front());
      droppable[c] -= pos + 1;
      n_delivered[c]++;
      return;
    end
    if (pos > 0) begin
      rpt.error($sformatf(
                "%s class %0d: slot %h delivered, expected %h: %0d slots lost",
                name,
                c,
                data[31:0],
                e.data[31:0],
                pos
                ));
      for (int i = 0; i <= pos; i++) void'(exp_q[c].pop_front());
      n_delivered[c]++;
    end else if (pos == 0) begin
      rpt.error($sformatf(
                "%s class %0d: slot %h delivered with header mark %0b, expected %0b",
                name,
                c,
                data[31:0],
                hdr,
                e.hdr
                ));
      void'(exp_q[c].pop_front());
    end else begin
      rpt.error($sformatf(
                "%s class %0d: slot %h delivered, expected %h (duplicate or corrupt)",
                name,
                c,
                data[31:0],
                e.data[31:0]
                ));
    end
  endfunction

  function void link_drop();
    for (int c = 0; c < 3; c++) begin
      n_link_lost += exp_q[c].size();
      exp_q[c].delete();
      droppable[c] = 0;
    end
  endfunction

  function void sender_drop();
    for (int c = 0; c < 3; c++) droppable[c] = exp_q[c].size();
  endfunction

  function int unsigned outstanding();
    return exp_q[0].size() + exp_q[1].size() + exp_q[2].size();
  endfunction

  function void final_check();
    for (int c = 0; c < 3; c++) begin
      rpt.check(exp_q[c].size() == 0, $sformatf(
                "%s class %0d: %0d slots never delivered", name, c, exp_q[c].size()));
      rpt.check(n_items[c] > 0, $sformatf("%s class %0d: no item was sent", name, c));
    end
  endfunction
endclass
