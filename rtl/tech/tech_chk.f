// Technology wrapper checkers and their bind file, simulation only. Needs tech.f first.
rtl/tech/dnb_tech_ram_1p_chk.sv
rtl/tech/dnb_tech_ram_2p_chk.sv
rtl/tech/dnb_tech_sync_chk.sv
// Binds last: they name the checkers above.
rtl/tech/dnb_tech_bind.sv
