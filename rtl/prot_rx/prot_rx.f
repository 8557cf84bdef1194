// Protocol RX bridge and the request tracker, synthesis and simulation; paths from the
// repository root. Needs rtl/pkg, rtl/if, rtl/tech/tech.f and rtl/common/common.f first.
// Level 0: leaf modules built on the common cells only.
rtl/prot_rx/dnb_prot_tracker.sv
rtl/prot_rx/dnb_prot_rx_pool.sv
rtl/prot_rx/dnb_prot_rx_req.sv
rtl/prot_rx/dnb_prot_rx_rsp.sv
rtl/prot_rx/dnb_prot_rx_stream.sv
// Level 1: the bridge.
rtl/prot_rx/dnb_prot_rx.sv
