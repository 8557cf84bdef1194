// Link training state machine checkers and their bind file, simulation only. Needs ltsm.f.
dv/chk/ltsm/dnb_ltsm_chk.sv
dv/chk/ltsm/dnb_ltsm_lanes_chk.sv
dv/chk/ltsm/dnb_ltsm_rate_chk.sv
dv/chk/ltsm/dnb_ltsm_clk_chk.sv
// Binds last: they name the checkers above.
dv/chk/ltsm/dnb_ltsm_bind.sv
