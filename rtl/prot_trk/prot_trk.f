// Protocol layer request tracker (dnb_prot_tracker, beside the two bridges in dnb_d2d_top),
// synthesis and simulation; paths from the repository root. Needs rtl/pkg and rtl/if first.
rtl/prot_trk/dnb_prot_tracker.sv
