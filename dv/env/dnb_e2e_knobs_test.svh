// dnb_e2e_knobs_test: the packer's register settings other than their reset values under mixed
// traffic (part of dnb_env_pkg; registers section: CTRL.IDLE_FILL, ARB, FLIT_TMR). After
// training, each die measures the flits it sends on a quiet link (flit monitor on its RDI),
// then gets CTRL.IDLE_FILL = 1, arbiter weights unlike the reset values (3, 3, 3, 0) and
// unlike the other die's (die A: REQ 1, RSP 5, STREAM 2, credit return 1; die B: 6, 1, 4, 2),
// and a non-zero PARTIAL_FLIT_TIMEOUT (die A 5, die B 40), each read back. Checked: on a quiet
// link with IDLE_FILL the flits sent per cycle reach 90% of what the lanes carry (raw lane
// bytes per cycle over the flit size: the formats section's idle flits keep the mainband
// busy) while without it they stayed below half of that; random AXI writes, reads and stream
// packets both ways with backpressure are then delivered as the reference model says.
class dnb_e2e_knobs_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  localparam int unsigned WINDOW = 2000;  // quiet cycles measured
  int unsigned weights[2][4] = '{'{1, 5, 2, 1}, '{6, 1, 4, 2}};  // REQ, RSP, STREAM, CREDIT
  int unsigned pft[2] = '{5, 40};

  // Flits each die sends in WINDOW quiet cycles.
  task quiet_flits(output longint unsigned n[2]);
    longint unsigned n0[2];
    for (int d = 0; d < 2; d++) n0[d] = env.probe[d].flit_tx;
    wait_lclk(WINDOW);
    for (int d = 0; d < 2; d++) n[d] = env.probe[d].flit_tx - n0[d];
  endtask

  virtual task body();
    bit [31:0] v;
    bit [31:0] w;
    longint unsigned off[2];
    longint unsigned on[2];
    real full;
    int unsigned flit_bytes;
    set_backpressure(85, 15);
    reset_and_train();
    rd(0, "STATUS", v);
    flit_bytes = (fget("STATUS", "FORMAT", v) == 32'(dnb_spec_consts_pkg::SPEC_FMT_256)) ? 256 : 68;
    full = real'(WINDOW) * real'(raw_bytes) / real'(flit_bytes);
    traffic(n_bursts / 4, "with the reset values");
    wait_lclk(500);
    quiet_flits(off);
    for (int d = 0; d < 2; d++) begin
      rd(d, "CTRL", v);
      wr(d, "CTRL", v | fval("CTRL", "IDLE_FILL", 1));
      w = fval("ARB", "REQ", weights[d][0]) | fval("ARB", "RSP", weights[d][1]) |
          fval("ARB", "STREAM", weights[d][2]) | fval("ARB", "CREDIT", weights[d][3]);
      wr(d, "ARB", w);
      rd(d, "FLIT_TMR", v);
      wr(d, "FLIT_TMR", (v & ~fval("FLIT_TMR", "PARTIAL_FLIT_TIMEOUT", 32'hFF)) | fval(
         "FLIT_TMR", "PARTIAL_FLIT_TIMEOUT", pft[d]));
      rd(d, "CTRL", v);
      rpt.check(fget("CTRL", "IDLE_FILL", v) == 1, $sformatf("die %0d CTRL 0x%08h", d, v));
      rd(d, "ARB", v);
      rpt.check(v == w, $sformatf("die %0d ARB 0x%08h, written 0x%08h", d, v, w));
      rd(d, "FLIT_TMR", v);
      rpt.check(fget("FLIT_TMR", "PARTIAL_FLIT_TIMEOUT", v) == pft[d], $sformatf(
                "die %0d FLIT_TMR 0x%08h, PARTIAL_FLIT_TIMEOUT %0d written", d, v, pft[d]));
    end
    wait_lclk(200);
    quiet_flits(on);
    for (int d = 0; d < 2; d++) begin
      rpt.info($sformatf(
               "die %0d: %0d flits in %0d quiet cycles without IDLE_FILL, %0d with it (%0.1f fill)",
               d,
               off[d],
               WINDOW,
               on[d],
               full
               ));
      rpt.check(real'(on[d]) >= 0.9 * full, $sformatf(
                "die %0d: %0d flits in %0d quiet cycles with IDLE_FILL, expected at least %0.1f",
                d,
                on[d],
                WINDOW,
                0.9 * full
                ));
      rpt.check(real'(off[d]) < 0.5 * full, $sformatf(
                "die %0d: %0d flits in %0d quiet cycles without IDLE_FILL (not below %0.1f)",
                d,
                off[d],
                WINDOW,
                0.5 * full
                ));
    end
    traffic(n_bursts, "with IDLE_FILL, weights and partial-flit timeouts set");
  endtask
endclass
