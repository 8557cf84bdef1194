// Danube-D2D assertion checkers and their bind files (simulation and lint only).
-f dv/chk/tech/tech_chk.f
-f dv/chk/common/common_chk.f
-f dv/chk/adapter/adapter_chk.f
-f dv/chk/phy/phy_chk.f
-f dv/chk/ltsm/ltsm_chk.f
-f dv/chk/sideband/sideband_chk.f
-f dv/chk/prot_tx/prot_tx_chk.f
-f dv/chk/prot_trk/prot_trk_chk.f
-f dv/chk/prot_rx/prot_rx_chk.f
-f dv/chk/regs/regs_chk.f
