// Link training state machine, synthesis and simulation. Needs rtl/pkg, rtl/if
// (dnb_phy_ctrl_if, dnb_fe_if, dnb_rdi_if, dnb_sb_msg_if, dnb_csr_if) first.
// Level 0: modules without submodules of this unit.
rtl/ltsm/dnb_ltsm_timer.sv
rtl/ltsm/dnb_ltsm_msg.sv
rtl/ltsm/dnb_ltsm_lanes.sv
rtl/ltsm/dnb_ltsm_xchg.sv
rtl/ltsm/dnb_ltsm_out.sv
// Level 1: built on level 0.
rtl/ltsm/dnb_ltsm_clk.sv
rtl/ltsm/dnb_ltsm_rate.sv
// Level 2: unit top.
rtl/ltsm/dnb_ltsm.sv
