# dnb_async_fifo, two free clocks: no overflow or underflow, order, held read output.
[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS dnb_tech_sync.sv dnb_tech_reg_en.sv dnb_tech_pkg.sv dnb_tech_ram_2p_2clk.sv dnb_async_fifo.sv dnb_async_fifo_fv.sv --top dnb_async_fifo_fv
prep -top dnb_async_fifo_fv

[files]
../../rtl/tech/dnb_tech_pkg.sv
../../rtl/tech/dnb_tech_sync.sv
../../rtl/tech/dnb_tech_reg_en.sv
../../rtl/tech/dnb_tech_ram_2p_2clk.sv
../../rtl/common/dnb_async_fifo.sv
dnb_async_fifo_fv.sv
