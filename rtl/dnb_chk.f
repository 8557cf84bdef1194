// Danube-D2D assertion checkers and their bind files (simulation and lint only).
-f rtl/tech/tech_chk.f
-f rtl/common/common_chk.f
-f rtl/adapter/adapter_chk.f
-f rtl/phy/phy_chk.f
-f rtl/ltsm/ltsm_chk.f
-f rtl/sideband/sideband_chk.f
-f rtl/prot_tx/prot_tx_chk.f
-f rtl/prot_rx/prot_rx_chk.f
-f rtl/regs/regs_chk.f
