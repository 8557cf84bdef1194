// Technology wrappers, synthesis and simulation; paths from the repository root.
// Package: the RAM macro tables.
rtl/tech/dnb_tech_pkg.sv
// Level 0: macro selectors (instantiated only when SYNTHESIS is defined; the macros are black
// boxes from the platform's LEF and Liberty files in synthesis, and dv/models/tech in netlist
// simulation), and the read-data hold register.
rtl/tech/dnb_tech_ram_1p_macro.sv
rtl/tech/dnb_tech_ram_2p_macro.sv
rtl/tech/dnb_tech_ram_hold.sv
// Level 1: the wrappers (dnb_tech_ram_2p is built on dnb_tech_ram_2p_2clk).
rtl/tech/dnb_tech_sync.sv
rtl/tech/dnb_tech_clkgate.sv
rtl/tech/dnb_tech_reg_en.sv
rtl/tech/dnb_tech_ram_1p.sv
rtl/tech/dnb_tech_ram_2p_2clk.sv
rtl/tech/dnb_tech_ram_2p.sv
