// Link training state machine checkers and their bind file, simulation only. Needs ltsm.f.
rtl/ltsm/dnb_ltsm_chk.sv
// Binds last: they name the checkers above.
rtl/ltsm/dnb_ltsm_bind.sv
