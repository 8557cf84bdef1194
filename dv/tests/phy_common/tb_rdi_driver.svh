// RDI transmit driver of one die of the PHY pair, standing in for the adapter: while enabled
// and the die's state_sts is RDI_ACTIVE it offers random chunks on tx_valid in valid_pct percent
// of the cycles, holds each chunk stable until tx_ready (RDI rule), and hands every accepted
// chunk to the partner direction's scoreboard. state_req is held at state_req_val (the test
// may set RDI_REQ_RETRAIN and so on). Drives on the falling edge, samples on the rising edge.
class tb_rdi_driver #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned RB = dnb_cfg_pkg::rdi_bytes(CFG);
  typedef logic [8*RB-1:0] chunk_t;

  virtual dnb_rdi_if #(.CFG(CFG)) vif;
  virtual tb_pair_if              pif;
  tb_rdi_scoreboard #(CFG)        sb;
  bit                             enable;
  int unsigned                    valid_pct;
  int unsigned                    sent;
  dnb_pkg::rdi_req_e              state_req_val;

  function new(virtual dnb_rdi_if #(.CFG(CFG)) v, virtual tb_pair_if p, tb_rdi_scoreboard#(CFG) s);
    vif = v;
    pif = p;
    sb = s;
    enable = 1'b0;
    valid_pct = 80;
    sent = 0;
    state_req_val = dnb_pkg::RDI_REQ_NOP;
  endfunction

  function chunk_t random_chunk();
    chunk_t c;
    for (int unsigned i = 0; i < RB / 4; i++) c[32*i+:32] = $urandom;
    return c;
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
      vif.state_req = state_req_val;
      if (!pif.lrst_n) begin
        vif.tx_valid = 1'b0;
      end else if (vif.tx_valid && !taken) begin
        // Hold the offered chunk until it is taken.
      end else if (enable && vif.state_sts == dnb_pkg::RDI_ACTIVE
                   && ($urandom % 100) < valid_pct) begin
        vif.tx_valid = 1'b1;
        vif.tx_data  = random_chunk();
      end else begin
        vif.tx_valid = 1'b0;
      end
    end
  endtask
endclass
