// Synthesis tops of the units for the unit-by-unit layout (make pnr), kept beside each unit;
// read after rtl/dnb_rtl.f. Not part of the product's file list.
rtl/ltsm/dnb_ltsm_syn_top.sv
rtl/regs/dnb_regs_syn_top.sv
rtl/sideband/dnb_sb_ctrl_syn_top.sv
rtl/prot_trk/dnb_prot_tracker_syn_top.sv
rtl/prot_tx/dnb_prot_tx_syn_top.sv
rtl/prot_rx/dnb_prot_rx_syn_top.sv
rtl/phy/dnb_phy_syn_top.sv
rtl/adapter/dnb_adapter_syn_top.sv
