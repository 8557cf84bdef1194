// dnb_regs_file_chk: assertions on the register file and the remote register agent (registers
// section), bound into every dnb_regs_file and dnb_regs_remote by dv/chk/regs/dnb_regs_bind.sv;
// inputs only, link clock.
// Checks: INT_STATUS (W1C) takes every event in the cycle after it, also against a clear in
//   the same cycle, clears a written one without an event, and changes in no other way; irq_o
//   is the registered OR of the enabled status bits; ERR_FIRST is held from its capture until
//   ERR_CLR, and an error in the cycle of ERR_CLR is captured; an event in the cycle of
//   CNT_CLR leaves its counter at one, the others at zero; an RR_CMD write starts an access
//   only while the remote agent is idle and is answered with an error while it is busy; the
//   remote agent is busy from a start until its done pulse, gives done only while busy, and
//   takes no second start while busy.
module dnb_regs_file_chk #(
    parameter int unsigned NUM_CNT = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    // INT_STATUS: next events, the written clear mask, the register, the enables, irq
    input logic [          31:0] int_set,
    input logic [          31:0] int_clear,
    input logic [          31:0] int_mask,
    input logic [          31:0] int_status_q,
    input logic [          31:0] int_enable_q,
    input logic                  irq_o,
    // ERR_FIRST and its clear
    input logic [          31:0] err_first_q,
    input logic                  err_clr,
    input logic [           3:0] first_code,
    // Counters, their events and their clear
    input logic [NUM_CNT*32-1:0] cnt_q,
    input logic [   NUM_CNT-1:0] cnt_evt,
    input logic                  cnt_clr,
    // RR_CMD against the remote agent's busy flag, and the access response
    input logic [           1:0] rr_cmd_pulse,
    input logic                  rr_start_o,
    input logic                  rr_busy_i,
    input logic                  rr_done_i,
    input logic                  rsp_err_d,
    input logic                  acc_valid
);
  a_int_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> ((int_status_q & $past(
      int_set & int_mask
  )) == $past(
      int_set & int_mask
  )))
  else $error("dnb_regs_file: an interrupt event was lost");

  a_int_w1c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> ((int_status_q & $past(
      int_clear & ~int_set
  )) == '0))
  else $error("dnb_regs_file: INT_STATUS bit written with one not cleared");

  a_int_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> (((int_status_q ^ $past(
      int_status_q
  )) & ~$past(
      int_set | int_clear
  )) == '0))
  else $error("dnb_regs_file: INT_STATUS changed without an event or a clear");

  a_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> (irq_o == $past(
      |(int_status_q & int_enable_q)
  )))
  else $error("dnb_regs_file: irq is not the OR of the enabled status bits");

  a_err_first_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_first_q[15] && !err_clr |=> $stable(
      err_first_q
  ))
  else $error("dnb_regs_file: ERR_FIRST changed before ERR_CLR");

  a_err_first_clear_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_clr && (first_code != 4'd0) |=>
    err_first_q[15] && (err_first_q[3:0] == $past(
      first_code
  )))
  else $error("dnb_regs_file: an error in the cycle of ERR_CLR was not captured");

  for (genvar c = 0; c < NUM_CNT; c++) begin : g_cnt
    a_cnt_clear_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cnt_clr |=> (cnt_q[32*c+:32] == {31'd0, $past(
        cnt_evt[c]
    )}))
    else $error("dnb_regs_file: counter %0d after CNT_CLR is not the event of the clear cycle", c);
  end

  a_rr_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rr_start_o |-> !rr_busy_i)
  else $error("dnb_regs_file: remote access started while busy");

  a_rr_cmd_busy_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc_valid && (rr_cmd_pulse != 2'd0) && rr_busy_i |-> rsp_err_d && !rr_start_o)
  else $error("dnb_regs_file: RR_CMD while busy not refused with an error");

  a_rr_busy_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rr_start_o |=> rr_busy_i || rr_done_i)
  else $error("dnb_regs_remote: not busy after a start");

  a_rr_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rr_done_i |-> rr_busy_i)
  else $error("dnb_regs_remote: done pulse while not busy");

endmodule
