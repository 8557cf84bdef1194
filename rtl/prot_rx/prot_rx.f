// Protocol RX bridge, synthesis and simulation; paths from the repository root. Needs
// rtl/pkg, rtl/if, rtl/tech/tech.f, rtl/common/common.f, rtl/prot_tx/prot_tx.f and the
// request tracker's rtl/prot_trk/prot_trk.f first (file lists nest one level only, from
// rtl/dnb_rtl.f).
// Level 0: leaf modules built on the common cells only.
rtl/prot_rx/dnb_prot_rx_bsplit.sv
rtl/prot_rx/dnb_prot_rx_pool.sv
rtl/prot_rx/dnb_prot_rx_rsp.sv
// Level 1: the request and stream handlers.
rtl/prot_rx/dnb_prot_rx_req.sv
rtl/prot_rx/dnb_prot_rx_stream.sv
// Level 2: the bridge.
rtl/prot_rx/dnb_prot_rx.sv
