// Protocol TX bridge checkers and their bind file, simulation only. Needs prot_tx.f first.
dv/chk/prot_tx/dnb_prot_tx_chk.sv
dv/chk/prot_tx/dnb_prot_tx_gate_chk.sv
dv/chk/prot_tx/dnb_prot_ram_fifo_chk.sv
dv/chk/prot_tx/dnb_prot_tx_axi_chk.sv
dv/chk/prot_tx/dnb_prot_tx_rsp_chk.sv
dv/chk/prot_tx/dnb_prot_tx_stream_chk.sv
dv/chk/prot_tx/dnb_prot_tx_group_chk.sv
// Binds last: they name the checkers above.
dv/chk/prot_tx/dnb_prot_tx_bind.sv
