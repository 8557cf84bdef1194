// Protocol RX bridge checkers and their bind file, simulation only. Needs prot_rx.f and
// dv/chk/prot_trk/prot_trk_chk.f first.
dv/chk/prot_rx/dnb_prot_rx_chk.sv
dv/chk/prot_rx/dnb_prot_rx_bsplit_chk.sv
dv/chk/prot_rx/dnb_prot_rx_pool_chk.sv
dv/chk/prot_rx/dnb_prot_rx_req_chk.sv
dv/chk/prot_rx/dnb_prot_rx_rsp_chk.sv
dv/chk/prot_rx/dnb_prot_rx_stream_chk.sv
// Binds last: they name the checkers above.
dv/chk/prot_rx/dnb_prot_rx_bind.sv
