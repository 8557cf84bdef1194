// Protocol TX bridge, synthesis and simulation; paths from the repository root.
// Needs rtl/pkg, rtl/if, rtl/tech/tech.f and rtl/common/common.f first.
// Level 0: leaf modules built on the common cells only.
rtl/prot_tx/dnb_prot_ram_fifo.sv
rtl/prot_tx/dnb_prot_strb_gen.sv
// Level 1: modules built on level 0.
rtl/prot_tx/dnb_prot_tx_group.sv
rtl/prot_tx/dnb_prot_tx_axi.sv
rtl/prot_tx/dnb_prot_tx_gate.sv
// Level 2.
rtl/prot_tx/dnb_prot_tx_rsp.sv
rtl/prot_tx/dnb_prot_tx_stream.sv
// Level 3: the bridge.
rtl/prot_tx/dnb_prot_tx.sv
