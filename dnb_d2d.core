CAPI=2:
# Danube-D2D die-to-die link controller: the design as a FuseSoC core. The file list is
# rtl/dnb_rtl.f expanded in its order (make core checks that they agree). Targets: lint of
# each shipped configuration with Verilator (lint_bbdfe, lint_rfctl); CI runs make core, which
# runs "fusesoc --cores-root . run --target lint_rfctl danube:ip:dnb_d2d".
name: danube:ip:dnb_d2d:1.0
description: Danube-D2D die-to-die link controller (Baseband-DFE and RF-control configurations)

filesets:
  waivers:
    file_type: vlt
    files:
      - lint/verilator_waivers.vlt

  rtl:
    file_type: systemVerilogSource
    files:
      - rtl/pkg/dnb_cfg_pkg.sv
      - rtl/pkg/dnb_pkg.sv
      - rtl/pkg/dnb_cfg_check.sv
      - rtl/if/dnb_fdi_if.sv
      - rtl/if/dnb_rdi_if.sv
      - rtl/if/dnb_flit_if.sv
      - rtl/if/dnb_ack_if.sv
      - rtl/if/dnb_rxdec_if.sv
      - rtl/if/dnb_phy_ctrl_if.sv
      - rtl/if/dnb_fe_if.sv
      - rtl/if/dnb_sb_msg_if.sv
      - rtl/if/dnb_csr_if.sv
      - rtl/if/dnb_trk_if.sv
      - rtl/if/dnb_axi_if.sv
      - rtl/if/dnb_axis_if.sv
      - rtl/if/dnb_apb_if.sv
      - rtl/tech/dnb_tech_pkg.sv
      - rtl/tech/dnb_tech_ram_1p_macro.sv
      - rtl/tech/dnb_tech_ram_2p_macro.sv
      - rtl/tech/dnb_tech_ram_hold.sv
      - rtl/tech/dnb_tech_sync.sv
      - rtl/tech/dnb_tech_clkgate.sv
      - rtl/tech/dnb_tech_reg_en.sv
      - rtl/tech/dnb_tech_ram_1p.sv
      - rtl/tech/dnb_tech_ram_2p_2clk.sv
      - rtl/tech/dnb_tech_ram_2p.sv
      - rtl/common/dnb_reset_sync.sv
      - rtl/common/dnb_reset_handshake.sv
      - rtl/common/dnb_pulse_sync.sv
      - rtl/common/dnb_handshake_sync.sv
      - rtl/common/dnb_req_rsp_sync.sv
      - rtl/common/dnb_async_fifo.sv
      - rtl/common/dnb_sync_fifo.sv
      - rtl/common/dnb_skid_buffer.sv
      - rtl/common/dnb_reg_slice.sv
      - rtl/common/dnb_wrr_arbiter.sv
      - rtl/common/dnb_credit_counter.sv
      - rtl/common/dnb_replica_reg.sv
      - rtl/adapter/dnb_crc_core.sv
      - rtl/adapter/dnb_slot_buffer.sv
      - rtl/adapter/dnb_retry_buf.sv
      - rtl/adapter/dnb_tx_gearbox.sv
      - rtl/adapter/dnb_rx_gearbox.sv
      - rtl/adapter/dnb_flit_unpacker.sv
      - rtl/adapter/dnb_lsm.sv
      - rtl/adapter/dnb_retry_rx.sv
      - rtl/adapter/dnb_flit_fill.sv
      - rtl/adapter/dnb_crc_gen.sv
      - rtl/adapter/dnb_crc_check.sv
      - rtl/adapter/dnb_flit_packer.sv
      - rtl/adapter/dnb_retry_tx.sv
      - rtl/adapter/dnb_adapter.sv
      - rtl/phy/dnb_phy_scrambler.sv
      - rtl/phy/dnb_phy_popcnt.sv
      - rtl/phy/dnb_phy_lane_map.sv
      - rtl/phy/dnb_phy_rx_pack.sv
      - rtl/phy/dnb_phy_pattern_gen.sv
      - rtl/phy/dnb_phy_deskew.sv
      - rtl/phy/dnb_phy_pattern_cmp.sv
      - rtl/phy/dnb_phy_tx.sv
      - rtl/phy/dnb_phy_rx.sv
      - rtl/phy/dnb_phy.sv
      - rtl/ltsm/dnb_ltsm_timer.sv
      - rtl/ltsm/dnb_ltsm_msg.sv
      - rtl/ltsm/dnb_ltsm_lanes.sv
      - rtl/ltsm/dnb_ltsm_xchg.sv
      - rtl/ltsm/dnb_ltsm_out.sv
      - rtl/ltsm/dnb_ltsm_clk.sv
      - rtl/ltsm/dnb_ltsm_rate.sv
      - rtl/ltsm/dnb_ltsm.sv
      - rtl/sideband/dnb_sb_crc8.sv
      - rtl/sideband/dnb_sb_tx_engine.sv
      - rtl/sideband/dnb_sb_rx_engine.sv
      - rtl/sideband/dnb_sb_ctrl.sv
      - rtl/prot_tx/dnb_prot_ram_fifo.sv
      - rtl/prot_tx/dnb_prot_strb_gen.sv
      - rtl/prot_tx/dnb_prot_tx_group.sv
      - rtl/prot_tx/dnb_prot_tx_axi.sv
      - rtl/prot_tx/dnb_prot_tx_gate.sv
      - rtl/prot_tx/dnb_prot_tx_rsp.sv
      - rtl/prot_tx/dnb_prot_tx_stream.sv
      - rtl/prot_tx/dnb_prot_tx.sv
      - rtl/prot_trk/dnb_prot_tracker.sv
      - rtl/prot_rx/dnb_prot_rx_bsplit.sv
      - rtl/prot_rx/dnb_prot_rx_pool.sv
      - rtl/prot_rx/dnb_prot_rx_rsp.sv
      - rtl/prot_rx/dnb_prot_rx_req.sv
      - rtl/prot_rx/dnb_prot_rx_stream.sv
      - rtl/prot_rx/dnb_prot_rx.sv
      - rtl/regs/dnb_regs_map_pkg.sv
      - rtl/regs/dnb_regs_pkg.sv
      - rtl/regs/dnb_regs_file.sv
      - rtl/regs/dnb_regs_apb.sv
      - rtl/regs/dnb_regs_remote.sv
      - rtl/regs/dnb_regs.sv
      - rtl/top/dnb_d2d_top.sv

targets:
  default: &default
    filesets: [waivers, rtl]
    toplevel: dnb_d2d_top

  lint_bbdfe:
    <<: *default
    default_tool: verilator
    parameters: [CONFIG=BBDFE]
    tools:
      verilator:
        mode: lint-only
        verilator_options: [-Wall, --timing]

  lint_rfctl:
    <<: *default
    default_tool: verilator
    parameters: [CONFIG=RFCTL]
    tools:
      verilator:
        mode: lint-only
        verilator_options: [-Wall, --timing]

parameters:
  CONFIG:
    datatype: str
    description: Shipped configuration, "BBDFE" (Baseband-DFE) or "RFCTL" (RF-control)
    paramtype: vlogparam
