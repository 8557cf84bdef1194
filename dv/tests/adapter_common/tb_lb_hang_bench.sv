// Bench of the adapter hang tests: the two-die loopback bench of tb_lb_bench (two dnb_adapter
// instances of one configuration back to back through their RDI), with the environment and
// test of tb_lb_hang_pkg (power-state RDI model, probes, one hang scenario per run chosen by
// +hang=NAME; the link state manager scenarios of tb_lb_lsm_rules_test run instead of
// tb_lb_hang_test's own when it names one of them). Plusargs as tb_lb_bench's: +lb_name,
// +mask0, +mask1, +rate, +corrupt, +retrain (+measure is not used here). MAX_CYCLES is the
// cycle watchdog, which fails the run. One run per simulation; prints TEST PASSED or FAILED.
module tb_lb_hang_bench #(
    parameter dnb_cfg_pkg::dnb_cfg_t       CFG        = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter int unsigned                 POOL1      = CFG.CREDIT_SLOTS,
    parameter string                       NAME       = "bb256",
    parameter logic                  [2:0] MASK0      = 3'b111,
    parameter logic                  [2:0] MASK1      = 3'b111,
    parameter int unsigned                 RATE       = CFG.MAX_RATE,
    parameter int unsigned                 CHAN_DELAY = 9,
    parameter int unsigned                 SB_DELAY   = 40,
    parameter bit                          MEASURE    = 1'b0,
    parameter bit                          CORRUPT    = 1'b1,
    parameter bit                          RETRAIN    = 1'b1,
    parameter int unsigned                 MAX_CYCLES = 150000
);
  import tb_lb_pkg::*;
  import tb_lb_hang_pkg::*;

  localparam int unsigned NCL = dnb_pkg::NUM_CLASSES;
  localparam int unsigned BEAT_BITS = CFG.AXI_DATA_BITS;
  localparam int unsigned FSLOTS = dnb_cfg_pkg::flit_slots(CFG);
  localparam int unsigned RDI_BITS = 8 * dnb_cfg_pkg::rdi_bytes(CFG);
  localparam int unsigned CNTW = $clog2(FSLOTS + 1);
  localparam logic [2:0] SUPPORTED = {dnb_cfg_pkg::fmt256_supported(CFG), 2'b11};

  // CFG with another CREDIT_SLOTS.
  function automatic dnb_cfg_pkg::dnb_cfg_t with_pool(dnb_cfg_pkg::dnb_cfg_t c, int unsigned p);
    dnb_cfg_pkg::dnb_cfg_t r;
    r = c;
    r.CREDIT_SLOTS = p;
    return r;
  endfunction

  localparam dnb_cfg_pkg::dnb_cfg_t CFG1 = with_pool(CFG, POOL1);

  logic clk;
  logic done;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  tb_lb_side_if side[2] (.clk(clk));
  tb_lb_probe_if probe[2] (.clk(clk));

  for (genvar d = 0; d < 2; d++) begin : g_die
    localparam dnb_cfg_pkg::dnb_cfg_t CFGD = (d == 0) ? CFG : CFG1;
    dnb_fdi_if #(.CFG(CFGD)) fdi ();
    dnb_rdi_if #(.CFG(CFGD)) rdi ();
    dnb_csr_if #(.CFG(CFGD)) csr ();
    dnb_sb_msg_if sb_tx ();
    dnb_sb_msg_if sb_rx ();

    // FDI.
    for (genvar c = 0; c < NCL; c++) begin : g_class
      assign fdi.tx_valid[c]         = side[d].tx_valid[c];
      assign fdi.tx_hdr[c]           = side[d].tx_hdr[c];
      assign fdi.tx_data[c]          = side[d].tx_data[c][BEAT_BITS-1:0];
      // The driver sends header items and plain beat items (no lead slots).
      assign fdi.tx_lead_count[c]    = '0;
      assign fdi.tx_lead[c]          = '0;
      assign side[d].tx_ready[c]     = fdi.tx_ready[c];
      assign side[d].rx_count[c]     = 4'(fdi.rx_count[c]);
      assign side[d].rx_hdr[c]       = 15'(fdi.rx_hdr[c]);
      assign fdi.cred_released[c]    = side[d].cred_released[c];
      assign side[d].cred_partner[c] = fdi.cred_partner[c];
      for (genvar k = 0; k < 15; k++) begin : g_slot
        if (k < FSLOTS) begin : g_used
          assign side[d].rx_slot[c][k] = fdi.rx_slot[c][k];
        end else begin : g_unused
          assign side[d].rx_slot[c][k] = '0;
        end
      end
    end
    assign side[d].link_up        = fdi.link_up;

    // RDI.
    assign side[d].rdi_tx_valid   = rdi.tx_valid;
    assign side[d].rdi_tx_data    = 2048'(rdi.tx_data);
    assign rdi.tx_ready           = side[d].rdi_tx_ready;
    // The channel model takes a chunk in every ready cycle, one lane word per chunk: every
    // ready cycle is a transfer slot.
    assign rdi.tx_slot            = side[d].rdi_tx_ready;
    assign rdi.rx_valid           = side[d].rdi_rx_valid;
    assign rdi.rx_data            = side[d].rdi_rx_data[RDI_BITS-1:0];
    assign side[d].rdi_state_req  = rdi.state_req;
    assign rdi.state_sts          = side[d].rdi_state_sts;
    assign rdi.rate               = side[d].rdi_rate;
    assign rdi.half_width         = side[d].rdi_half_width;

    // Sideband queues.
    assign side[d].sb_tx_valid    = sb_tx.valid;
    assign side[d].sb_tx_msg      = sb_tx.msg;
    assign sb_tx.ready            = side[d].sb_tx_ready;
    assign sb_rx.valid            = side[d].sb_rx_valid;
    assign sb_rx.msg              = side[d].sb_rx_msg;
    assign side[d].sb_rx_ready    = sb_rx.ready;

    // Control and status.
    assign csr.ctrl               = side[d].ctrl;
    assign side[d].lsm_state      = csr.lsm_state;
    assign side[d].adp_fmt        = csr.adp_fmt;
    assign side[d].adp_retry_used = csr.adp_retry_used;
    assign side[d].adp_err        = csr.adp_err;
    assign side[d].adp_cnt        = csr.adp_cnt;

    // Packer output (probe of the partial-flit bound).
    assign probe[d].pack_valid    = u_adapter.rtx_flit.valid;
    assign probe[d].pack_ready    = u_adapter.rtx_flit.ready;
    assign probe[d].pack_flit     = 2048'(u_adapter.rtx_flit.flit);

    dnb_adapter #(
        .CFG(CFGD)
    ) u_adapter (
        .clk_i         (clk),
        .rst_ni        (side[d].rst_n),
        .fdi           (fdi),
        .rdi           (rdi),
        .sb_tx         (sb_tx),
        .sb_rx         (sb_rx),
        .csr           (csr),
        .partner_pool_o(side[d].partner_pool)
    );
  end

  dnb_dv_watchdog #(
      .MAX_CYCLES(MAX_CYCLES),
      .NAME      ("adapter_hang")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done)
  );

  tb_lb_hang_env env;
  tb_lb_hang_test test;
  tb_lb_lsm_rules_test rules;

  initial begin
    forever begin
      @(posedge clk);
      if (env != null) env.step();
    end
  end

  initial begin
    int unsigned seed;
    string       name;
    int unsigned mask0;
    int unsigned mask1;
    int unsigned rate;
    int unsigned measure;
    int unsigned corrupt;
    int unsigned retrain;
    string       hang;
    if (!$value$plusargs("hang=%s", hang)) hang = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("lb_name=%s", name)) name = NAME;
    if (!$value$plusargs("mask0=%d", mask0)) mask0 = MASK0;
    if (!$value$plusargs("mask1=%d", mask1)) mask1 = MASK1;
    if (!$value$plusargs("rate=%d", rate)) rate = RATE;
    if (!$value$plusargs("measure=%d", measure)) measure = MEASURE;
    if (!$value$plusargs("corrupt=%d", corrupt)) corrupt = CORRUPT;
    if (!$value$plusargs("retrain=%d", retrain)) retrain = RETRAIN;
    $display("INFO adapter_hang %s seed=%0d masks=%0d/%0d rate=%0d %s", name, seed, mask0, mask1,
             rate, $sformatf("measure=%0d corrupt=%0d retrain=%0d", measure, corrupt, retrain));
    if (rate > CFG.MAX_RATE)
      dnb_dv_pkg::dnb_dv_report::abort("adapter_hang", "+rate above MAX_RATE");
    done = 1'b0;
    side[0].rst_n = 1'b0;
    side[1].rst_n = 1'b0;
    env = new(
        $sformatf(
            "loopback %s", name
        ),
        side[0],
        side[1],
        dnb_cfg_pkg::beat_slots(
            CFG
        ),
        CFG.CREDIT_SLOTS,
        POOL1,
        FSLOTS,
        RDI_BITS,
        rate,
        CHAN_DELAY,
        SB_DELAY
    );
    env.set_probes(probe[0], probe[1]);
    env.ch[0].set_rate(CFG.MAX_RATE, rate);
    env.ch[1].set_rate(CFG.MAX_RATE, rate);
    test = new(
        env,
        name,
        SUPPORTED,
        3'(mask0),
        3'(mask1),
        measure != 0,
        corrupt != 0,
        retrain != 0,
        CHAN_DELAY,
        CFG.RETRY_DEPTH,
        dnb_cfg_pkg::flit_max_bytes(
            CFG
        )
    );
    if (tb_lb_lsm_rules_test::handles(hang)) begin
      rules = new(test, env);
      rules.run();
    end else begin
      test.run();
    end
    test.final_check();
    done = 1'b1;
    dnb_dv_pkg::dnb_dv_report::final_report($sformatf("adapter_hang_%s", name));
    $finish;
  end
endmodule
