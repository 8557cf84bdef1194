// One configuration of the CRC unit test: dnb_crc_gen and dnb_crc_check against the bit-serial
// reference model (tb_crc_model), in every format the configuration carries (FMTS).
// Generator, per format: random flits back to back with the output always ready (every flit
// must leave exactly 2 cycles after it entered, one flit per cycle), then with input gaps and
// output backpressure (order, content and the valid/ready hold rule checked); half of them with
// a random sequence number on seq_i/seq_en_i. Every output flit is compared with the model: CRC
// bytes filled with CRC(bytes), or CRC(bytes) ^ SEQ_TERM(seq) with seq_en_i, other bytes
// unchanged (Raw: unchanged).
// Checker, per format, input with and without gaps, output ready high (receive side): every
// generated flit unchanged (must pass), every single-bit error of three flits (data and CRC
// field), random bursts of 2..CRC-width bits inside the covered bytes or inside the CRC field,
// random odd-weight errors anywhere in the flit, random two-bit errors in the covered bytes (all
// must fail; Raw: bad must stay 0); the generated flits with a sequence number, unchanged (the
// syndrome must be SEQ_TERM of their number) and with one bit flipped (it must not be). Every
// checker output's syndrome is the model's (computed CRC XOR received field; 0 in Raw), and
// frame_bad is the input's framing mark (set on random flits; 0 in Raw), and bad is 0 (the
// verdict, the syndrome against the sequence term, is the retry receiver's). out is checked
// exactly 1 cycle after in (stage-1 register, syndrome combinational from it) with the flit
// and format unchanged.
module tb_crc_bench #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG    = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter string                 NAME   = "bbdfe",
    parameter int unsigned           N_B2B  = 400,
    parameter int unsigned           N_RAND = 1500
) (
    output logic done_o  // this configuration has finished
);
  import dnb_dv_pkg::*;
  import tb_crc_pkg::*;

  localparam int unsigned FLIT_BYTES = dnb_cfg_pkg::flit_max_bytes(CFG);
  localparam int unsigned FLIT_BITS = 8 * FLIT_BYTES;
  localparam int unsigned N_FMTS = dnb_cfg_pkg::fmt256_supported(CFG) ? 3 : 2;
  localparam int unsigned MAX_CYCLES = 400000;

  typedef tb_crc_model::flit_t flit_t;
  typedef struct {
    flit_t         flit;
    bit            bad;
    bit            frame_bad;
    logic [31:0]   syndrome;
    dnb_pkg::fmt_e fmt;
    int unsigned   cycle;
  } exp_t;
  typedef struct {
    flit_t      flit;
    bit         seq_en;
    logic [7:0] seq;
  } stim_t;

  logic       clk;
  logic       rst_n;
  logic [7:0] gen_seq;
  logic       gen_seq_en;
  logic       chk_frame_bad;

  dnb_flit_if #(.CFG(CFG)) gen_in ();
  dnb_flit_if #(.CFG(CFG)) gen_out ();
  dnb_flit_if #(.CFG(CFG)) chk_in ();
  dnb_flit_if #(.CFG(CFG)) chk_out ();

  dnb_crc_gen #(
      .CFG(CFG)
  ) u_gen (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .in      (gen_in),
      .seq_i   (gen_seq),
      .seq_en_i(gen_seq_en),
      .out     (gen_out)
  );

  dnb_crc_check #(
      .CFG(CFG)
  ) u_chk (
      .clk_i (clk),
      .rst_ni(rst_n),
      .in    (chk_in),
      .out   (chk_out)
  );

  dnb_dv_watchdog #(
      .MAX_CYCLES(MAX_CYCLES),
      .NAME      ("adapter_crc")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done_o)
  );

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  dnb_dv_report  rpt;
  dnb_pkg::fmt_e cur_fmt;
  int unsigned   cyc;
  // Stimulus and expectations.
  stim_t         gen_stim_q     [$];
  exp_t          gen_exp_q      [$];
  flit_t         pool_q         [$];  // generated flits without sequence number
  stim_t         pool_seq_q     [$];  // generated flits with their sequence number
  flit_t         chk_stim_q     [$];
  bit            chk_stim_bad_q [$];
  bit            chk_stim_fb_q  [$];
  exp_t          chk_exp_q      [$];
  int unsigned   gen_valid_pct;
  int unsigned   gen_ready_pct;
  int unsigned   chk_valid_pct;
  bit            strict_latency;
  // Previous cycle of gen_out, for the hold rule.
  bit            prev_out_stall;
  flit_t         prev_out_flit;
  // Counts.
  int unsigned   n_gen;
  int unsigned   n_chk_good;
  int unsigned   n_chk_bad;
  int unsigned   n_bp_cycles;
  int unsigned   n_model_errs;
  int unsigned   n_chk_seq;
  int unsigned   n_chk_fb;

  function automatic flit_t to_max(logic [FLIT_BITS-1:0] f);
    flit_t r;
    r = '0;
    r[FLIT_BITS-1:0] = f;
    return r;
  endfunction

  // A random flit of the format: random bytes, zero above the flit; the CRC bytes are zero
  // (as the packer and retry transmitter present them) or, in one flit of four, random (the
  // generator must overwrite them). Raw: random in every byte (passed unchanged).
  function automatic flit_t rand_flit(dnb_pkg::fmt_e fmt);
    flit_t       f;
    int unsigned nb;
    f  = '0;
    nb = tb_crc_model::flit_bytes(fmt, FLIT_BYTES);
    for (int unsigned b = 0; b < nb; b++) f[8*b+:8] = 8'($urandom);
    if (fmt != dnb_pkg::FMT_RAW && $urandom_range(3, 0) != 0) begin
      for (int unsigned k = 0; k < tb_crc_model::crc_bits(fmt); k++) begin
        f[8*tb_crc_model::covered_bytes(fmt)+k] = 1'b0;
      end
    end
    return f;
  endfunction

  function automatic flit_t expected_gen(flit_t f, dnb_pkg::fmt_e fmt, bit en, logic [7:0] sq);
    if (fmt == dnb_pkg::FMT_RAW) return f;
    return en ? tb_crc_model::fill_seq(f, fmt, sq) : tb_crc_model::fill(f, fmt);
  endfunction

  // A generator stimulus: in CRC formats half of them with a random sequence number.
  function automatic stim_t rand_stim(dnb_pkg::fmt_e fmt);
    stim_t t;
    t.flit = rand_flit(fmt);
    t.seq_en = ($urandom_range(1, 0) != 0);
    t.seq = 8'($urandom);
    return t;
  endfunction

  // Queue one checker input; bad_exp is the value the specification requires. For a CRC format
  // the model must agree (a disagreement is a model or specification error and fails the test).
  function automatic void push_chk(flit_t f, bit bad_exp);
    if (cur_fmt != dnb_pkg::FMT_RAW && tb_crc_model::good(f, cur_fmt) == bad_exp) begin
      n_model_errs++;
      rpt.error($sformatf(
                "reference model disagrees with the specified detection (bad=%0b)", bad_exp));
    end
    chk_stim_q.push_back(f);
    chk_stim_bad_q.push_back(cur_fmt == dnb_pkg::FMT_RAW ? 1'b0 : bad_exp);
    chk_stim_fb_q.push_back($urandom_range(7, 0) == 0);
  endfunction

  // Queue a generated DATA flit with sequence number sq, unchanged (err 0: its syndrome must be
  // SEQ_TERM(sq)) or with an error (err 1: it must not be).
  function automatic void push_chk_seq(flit_t f, logic [7:0] sq, bit err);
    if (cur_fmt != dnb_pkg::FMT_RAW && (tb_crc_model::syndrome(
            f, cur_fmt
        ) == tb_crc_model::seq_term(
            cur_fmt, sq
        )) == err) begin
      n_model_errs++;
      rpt.error($sformatf(
                "reference model disagrees with the sequence term of %0d (error %0b)", sq, err));
    end
    chk_stim_q.push_back(f);
    chk_stim_bad_q.push_back(1'b0);
    chk_stim_fb_q.push_back(1'b0);
    n_chk_seq++;
  endfunction

  // Per-cycle sampling of both units, then the drive for the next cycle; called at every rising
  // edge (inputs of the units are driven with nonblocking assignments).
  task automatic cycle_body();
    exp_t e;
    if (!rst_n) begin
      gen_in.valid  <= 1'b0;
      gen_out.ready <= 1'b0;
      chk_in.valid  <= 1'b0;
      chk_out.ready <= 1'b1;
      prev_out_stall = 1'b0;
    end else begin
      // Generator input transfer.
      if (gen_in.valid && gen_in.ready) begin
        e.flit = expected_gen(to_max(gen_in.flit), gen_in.fmt, gen_seq_en, gen_seq);
        e.fmt = gen_in.fmt;
        e.bad = gen_seq_en;  // marks a flit with sequence number for the pools
        e.frame_bad = 1'b0;
        e.syndrome = {24'h0, gen_seq};
        e.cycle = cyc;
        gen_exp_q.push_back(e);
      end
      if (strict_latency && gen_in.valid) begin
        rpt.check(gen_in.ready, "generator in.ready low with out.ready high (one flit per cycle)");
      end
      // Generator output: hold rule, content, order, latency.
      if (prev_out_stall) begin
        rpt.check(gen_out.valid && to_max(gen_out.flit) == prev_out_flit,
                  "generator out changed or dropped valid while stalled");
      end
      if (gen_out.valid && !gen_out.ready) n_bp_cycles++;
      if (gen_out.valid && gen_out.ready) begin
        if (gen_exp_q.size() == 0) begin
          rpt.error("generator out: a flit that was never presented at in");
        end else begin
          e = gen_exp_q.pop_front();
          n_gen++;
          rpt.check(to_max(gen_out.flit) == e.flit, $sformatf(
                    "generator out flit %0d (%s): got %h expected %h",
                    n_gen,
                    e.fmt.name(),
                    gen_out.flit,
                    e.flit[FLIT_BITS-1:0]
                    ));
          rpt.check(gen_out.fmt == e.fmt, "generator out.fmt differs from in.fmt");
          if (strict_latency) begin
            rpt.check(cyc - e.cycle == 2, $sformatf(
                      "generator latency %0d cycles, the CRC unit section states 2", cyc - e.cycle
                      ));
          end else begin
            rpt.check(cyc - e.cycle >= 2, $sformatf(
                      "generator latency %0d cycles, the CRC unit section states 2", cyc - e.cycle
                      ));
          end
          if (e.bad) pool_seq_q.push_back('{to_max(gen_out.flit), 1'b1, e.syndrome[7:0]});
          else pool_q.push_back(to_max(gen_out.flit));
        end
      end
      prev_out_stall = gen_out.valid && !gen_out.ready;
      prev_out_flit  = to_max(gen_out.flit);
      // Checker input transfer and output (ready always high: exactly one cycle).
      if (chk_in.valid && chk_in.ready) begin
        e.flit = to_max(chk_in.flit);
        e.fmt = chk_in.fmt;
        e.frame_bad = (chk_in.fmt != dnb_pkg::FMT_RAW) && chk_in.bad;
        e.syndrome = tb_crc_model::syndrome(e.flit, chk_in.fmt);
        e.bad = e.frame_bad || (e.syndrome != '0);
        e.cycle = cyc;
        void'(chk_stim_bad_q.pop_front());
        chk_exp_q.push_back(e);
      end
      if (chk_in.valid) rpt.check(chk_in.ready, "checker in.ready low (receive side never stalls)");
      if (chk_out.valid) begin
        if (chk_exp_q.size() == 0) begin
          rpt.error("checker out: a flit that was never presented at in");
        end else begin
          e = chk_exp_q.pop_front();
          rpt.check(cyc - e.cycle == 1, $sformatf(
                    "checker out %0d cycles after in, the CRC unit section states 1 register",
                    cyc - e.cycle
                    ));
          rpt.check(to_max(chk_out.flit) == e.flit, "checker out.flit differs from in.flit");
          rpt.check(chk_out.fmt == e.fmt, "checker out.fmt differs from in.fmt");
          rpt.check(!chk_out.bad, $sformatf(
                    "checker (%s) bad=%0b, expected 0 (the verdict is the retry receiver's)",
                    e.fmt.name(),
                    chk_out.bad
                    ));
          rpt.check(32'(chk_out.syndrome) == e.syndrome, $sformatf(
                    "checker (%s) syndrome %h, the reference model gives %h",
                    e.fmt.name(),
                    chk_out.syndrome,
                    e.syndrome
                    ));
          rpt.check(chk_out.frame_bad == e.frame_bad, $sformatf(
                    "checker (%s) frame_bad=%0b, the input's framing mark %0b",
                    e.fmt.name(),
                    chk_out.frame_bad,
                    e.frame_bad
                    ));
          if (e.frame_bad) n_chk_fb++;
          if (e.bad) n_chk_bad++;
          else n_chk_good++;
        end
      end
      // Drive the next cycle.
      if (!gen_in.valid || gen_in.ready) begin
        if (gen_stim_q.size() != 0 && $urandom_range(99, 0) < gen_valid_pct) begin
          stim_t t;
          t = gen_stim_q.pop_front();
          gen_in.valid <= 1'b1;
          gen_in.flit <= t.flit[FLIT_BITS-1:0];
          gen_seq <= t.seq;
          gen_seq_en <= (cur_fmt != dnb_pkg::FMT_RAW) && t.seq_en;
        end else begin
          gen_in.valid <= 1'b0;
          gen_in.flit <= FLIT_BITS'($urandom);
          gen_seq <= 8'($urandom);
          gen_seq_en <= 1'($urandom);
        end
      end
      gen_out.ready <= ($urandom_range(99, 0) < gen_ready_pct);
      if (!chk_in.valid || chk_in.ready) begin
        if (chk_stim_q.size() != 0 && $urandom_range(99, 0) < chk_valid_pct) begin
          chk_in.valid  <= 1'b1;
          chk_in.flit   <= chk_stim_q.pop_front() [FLIT_BITS-1:0];
          chk_frame_bad <= chk_stim_fb_q.pop_front();
        end else begin
          chk_in.valid  <= 1'b0;
          chk_frame_bad <= 1'($urandom);
        end
      end
    end
    cyc = cyc + 1;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      cycle_body();
    end
  end

  assign gen_in.fmt    = cur_fmt;
  assign gen_in.bad    = 1'b0;
  assign gen_in.replay = 1'b0;
  assign chk_in.fmt    = cur_fmt;
  assign chk_in.bad    = chk_frame_bad;
  assign chk_in.replay = 1'b0;

  task automatic wait_drained();
    while (gen_stim_q.size() != 0 || gen_exp_q.size() != 0 || chk_stim_q.size() != 0 ||
           chk_exp_q.size() != 0 || gen_in.valid || chk_in.valid) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // Flips the bits at serial positions pos of f.
  function automatic flit_t flip(flit_t f, int unsigned pos[$]);
    flit_t r;
    r = f;
    foreach (pos[i]) r[tb_crc_model::serial_bit(pos[i])] = ~r[tb_crc_model::serial_bit(pos[i])];
    return r;
  endfunction

  task automatic run_generator(dnb_pkg::fmt_e fmt);
    pool_q.delete();
    pool_seq_q.delete();
    // Back to back, output always ready.
    strict_latency = 1'b1;
    gen_valid_pct  = 100;
    gen_ready_pct  = 100;
    for (int unsigned i = 0; i < N_B2B; i++) gen_stim_q.push_back(rand_stim(fmt));
    wait_drained();
    // Gaps and backpressure with changing rates.
    strict_latency = 1'b0;
    for (int unsigned i = 0; i < N_RAND; i++) gen_stim_q.push_back(rand_stim(fmt));
    while (gen_stim_q.size() != 0) begin
      gen_valid_pct = $urandom_range(4, 1) * 25;
      gen_ready_pct = $urandom_range(4, 1) * 25;
      repeat (100) @(posedge clk);
    end
    gen_valid_pct = 100;
    gen_ready_pct = 100;
    wait_drained();
  endtask

  task automatic run_checker(dnb_pkg::fmt_e fmt);
    int unsigned cov_bits;
    int unsigned all_bits;
    int unsigned w;
    int unsigned len;
    int unsigned start;
    int unsigned weight;
    int unsigned pos      [$];
    bit          used     [int unsigned];
    flit_t       f;
    cov_bits = 8 * tb_crc_model::covered_bytes(fmt);
    w = tb_crc_model::crc_bits(fmt);
    all_bits = 8 * tb_crc_model::flit_bytes(fmt, FLIT_BYTES);
    if (fmt == dnb_pkg::FMT_RAW) begin
      cov_bits = all_bits;
      w = (FLIT_BYTES == 256) ? 32 : 16;
    end
    // No error, back to back then with gaps.
    chk_valid_pct = 100;
    foreach (pool_q[i]) push_chk(pool_q[i], 1'b0);
    wait_drained();
    chk_valid_pct = 60;
    foreach (pool_q[i]) if (i < 300) push_chk(pool_q[i], 1'b0);
    wait_drained();
    chk_valid_pct = 100;
    // Every single-bit error position of three flits.
    for (int unsigned n = 0; n < 3; n++) begin
      f = pool_q[$urandom_range(pool_q.size()-1, 0)];
      for (int unsigned p = 0; p < all_bits; p++) begin
        pos.delete();
        pos.push_back(p);
        push_chk(flip(f, pos), 1'b1);
      end
      wait_drained();
    end
    // Bursts of 2..w bits: inside the covered bytes or inside the CRC field (the guarantee of
    // the specification is stated for the covered bits; the CRC field's bits are stored in an
    // order other than the division order, so a burst across the boundary is not guaranteed).
    chk_valid_pct = 70;
    for (int unsigned n = 0; n < 600; n++) begin
      f   = pool_q[$urandom_range(pool_q.size()-1, 0)];
      len = $urandom_range(w, 2);
      if (fmt != dnb_pkg::FMT_RAW && $urandom_range(3, 0) == 0) begin
        start = cov_bits + $urandom_range(w - len, 0);
      end else begin
        start = $urandom_range(cov_bits - len, 0);
      end
      pos.delete();
      pos.push_back(start);
      for (int unsigned k = 1; k + 1 < len; k++)
      if ($urandom_range(1, 0) != 0) pos.push_back(start + k);
      pos.push_back(start + len - 1);
      push_chk(flip(f, pos), 1'b1);
    end
    wait_drained();
    // Odd-weight errors (1..31 bits) anywhere in the flit, CRC field included.
    for (int unsigned n = 0; n < 600; n++) begin
      f = pool_q[$urandom_range(pool_q.size()-1, 0)];
      weight = 2 * $urandom_range(15, 0) + 1;
      pos.delete();
      used.delete();
      while (pos.size() < weight) begin
        start = $urandom_range(all_bits - 1, 0);
        if (!used.exists(start)) begin
          used[start] = 1'b1;
          pos.push_back(start);
        end
      end
      push_chk(flip(f, pos), 1'b1);
    end
    wait_drained();
    // Flits generated with a sequence number: unchanged, then with one bit flipped.
    for (int unsigned n = 0; n < pool_seq_q.size() && n < 400; n++) begin
      push_chk_seq(pool_seq_q[n].flit, pool_seq_q[n].seq, 1'b0);
      if (fmt != dnb_pkg::FMT_RAW && n % 2 == 0) begin
        pos.delete();
        pos.push_back($urandom_range(all_bits - 1, 0));
        push_chk_seq(flip(pool_seq_q[n].flit, pos), pool_seq_q[n].seq, 1'b1);
      end
    end
    wait_drained();
    // Two-bit errors inside the covered bytes.
    for (int unsigned n = 0; n < 300; n++) begin
      f = pool_q[$urandom_range(pool_q.size()-1, 0)];
      pos.delete();
      pos.push_back($urandom_range(cov_bits - 1, 0));
      start = $urandom_range(cov_bits - 1, 0);
      while (start == pos[0]) start = $urandom_range(cov_bits - 1, 0);
      pos.push_back(start);
      push_chk(flip(f, pos), 1'b1);
    end
    wait_drained();
  endtask

  // Known answers of the bit-serial model structure: "123456789" with polynomial 0x1021, initial
  // all ones, no reflection, no final inversion gives 0x29B1; the same 32-bit structure with
  // polynomial 0x04C11DB7 gives 0x0376E6E7 (published check values of those parameter sets).
  task automatic model_self_test();
    flit_t        f;
    string        s;
    logic  [31:0] c;
    s = "123456789";
    f = '0;
    for (int i = 0; i < 9; i++) f[8*i+:8] = s[i];
    c = tb_crc_model::compute_poly(f, 9, 16, 32'h0000_1021);
    rpt.check(c == 32'h0000_29B1, $sformatf("model CRC-16 known answer %h, expected 29b1", c));
    c = tb_crc_model::compute_poly(f, 9, 32, 32'h04C1_1DB7);
    rpt.check(c == 32'h0376_E6E7, $sformatf("model CRC-32 known answer %h, expected 0376e6e7", c));
    // The sequence term is linear, zero for number 0, and differs for every two numbers (a
    // deleted, repeated or reordered flit is detected, formats section).
    for (int unsigned k = 0; k < 2; k++) begin
      dnb_pkg::fmt_e fm;
      bit            seen[logic [31:0]];
      fm = (k == 0) ? dnb_pkg::FMT_68 : dnb_pkg::FMT_256;
      rpt.check(tb_crc_model::seq_term(fm, 8'd0) == '0, "model SEQ_TERM(0) is not zero");
      seen.delete();
      for (int unsigned a = 0; a < 256; a++) begin
        rpt.check(!seen.exists(tb_crc_model::seq_term(fm, 8'(a))), $sformatf(
                  "model SEQ_TERM(%0d) equals another number's (%s)", a, fm.name()));
        seen[tb_crc_model::seq_term(fm, 8'(a))] = 1'b1;
        rpt.check(tb_crc_model::seq_term(fm, 8'(a)) == (tb_crc_model::seq_term(fm, 8'(a & 8'h0F)
                  ) ^ tb_crc_model::seq_term(fm, 8'(a & 8'hF0))), $sformatf(
                  "model SEQ_TERM(%0d) not linear (%s)", a, fm.name()));
      end
    end
  endtask

  initial begin
    dnb_pkg::fmt_e fmts[3];
    rpt = new($sformatf("crc %s", NAME));
    done_o = 1'b0;
    cyc = 0;
    rst_n = 1'b0;
    cur_fmt = dnb_pkg::FMT_RAW;
    gen_valid_pct = 100;
    gen_ready_pct = 100;
    chk_valid_pct = 100;
    strict_latency = 1'b0;
    n_gen = 0;
    n_chk_good = 0;
    n_chk_bad = 0;
    n_bp_cycles = 0;
    n_model_errs = 0;
    n_chk_seq = 0;
    n_chk_fb = 0;
    chk_frame_bad = 1'b0;
    gen_seq = '0;
    gen_seq_en = 1'b0;
    model_self_test();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fmts[0] = dnb_pkg::FMT_68;
    fmts[1] = dnb_pkg::FMT_RAW;
    fmts[2] = dnb_pkg::FMT_256;
    for (int i = N_FMTS - 1; i >= 0; i--) begin
      cur_fmt = fmts[i];
      rpt.info($sformatf("format %s", cur_fmt.name()));
      run_generator(cur_fmt);
      run_checker(cur_fmt);
    end
    rpt.check(n_bp_cycles > 0, "the generator output was never stalled");
    rpt.check(
        n_chk_seq > 0 && n_chk_fb > 0, $sformatf(
        "checker: %0d flits with a sequence number, %0d with a framing mark", n_chk_seq, n_chk_fb));
    rpt.info($sformatf(
             "generated=%0d checked good=%0d checked with errors=%0d stall cycles=%0d",
             n_gen,
             n_chk_good,
             n_chk_bad,
             n_bp_cycles
             ));
    rpt.summary();
    done_o = 1'b1;
  end
endmodule
