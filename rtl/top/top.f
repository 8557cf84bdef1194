// Top level, synthesis and simulation.
rtl/top/dnb_d2d_top.sv
