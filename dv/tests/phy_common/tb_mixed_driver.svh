// RDI transmit driver of one die of a mixed pair, standing in for the adapter: as
// tb_rdi_driver (random chunks in valid_pct percent of the cycles while enabled and ACTIVE,
// each held until tx_ready), handing every accepted chunk to the byte-stream scoreboard of its
// direction (tb_mixed_scoreboard).
class tb_mixed_driver #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG_TX = dnb_cfg_pkg::DNB_CFG_RFCTL,
    parameter dnb_cfg_pkg::dnb_cfg_t CFG_RX = dnb_cfg_pkg::DNB_CFG_RFCTL
);
  localparam int unsigned TB = dnb_cfg_pkg::rdi_bytes(CFG_TX);
  typedef logic [8*TB-1:0] chunk_t;

  virtual dnb_rdi_if #(.CFG(CFG_TX))    vif;
  virtual tb_pair_if                    pif;
  tb_mixed_scoreboard #(CFG_TX, CFG_RX) sb;
  bit                                   enable;
  int unsigned                          valid_pct;
  int unsigned                          sent;

  function new(virtual dnb_rdi_if #(.CFG(CFG_TX)) v, virtual tb_pair_if p,
               tb_mixed_scoreboard#(CFG_TX, CFG_RX) s);
    vif = v;
    pif = p;
    sb = s;
    enable = 1'b0;
    valid_pct = 80;
    sent = 0;
  endfunction

  task run();
    vif.tx_valid  = 1'b0;
    vif.tx_data   = '0;
    vif.state_req = dnb_pkg::RDI_REQ_NOP;
    forever begin
      bit taken;
      @(posedge pif.lclk);
      taken = pif.lrst_n && vif.tx_valid && vif.tx_ready;
      if (taken) begin
        sb.push(vif.tx_data);
        sent++;
      end
      @(negedge pif.lclk);
      if (!pif.lrst_n) begin
        vif.tx_valid = 1'b0;
      end else if (vif.tx_valid && !taken) begin
        // Hold the offered chunk until it is taken.
      end else if (enable && vif.state_sts == dnb_pkg::RDI_ACTIVE
                   && ($urandom % 100) < valid_pct) begin
        vif.tx_valid = 1'b1;
        for (int unsigned i = 0; i < TB / 4; i++) vif.tx_data[32*i+:32] = $urandom;
      end else begin
        vif.tx_valid = 1'b0;
      end
    end
  endtask
endclass
