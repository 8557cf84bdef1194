// Link training state machine checkers and their bind file, simulation only. Needs ltsm.f.
dv/chk/ltsm/dnb_ltsm_chk.sv
// Binds last: they name the checkers above.
dv/chk/ltsm/dnb_ltsm_bind.sv
