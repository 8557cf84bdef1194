// dnb_adapter_chk: assertions on the adapter's FDI credit counts, bound from dnb_adapter_bind.
//
// Checks: while link_up is high, each class's partner count (cred_partner, the partner's
//   cumulative freed-slot count modulo 4096) moves forward only, by at most the partner's
//   pool of that class per change (the partner cannot free more slots than this side may
//   have in flight); the partner pools are never unknown while link_up is high; no slot is
//   presented on the FDI while link_up is low; the format changes only in a cycle in which
//   both paths are in reset and the gearboxes flushed (the units take it through registers
//   of their own, one cycle late).
// Latency and handshakes: none; input-only module.
module dnb_adapter_chk #(
    localparam int unsigned NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned CB  = dnb_cfg_pkg::CRED_CNT_BITS
) (
    // Clock and reset of the checked adapter
    input logic                            clk_i,
    input logic                            rst_ni,
    // Link status, partner counts and pools
    input logic                            link_up,
    input logic          [NCL-1:0][CB-1:0] cred_partner,
    input logic          [NCL-1:0][CB-1:0] partner_pool,
    // FDI receive slot counts
    input logic          [NCL-1:0]         rx_any,
    // The format in force, and both paths in reset with the gearboxes flushed
    input dnb_pkg::fmt_e                   fmt,
    input logic                            fmt_quiet
);
  for (genvar c = 0; c < NCL; c++) begin : g_class
    logic [CB-1:0] prev_q;
    logic [CB-1:0] step;

    always_ff @(posedge clk_i) prev_q <= cred_partner[c];
    assign step = cred_partner[c] - prev_q;

    a_partner_forward :
    assert property (@(posedge clk_i) disable iff (!rst_ni) link_up && $past(
        link_up
    ) && $past(
        rst_ni
    ) |-> (step <= partner_pool[c]))
    else
      $error(
          "dnb_adapter: partner count of class %0d moved by %0d (pool %0d)",
          c,
          step,
          partner_pool[c]
      );
  end

  a_no_slots_link_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up |-> (rx_any == '0))
  else $error("dnb_adapter: slots presented on the FDI while link_up was low");

  a_fmt_quasi_static :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $changed(
      fmt
  ) |-> fmt_quiet)
  else $error("dnb_adapter: the format changed with a path out of reset or a gearbox running");

  a_pool_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_up |-> !$isunknown(partner_pool))
  else $error("dnb_adapter: partner pools unknown while link_up is high");
endmodule
