// Technology wrapper checkers and their bind file, simulation only. Needs tech.f first.
dv/chk/tech/dnb_tech_ram_1p_chk.sv
dv/chk/tech/dnb_tech_ram_2p_chk.sv
dv/chk/tech/dnb_tech_ram_2p_2clk_chk.sv
dv/chk/tech/dnb_tech_sync_chk.sv
// Binds last: they name the checkers above.
dv/chk/tech/dnb_tech_bind.sv
