// Logical PHY model for the LTSM test bench: answers the LTSM's controls on dnb_phy_ctrl_if
// as the interface header and the logical PHY section specify, with results the test sets.
//  - cmp_start clears cmp_words; then cmp_words counts one compared word per cycle while
//    rx_pat is not PAT_NONE. cmp_err_mask is repairmb_mask (PAT_LANE_ID while the LTSM is in
//    MB_REPAIRMB), datatrain_mask[rate] (PAT_LFSR at the current rate), else zero.
//  - vld_ok and rev_detect are vld_ok_val and rev_val (what the DUT's receiver finds).
//  - deskew_start clears deskew_done/deskew_fail; DESKEW_CYCLES later one of them rises
//    (deskew_fail when deskew_bad is set).
class tb_ltsm_phy_model #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
);
  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  localparam int unsigned DESKEW_CYCLES = 24;
  typedef logic [M-1:0][PL-1:0] mask_t;

  virtual dnb_phy_ctrl_if #(.CFG(CFG))         pc;
  virtual dnb_csr_if #(.CFG(CFG))              csr;
  virtual tb_pair_if                           pif;
  mask_t                                       repairmb_mask;
  mask_t                                       datatrain_mask[4];
  logic                                [M-1:0] vld_ok_val;
  logic                                [M-1:0] rev_val;
  bit                                          deskew_bad;
  int unsigned                                 deskew_cnt;
  int unsigned                                 cmp_starts;
  int unsigned                                 deskew_starts;
  int unsigned                                 lfsr_resets;

  function new(virtual dnb_phy_ctrl_if #(.CFG(CFG)) p, virtual dnb_csr_if #(.CFG(CFG)) c,
               virtual tb_pair_if i);
    pc = p;
    csr = c;
    pif = i;
    repairmb_mask = '0;
    foreach (datatrain_mask[r]) datatrain_mask[r] = '0;
    vld_ok_val = '1;
    rev_val = '0;
    deskew_bad = 1'b0;
    deskew_cnt = 0;
    cmp_starts = 0;
    deskew_starts = 0;
    lfsr_resets = 0;
  endfunction

  task run();
    pc.cmp_words = '0;
    pc.cmp_err_mask = '0;
    pc.vld_ok = '0;
    pc.rev_detect = '0;
    pc.rev_err_mask = '0;
    pc.deskew_done = 1'b0;
    pc.deskew_fail = 1'b0;
    forever begin
      bit start;
      bit dstart;
      @(posedge pif.lclk);
      start  = pc.cmp_start;
      dstart = pc.deskew_start;
      if (pc.lfsr_reset) lfsr_resets++;
      @(negedge pif.lclk);
      if (!pif.lrst_n) begin
        pc.cmp_words = '0;
        pc.deskew_done = 1'b0;
        pc.deskew_fail = 1'b0;
        deskew_cnt = 0;
        continue;
      end
      if (start) begin
        pc.cmp_words = '0;
        cmp_starts++;
      end else if (pc.rx_pat != dnb_pkg::PAT_NONE && pc.cmp_words != 16'hFFFF) begin
        pc.cmp_words = pc.cmp_words + 1;
      end
      pc.vld_ok = vld_ok_val;
      pc.rev_detect = rev_val;
      if (pc.rx_pat == dnb_pkg::PAT_LANE_ID && csr.ltsm_state == dnb_pkg::LT_MB_REPAIRMB) begin
        pc.cmp_err_mask = repairmb_mask;
      end else if (pc.rx_pat == dnb_pkg::PAT_LFSR) begin
        pc.cmp_err_mask = datatrain_mask[pc.rate];
      end else begin
        pc.cmp_err_mask = '0;
      end
      if (dstart) begin
        pc.deskew_done = 1'b0;
        pc.deskew_fail = 1'b0;
        deskew_cnt = DESKEW_CYCLES;
        deskew_starts++;
      end else if (deskew_cnt > 0) begin
        deskew_cnt--;
        if (deskew_cnt == 0) begin
          pc.deskew_done = !deskew_bad;
          pc.deskew_fail = deskew_bad;
        end
      end
    end
  endtask
endclass
