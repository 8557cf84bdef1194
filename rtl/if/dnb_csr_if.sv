// dnb_csr_if: control and status between the register file and the units, link clock domain.
//  - ctrl: every control field (dnb_pkg::dnb_ctrl_t), levels except the fields the package marks
//    as one-cycle pulses.
//  - status: levels sampled by the register file on read.
//  - *_err: one-cycle error event pulses, one bit per dnb_pkg::err_code_e, per source unit;
//    *_cnt: one-cycle counter increment pulses, one bit per dnb_pkg::cnt_e. The register file
//    counts, captures the first error and raises interrupts from them.
interface dnb_csr_if #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  localparam int unsigned NE = dnb_pkg::NUM_ERR;
  localparam int unsigned NC = dnb_pkg::NUM_CNT;

  dnb_pkg::dnb_ctrl_t ctrl;
  // Link training state machine.
  dnb_pkg::ltsm_state_e ltsm_state;
  logic [1:0] ltsm_rate;
  logic ltsm_half_width;
  logic [M-1:0] ltsm_reversed;
  logic [M-1:0][PL-1:0] ltsm_lane_fail;
  logic [NE-1:0] ltsm_err;
  logic [NC-1:0] ltsm_cnt;
  // Adapter.
  dnb_pkg::lsm_state_e lsm_state;
  dnb_pkg::fmt_e adp_fmt;
  logic [7:0] adp_retry_used;  // unacknowledged flits in the retry buffer
  logic [NE-1:0] adp_err;
  logic [NC-1:0] adp_cnt;
  // Logical PHY.
  logic [15:0] phy_lane_err;  // error counter of the lane ctrl.lane_sel selects
  logic [NE-1:0] phy_err;
  // Sideband controller.
  logic [NE-1:0] sb_err;
  logic [NC-1:0] sb_cnt;
  // Protocol layer (its link-clock side).
  logic [7:0] prot_wr_outstanding;
  logic [7:0] prot_rd_outstanding;
  logic [NE-1:0] prot_err;

  modport regs(
      output ctrl,
      input ltsm_state, ltsm_rate, ltsm_half_width, ltsm_reversed, ltsm_lane_fail, ltsm_err,
      input ltsm_cnt, lsm_state, adp_fmt, adp_retry_used, adp_err, adp_cnt, phy_lane_err,
      input phy_err, sb_err, sb_cnt, prot_wr_outstanding, prot_rd_outstanding, prot_err
  );
  modport ltsm(
      input ctrl,
      output ltsm_state, ltsm_rate, ltsm_half_width, ltsm_reversed, ltsm_lane_fail, ltsm_err,
      output ltsm_cnt
  );
  modport adapter(input ctrl, output lsm_state, adp_fmt, adp_retry_used, adp_err, adp_cnt);
  modport phy(input ctrl, output phy_lane_err, phy_err);
  modport sb(input ctrl, output sb_err, sb_cnt);
  modport prot(input ctrl, output prot_wr_outstanding, prot_rd_outstanding, prot_err);
endinterface
