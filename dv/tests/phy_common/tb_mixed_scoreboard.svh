// Scoreboard of one direction of a mixed pair (dies of different lane word widths or module
// counts, so different RDI chunk sizes): the chunks the sending die's RDI accepted (push(),
// TB bytes each) must appear on the receiving die's RDI receive side as the same byte stream,
// in order, bit for bit, RB bytes per received chunk (byte 0 of a chunk first). Byte order is
// what both dies' striping keeps: a lane carries its bytes in word order and bit j of a word is
// sent j-th (formats section), so a 16-bit lane word arrives as two 8-bit words, low byte
// first, and two 8-bit words join into one 16-bit word.
class tb_mixed_scoreboard #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG_TX = dnb_cfg_pkg::DNB_CFG_RFCTL,
    parameter dnb_cfg_pkg::dnb_cfg_t CFG_RX = dnb_cfg_pkg::DNB_CFG_RFCTL
);
  localparam int unsigned TB = dnb_cfg_pkg::rdi_bytes(CFG_TX);
  localparam int unsigned RB = dnb_cfg_pkg::rdi_bytes(CFG_RX);
  typedef logic [8*TB-1:0] tx_chunk_t;
  typedef logic [8*RB-1:0] rx_chunk_t;

  virtual dnb_rdi_if #(.CFG(CFG_RX))       rx_vif;
  virtual tb_pair_if                       pif;
  dnb_dv_pkg::dnb_dv_report                rpt;
  logic                              [7:0] exp_q      [$];
  int unsigned                             checked;
  int unsigned                             mismatches;

  function new(string name, virtual dnb_rdi_if #(.CFG(CFG_RX)) rx, virtual tb_pair_if p);
    rpt = new(name);
    rx_vif = rx;
    pif = p;
    checked = 0;
    mismatches = 0;
  endfunction

  function void push(tx_chunk_t c);
    for (int unsigned b = 0; b < TB; b++) exp_q.push_back(c[8*b+:8]);
  endfunction

  // Bytes sent and not yet received.
  function int unsigned pending();
    return exp_q.size();
  endfunction

  task run();
    forever begin
      @(posedge pif.lclk);
      if (pif.lrst_n && rx_vif.rx_valid) begin
        if (exp_q.size() < RB) begin
          rpt.error($sformatf("chunk received with %0d bytes outstanding", exp_q.size()));
          exp_q.delete();
        end else begin
          rx_chunk_t e;
          string s = "";
          for (int unsigned b = 0; b < RB; b++) e[8*b+:8] = exp_q.pop_front();
          if (rx_vif.rx_data !== e) begin
            int unsigned shown = 0;
            mismatches++;
            for (int unsigned b = 0; b < RB && shown < 4; b++) begin
              if (rx_vif.rx_data[8*b+:8] !== e[8*b+:8]) begin
                s = {
                  s, $sformatf(" byte %0d exp %02h got %02h;", b, e[8*b+:8], rx_vif.rx_data[8*b+:8])
                };
                shown++;
              end
            end
          end
          rpt.check(rx_vif.rx_data === e, $sformatf("chunk %0d differs:%s", checked, s));
          checked++;
        end
      end
    end
  endtask
endclass
