// Sideband link device model, one direction: from the transmitting die's sideband serializer
// words (fe_sb_tx_word/valid) to the receiving die's deserializer words (fe_sb_rx_word/valid),
// in the sideband clock domain. Every word, and every idle cycle between packets, is delayed by
// cfg.delay sideband cycles. With cfg.stall no new packet starts on the receive side; held
// packets are delivered in order after the stall, with the idle cycles between them shortened
// to one until the link is back on schedule. cfg.drop_packets removes the next packets and
// cfg.corrupt_packets flips bit cfg.corrupt_bit of word 0 of the next packets (dnb_fe_sb_cfg).
// A packet is never cut: a stall, drop or corrupt decision is taken at a packet's first word.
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

  entry_t                   q                                                       [$];
  longint unsigned          cyc;
  bit                       out_busy;  // the last delivered cycle was a packet word
  bit                       dropping;
  bit                       in_busy;
  int unsigned              packets_sent;
  int unsigned              packets_delivered;
  int unsigned              packets_dropped;
  int unsigned              packets_corrupted;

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
      in_busy = tx_valid_i;
      q.push_back(e);
      while (!sent && q.size() > 0 && q[0].t + 64'(d) <= cyc + 1) begin
        if (!q[0].valid) begin
          // An idle cycle: kept when on schedule, removed when behind it (after a stall).
          if (out_busy || q[0].t + 64'(d) == cyc + 1) begin
            void'(q.pop_front());
            rx_valid_o <= 1'b0;
            out_busy = 1'b0;
            dropping = 1'b0;
            sent = 1'b1;
          end else begin
            void'(q.pop_front());
          end
        end else if (!out_busy && cfg.stall) begin
          rx_valid_o <= 1'b0;
          sent = 1'b1;
        end else begin
          e = q.pop_front();
          if (!out_busy) begin
            // First word of a packet: the drop and corrupt decisions.
            if (cfg.drop_packets > 0) begin
              cfg.drop_packets--;
              dropping = 1'b1;
              packets_dropped++;
            end else begin
              if (cfg.corrupt_packets > 0) begin
                cfg.corrupt_packets--;
                e.word[cfg.corrupt_bit%32] = ~e.word[cfg.corrupt_bit%32];
                packets_corrupted++;
              end
              packets_delivered++;
            end
          end
          out_busy = 1'b1;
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
