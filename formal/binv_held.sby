[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang -G Held=1 --top binv_table_check bxw_pkg.sv bxw_formal_pkg.sv bxw_fifo.sv bxw_rr_arb.sv bxw_ram_1r1w.sv bxw_binv_send.sv bxw_binv_held.sv bxw_binv.sv binv_table_check.sv
prep -top binv_table_check

[files]
../rtl/common/bxw_pkg.sv
bxw_formal_pkg.sv
../rtl/common/bxw_fifo.sv
../rtl/common/bxw_rr_arb.sv
../rtl/common/bxw_ram_1r1w.sv
../rtl/bxw_binv_send.sv
../rtl/bxw_binv_held.sv
../rtl/bxw_binv.sv
binv_table_check.sv
