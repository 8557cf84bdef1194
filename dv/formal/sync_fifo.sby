# dnb_sync_fifo, registered and fall-through: no overflow or underflow, order, held output.
[tasks]
registered
fall_through

[options]
mode prove

[engines]
abc pdr

[script]
registered: read_slang -D FORMAL -U SYNTHESIS dnb_tech_pkg.sv dnb_tech_reg_en.sv dnb_tech_ram_2p_2clk.sv dnb_tech_ram_2p.sv dnb_sync_fifo.sv dnb_stream_fv_shadow.sv dnb_sync_fifo_fv.sv --top dnb_sync_fifo_fv -G FALL_THROUGH=0
fall_through: read_slang -D FORMAL -U SYNTHESIS dnb_tech_pkg.sv dnb_tech_reg_en.sv dnb_tech_ram_2p_2clk.sv dnb_tech_ram_2p.sv dnb_sync_fifo.sv dnb_stream_fv_shadow.sv dnb_sync_fifo_fv.sv --top dnb_sync_fifo_fv -G FALL_THROUGH=1
prep -top dnb_sync_fifo_fv

[files]
../../rtl/tech/dnb_tech_pkg.sv
../../rtl/tech/dnb_tech_reg_en.sv
../../rtl/tech/dnb_tech_ram_2p_2clk.sv
../../rtl/tech/dnb_tech_ram_2p.sv
../../rtl/common/dnb_sync_fifo.sv
dnb_stream_fv_shadow.sv
dnb_sync_fifo_fv.sv
