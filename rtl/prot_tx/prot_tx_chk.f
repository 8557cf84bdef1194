// Protocol TX bridge checkers and their bind file, simulation only. Needs prot_tx.f first.
rtl/prot_tx/dnb_prot_tx_chk.sv
rtl/prot_tx/dnb_prot_tx_gate_chk.sv
rtl/prot_tx/dnb_prot_ram_fifo_chk.sv
// Binds last: they name the checkers above.
rtl/prot_tx/dnb_prot_tx_bind.sv
