// Sideband controller checkers and their bind file, simulation only. Needs sideband.f.
rtl/sideband/dnb_sb_ctrl_chk.sv
rtl/sideband/dnb_sb_tx_engine_chk.sv
rtl/sideband/dnb_sb_rx_engine_chk.sv
// Binds last: they name the checkers above.
rtl/sideband/dnb_sb_bind.sv
