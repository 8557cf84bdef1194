// Sideband link device model, one direction: from the transmitting die's sideband serializer
// words (fe_sb_tx_word/valid) to the receiving die's deserializer words (fe_sb_rx_word/valid),
// in the sideband clock domain. Every word, and every idle cycle between packets, is delayed by
// cfg.delay sideband cycles. With cfg.stall no new packet starts on the receive side; held
// packets are delivered in order after the stall, with the idle cycles between them shortened
// to one until the link is back on schedule. cfg.drop_packets removes the next packets and
// cfg.corrupt_packets flips bit cfg.corrupt_bit of word 0 of the next packets (dnb_fe_sb_cfg).
// A packet is never cut: a stall, drop or corrupt decision is taken at a packet's first word.
// With cfg.record every packet sent is logged in cfg.sent; a packet in cfg.inject is delivered
// at the next gap between delivered packets, ahead of the held ones, then one idle cycle.
// With cfg.match the drop, corrupt, repeat and hold counts hit only packets of one class and
// opcode (word 0); cfg.repeat_packets delivers a packet's words a second time at the next gap
// (as an injected packet, counted in cfg.packets_repeated); cfg.hold_packets stalls the link
// for cfg.hold_cycles sideband cycles at such a packet's first word (cfg.packets_held).
// Latency: cfg.delay sideband cycles (at least 1: the output is registered). No handshake.
// Counters readable by the test: packets_sent, packets_delivered, packets_dropped,
// packets_corrupted.
module dnb_fe_sb_link (
    // Sideband clock and reset of the test bench (synchronous, active low)
    input  logic        clk_i,
    input  logic        rst_ni,
    // Transmitting die's sideband serializer words
    input  logic [31:0] tx_word_i,
    input  logic        tx_valid_i,
    // Receiving die's sideband deserializer words
    output logic [31:0] rx_word_o,
    output logic        rx_valid_o
);
  typedef struct {
    logic [31:0]     word;
    logic            valid;
    longint unsigned t;
  } entry_t;

  dnb_fe_pkg::dnb_fe_sb_cfg cfg;

  entry_t q[$];
  longint unsigned cyc;
  bit out_busy;  // the last delivered cycle was a packet word
  bit dropping;
  bit in_busy;
  int unsigned packets_sent;
  int unsigned packets_delivered;
  int unsigned packets_dropped;
  int unsigned packets_corrupted;
  dnb_fe_pkg::dnb_fe_sb_packet_t rec;  // the packet being sent, while cfg.record
  dnb_fe_pkg::dnb_fe_sb_packet_t inj;  // the packet being injected
  int unsigned inj_pos;  // words of inj delivered; inj_on while injecting
  bit inj_on;
  bit inj_rep;  // the packet being injected is a repeated copy
  dnb_fe_pkg::dnb_fe_sb_packet_t rep;  // the packet being delivered, to be repeated
  bit rep_on;
  dnb_fe_pkg::dnb_fe_sb_packet_t rep_q[$];  // repeated copies waiting for a gap
  int unsigned hold_left;  // cycles left of a hold (cfg.hold_packets)
  longint unsigned held_t;  // first-word cycle of the packet that started the last hold

  function void set_cfg(dnb_fe_pkg::dnb_fe_sb_cfg c);
    cfg = c;
  endfunction

  // Behavioral model: one step per rising clock edge (blocking updates of the model state,
  // nonblocking updates of the outputs).
  initial begin
    forever begin
      @(posedge clk_i);
      step();
    end
  end

  // cfg.record: the words of each packet sent, logged when its idle cycle follows. A packet
  // the link drops is marked, whether it was logged before the drop decision or after it.
  longint unsigned drop_t[$];  // first-word cycles of dropped packets not yet logged

  function automatic void record_word(logic valid, logic [31:0] word);
    if (valid && !in_busy) begin
      rec.n_words = 0;
      rec.dropped = 1'b0;
      rec.t = cyc;
    end
    if (valid && rec.n_words < 4) begin
      rec.words[rec.n_words] = word;
      rec.n_words++;
    end
    if (!valid && in_busy && cfg.record) begin
      foreach (drop_t[i]) if (drop_t[i] == rec.t) rec.dropped = 1'b1;
      cfg.sent.push_back(rec);
    end
  endfunction

  function automatic void mark_dropped(longint unsigned t);
    bit found = 1'b0;
    foreach (cfg.sent[i]) begin
      if (cfg.sent[i].t == t) begin
        cfg.sent[i].dropped = 1'b1;
        found = 1'b1;
      end
    end
    if (!found) drop_t.push_back(t);
    if (drop_t.size() > 16) void'(drop_t.pop_front());
  endfunction

  task automatic step();
    if (cfg == null) cfg = new();
    if (!rst_ni) begin
      q.delete();
      cyc = 0;
      out_busy = 1'b0;
      dropping = 1'b0;
      in_busy = 1'b0;
      packets_sent = 0;
      packets_delivered = 0;
      packets_dropped = 0;
      packets_corrupted = 0;
      inj_on = 1'b0;
      inj_rep = 1'b0;
      inj_pos = 0;
      rep_on = 1'b0;
      rep_q.delete();
      hold_left = 0;
      held_t = '1;
      drop_t.delete();
      rx_word_o  <= '0;
      rx_valid_o <= 1'b0;
    end else begin
      automatic entry_t e;
      automatic bit sent = 1'b0;
      automatic int unsigned d = (cfg.delay < 1) ? 1 : cfg.delay;
      e.word = tx_word_i;
      e.valid = tx_valid_i;
      e.t = cyc;
      if (tx_valid_i && !in_busy) packets_sent++;
      record_word(tx_valid_i, tx_word_i);
      in_busy = tx_valid_i;
      q.push_back(e);
      if (hold_left > 0) hold_left--;
      if (!inj_on && !out_busy && !cfg.stall && hold_left == 0
          && (cfg.inject.size() > 0 || rep_q.size() > 0)) begin
        inj_rep = rep_q.size() > 0;
        inj = inj_rep ? rep_q.pop_front() : cfg.inject.pop_front();
        inj_on = 1'b1;
        inj_pos = 0;
      end
      if (inj_on) begin
        // An injected packet's words, then its idle cycle; the held packets wait.
        if (inj_pos < inj.n_words) begin
          rx_word_o  <= inj.words[inj_pos];
          rx_valid_o <= 1'b1;
          inj_pos++;
        end else begin
          rx_valid_o <= 1'b0;
          inj_on = 1'b0;
          if (inj_rep) cfg.packets_repeated++;
          else cfg.packets_injected++;
        end
        sent = 1'b1;
      end
      while (!sent && q.size() > 0 && q[0].t + 64'(d) <= cyc + 1) begin
        if (!q[0].valid) begin
          // An idle cycle: kept when on schedule, removed when behind it (after a stall).
          if (out_busy || q[0].t + 64'(d) == cyc + 1) begin
            if (out_busy && rep_on) begin
              rep_q.push_back(rep);
              rep_on = 1'b0;
            end
            void'(q.pop_front());
            rx_valid_o <= 1'b0;
            out_busy = 1'b0;
            dropping = 1'b0;
            sent = 1'b1;
          end else begin
            void'(q.pop_front());
          end
        end else if (!out_busy && (cfg.stall || hold_left > 0)) begin
          rx_valid_o <= 1'b0;
          sent = 1'b1;
        end else if (!out_busy && q[0].t != held_t && cfg.hold_packets > 0 && cfg.hits(
                q[0].word
            )) begin
          // First word of a packet to hold: the link stalls from here.
          cfg.hold_packets--;
          cfg.packets_held++;
          held_t = q[0].t;
          hold_left = cfg.hold_cycles;
          rx_valid_o <= 1'b0;
          sent = 1'b1;
        end else begin
          e = q.pop_front();
          if (!out_busy) begin
            // First word of a packet: the drop, corrupt and repeat decisions.
            automatic bit hit = cfg.hits(e.word);
            if (cfg.drop_packets > 0 && hit) begin
              cfg.drop_packets--;
              dropping = 1'b1;
              packets_dropped++;
              mark_dropped(e.t);
            end else begin
              if (cfg.corrupt_packets > 0 && hit) begin
                cfg.corrupt_packets--;
                e.word[cfg.corrupt_bit%32] = ~e.word[cfg.corrupt_bit%32];
                packets_corrupted++;
              end
              if (cfg.repeat_packets > 0 && hit) begin
                cfg.repeat_packets--;
                rep_on = 1'b1;
                rep.n_words = 0;
                rep.dropped = 1'b0;
                rep.t = e.t;
              end
              packets_delivered++;
            end
          end
          out_busy = 1'b1;
          if (rep_on && !dropping && rep.n_words < 4) begin
            rep.words[rep.n_words] = e.word;
            rep.n_words++;
          end
          rx_word_o  <= e.word;
          rx_valid_o <= !dropping;
          sent = 1'b1;
        end
      end
      if (!sent) rx_valid_o <= 1'b0;
      cyc++;
    end
  endtask
endmodule
