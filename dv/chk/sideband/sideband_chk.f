// Sideband controller checkers and their bind file, simulation only. Needs sideband.f.
dv/chk/sideband/dnb_sb_ctrl_chk.sv
dv/chk/sideband/dnb_sb_tx_engine_chk.sv
dv/chk/sideband/dnb_sb_rx_engine_chk.sv
// Binds last: they name the checkers above.
dv/chk/sideband/dnb_sb_bind.sv
