// Request tracker checker and its bind file, simulation only. Needs prot_trk.f first.
dv/chk/prot_trk/dnb_prot_tracker_chk.sv
dv/chk/prot_trk/dnb_prot_tracker_pin_chk.sv
dv/chk/prot_trk/dnb_prot_tracker_rec_chk.sv
// Bind last: it names the checkers above.
dv/chk/prot_trk/dnb_prot_trk_bind.sv
