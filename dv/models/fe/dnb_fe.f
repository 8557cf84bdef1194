// Front-end and channel device models (test bench only). Needs rtl/pkg first.
+incdir+dv/models/fe
dv/models/fe/dnb_fe_pkg.sv
dv/models/fe/dnb_fe_pll.sv
dv/models/fe/dnb_fe_lane_channel.sv
dv/models/fe/dnb_fe_sb_link.sv
dv/models/fe/dnb_fe_pair.sv
