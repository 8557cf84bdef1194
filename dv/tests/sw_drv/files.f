-f dv/common/dnb_dv.f
dv/tests/sw_drv/tb_sw_drv.sv
dv/tests/sw_drv/tb_sw_drv_dpi.c
sw/dnb_drv.c
