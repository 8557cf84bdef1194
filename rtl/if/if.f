rtl/if/dnb_fdi_if.sv
rtl/if/dnb_rdi_if.sv
rtl/if/dnb_flit_if.sv
rtl/if/dnb_ack_if.sv
rtl/if/dnb_rxdec_if.sv
rtl/if/dnb_phy_ctrl_if.sv
rtl/if/dnb_fe_if.sv
rtl/if/dnb_sb_msg_if.sv
rtl/if/dnb_csr_if.sv
rtl/if/dnb_trk_if.sv
rtl/if/dnb_axi_if.sv
rtl/if/dnb_axis_if.sv
rtl/if/dnb_apb_if.sv
