# dnb_retry_tx: no retry buffer entry is written while it holds an unacknowledged flit.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS dnb_cfg_pkg.sv dnb_pkg.sv dnb_cfg_check.sv dnb_flit_if.sv dnb_ack_if.sv dnb_tech_pkg.sv dnb_tech_reg_en.sv dnb_tech_ram_1p.sv dnb_replica_reg.sv dnb_crc_core.sv dnb_crc_gen.sv dnb_retry_buf.sv dnb_retry_tx.sv dnb_retry_tx_fv.sv --top dnb_retry_tx_fv
prep -top dnb_retry_tx_fv

[files]
../../rtl/pkg/dnb_cfg_pkg.sv
../../rtl/pkg/dnb_pkg.sv
../../rtl/pkg/dnb_cfg_check.sv
../../rtl/if/dnb_flit_if.sv
../../rtl/if/dnb_ack_if.sv
../../rtl/tech/dnb_tech_pkg.sv
../../rtl/tech/dnb_tech_reg_en.sv
../../rtl/tech/dnb_tech_ram_1p.sv
../../rtl/common/dnb_replica_reg.sv
../../rtl/adapter/dnb_crc_core.sv
../../rtl/adapter/dnb_crc_gen.sv
../../rtl/adapter/dnb_retry_buf.sv
../../rtl/adapter/dnb_retry_tx.sv
dnb_retry_tx_fv.sv
