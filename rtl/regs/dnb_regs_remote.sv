// dnb_regs_remote: remote register agent on the sideband's register-access class, link clock.
// Local side: rr_start_i (pulse, ignored while busy; the register file refuses it then) sends
// RR_RD_REQ or RR_WR_REQ with a new tag; the matching completion (same tag) ends the access
// with rr_done_o (pulse), rr_err_o and rr_rdata_o. One timer covers the send and the wait: the
// access ends with an error and an ERR_SB_TIMEOUT event sb_timeout_i cycles after the start
// if the completion has not come (at once, if SB_TMO is lowered below the cycles already
// waited). A request that the queue had not taken by then stays offered (valid holds until
// ready) and busy stays high until the queue takes it; its completion, like any completion
// with another tag, is dropped.
// Partner side: each RR_RD_REQ/RR_WR_REQ is performed on the register file's port B and
// answered with RR_RD_CPL/RR_WR_CPL carrying the request's tag; one at a time, in order. An
// offset past the register map's REG_ADDR_BITS (any set bit above them in the message's info
// word) is not performed and is answered with the error bit.
// Completions to the partner have priority over local requests on the transmit queue.
module dnb_regs_remote (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Sideband register-access class.
           dnb_sb_msg_if.src                              sb_tx,
           dnb_sb_msg_if.dst                              sb_rx,
    // Local remote-access command and result.
    input  logic                                          rr_start_i,
    input  logic                                          rr_write_i,
    input  logic                   [                15:0] rr_addr_i,
    input  logic                   [                31:0] rr_wdata_i,
    input  logic                   [                15:0] sb_timeout_i,
    output logic                                          rr_busy_o,
    output logic                                          rr_done_o,
    output logic                                          rr_err_o,
    output logic                   [                31:0] rr_rdata_o,
    output logic                   [dnb_pkg::NUM_ERR-1:0] err_o,
    // Register file port B.
    output logic                                          b_valid_o,
    input  logic                                          b_ready_i,
    output dnb_regs_pkg::reg_req_t                        b_req_o,
    input  logic                                          b_rsp_valid_i,
    input  dnb_regs_pkg::reg_rsp_t                        b_rsp_i
);
  import dnb_pkg::*;
  import dnb_regs_pkg::*;

  // Local requests -------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LOC_IDLE  = 2'd0,
    LOC_SEND  = 2'd1,
    LOC_WAIT  = 2'd2,
    LOC_ABORT = 2'd3
  } loc_state_e;

  loc_state_e        loc_q;
  loc_state_e        loc_d;
  logic       [ 4:0] tag_q;
  logic              write_q;
  logic       [15:0] addr_q;
  logic       [31:0] wdata_q;
  logic       [15:0] timer_q;
  logic              cpl_match;
  logic              timeout;
  logic              loc_send_ok;
  logic              loc_offered;
  logic              loc_hold_q;

  // Partner requests ------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SRV_IDLE   = 2'd0,
    SRV_ACCESS = 2'd1,
    SRV_WAIT   = 2'd2,
    SRV_SEND   = 2'd3
  } srv_state_e;

  srv_state_e                                   srv_q;
  srv_state_e                                   srv_d;
  logic       [                            7:0] srv_opcode_q;
  logic       [                            4:0] srv_tag_q;
  logic       [dnb_regs_pkg::REG_ADDR_BITS-1:0] srv_addr_q;
  logic       [                           31:0] srv_wdata_q;
  reg_rsp_t                                     srv_rsp_q;
  logic                                         rx_is_req;
  logic                                         rx_is_cpl;

  logic                                         srv_addr_bad;
  assign srv_addr_bad = (sb_rx.msg.info[31:REG_ADDR_BITS] != '0);

  assign rx_is_req = sb_rx.valid && (sb_rx.msg.opcode == RR_RD_REQ ||
                                     sb_rx.msg.opcode == RR_WR_REQ);
  assign rx_is_cpl = sb_rx.valid && (sb_rx.msg.opcode == RR_RD_CPL ||
                                     sb_rx.msg.opcode == RR_WR_CPL);
  assign cpl_match = rx_is_cpl && (loc_q == LOC_WAIT) && (sb_rx.msg.tag == tag_q);
  // At or past the limit: lowering SB_TMO during an access ends it at once.
  assign timeout = (loc_q == LOC_SEND || loc_q == LOC_WAIT) && (timer_q >= sb_timeout_i);

  // Completions are consumed at once; a request waits until the server is idle.
  assign sb_rx.ready = rx_is_cpl || !rx_is_req || (srv_q == SRV_IDLE);


  // Transmit: the server's completion first, then the local request; a local request already
  // offered and not taken keeps the queue, so the offered message never changes.
  assign loc_offered = (loc_q == LOC_SEND || loc_q == LOC_ABORT);
  assign loc_send_ok = loc_offered && (srv_q != SRV_SEND || loc_hold_q);
  always_comb begin
    sb_tx.valid = 1'b0;
    sb_tx.msg = '0;
    sb_tx.msg.mclass = SBC_REG;
    if (srv_q == SRV_SEND && !loc_hold_q) begin
      sb_tx.valid = 1'b1;
      sb_tx.msg.opcode = (srv_opcode_q == RR_RD_REQ) ? RR_RD_CPL : RR_WR_CPL;
      sb_tx.msg.tag = srv_tag_q;
      sb_tx.msg.info = {31'd0, srv_rsp_q.err};
      sb_tx.msg.has_data = (srv_opcode_q == RR_RD_REQ);
      sb_tx.msg.data = {32'd0, srv_rsp_q.rdata};
    end else if (loc_offered) begin
      sb_tx.valid = 1'b1;
      sb_tx.msg.opcode = write_q ? RR_WR_REQ : RR_RD_REQ;
      sb_tx.msg.tag = tag_q;
      sb_tx.msg.info = {16'd0, addr_q};
      sb_tx.msg.has_data = write_q;
      sb_tx.msg.data = {32'd0, wdata_q};
    end
  end

  // Local state machine.
  always_comb begin
    loc_d = loc_q;
    unique case (loc_q)
      LOC_IDLE:  if (rr_start_i) loc_d = LOC_SEND;
      LOC_SEND: begin
        if (loc_send_ok && sb_tx.ready) loc_d = timeout ? LOC_IDLE : LOC_WAIT;
        else if (timeout) loc_d = LOC_ABORT;
      end
      LOC_WAIT:  if (cpl_match || timeout) loc_d = LOC_IDLE;
      LOC_ABORT: if (loc_send_ok && sb_tx.ready) loc_d = LOC_IDLE;
      default:   loc_d = LOC_IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      loc_q <= LOC_IDLE;
      tag_q <= 5'd0;
      timer_q <= 16'd0;
      loc_hold_q <= 1'b0;
    end else begin
      loc_q <= loc_d;
      if (loc_q == LOC_IDLE && rr_start_i) tag_q <= tag_q + 5'd1;
      timer_q <= (loc_q == LOC_SEND || loc_q == LOC_WAIT) ? timer_q + 16'd1 : 16'd0;
      loc_hold_q <= loc_send_ok && !sb_tx.ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (loc_q == LOC_IDLE && rr_start_i) begin
      write_q <= rr_write_i;
      addr_q  <= rr_addr_i;
      wdata_q <= rr_wdata_i;
    end
  end

  assign rr_busy_o  = (loc_q != LOC_IDLE);
  assign rr_done_o  = cpl_match || timeout;
  assign rr_err_o   = timeout || (cpl_match && sb_rx.msg.info[0]);
  assign rr_rdata_o = sb_rx.msg.data[31:0];

  always_comb begin
    err_o = '0;
    err_o[ERR_SB_TIMEOUT] = timeout;
  end

  // Server state machine.
  always_comb begin
    srv_d = srv_q;
    unique case (srv_q)
      // An offset outside the map is answered with the error bit, the file is not accessed.
      SRV_IDLE: if (rx_is_req) srv_d = srv_addr_bad ? SRV_SEND : SRV_ACCESS;
      SRV_ACCESS: if (b_ready_i) srv_d = SRV_WAIT;
      SRV_WAIT: if (b_rsp_valid_i) srv_d = SRV_SEND;
      SRV_SEND: if (sb_tx.ready && !loc_hold_q) srv_d = SRV_IDLE;
      default: srv_d = SRV_IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      srv_q <= SRV_IDLE;
    end else begin
      srv_q <= srv_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (srv_q == SRV_IDLE && rx_is_req) begin
      srv_opcode_q <= sb_rx.msg.opcode;
      srv_tag_q <= sb_rx.msg.tag;
      srv_addr_q <= sb_rx.msg.info[REG_ADDR_BITS-1:0];
      srv_wdata_q <= sb_rx.msg.data[31:0];
    end
    if (srv_q == SRV_IDLE && rx_is_req && srv_addr_bad) srv_rsp_q <= '{rdata: 32'd0, err: 1'b1};
    if (srv_q == SRV_WAIT && b_rsp_valid_i) srv_rsp_q <= b_rsp_i;
  end

  assign b_valid_o = (srv_q == SRV_ACCESS);
  assign b_req_o   = '{addr: srv_addr_q, write: (srv_opcode_q == RR_WR_REQ), wdata: srv_wdata_q};

endmodule
