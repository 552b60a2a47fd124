[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top binv_send_check bxw_pkg.sv bxw_formal_pkg.sv bxw_fifo.sv bxw_rr_arb.sv bxw_ram_1r1w.sv bxw_binv_send.sv binv_send_check.sv
prep -top binv_send_check

[files]
../rtl/common/bxw_pkg.sv
bxw_formal_pkg.sv
../rtl/common/bxw_fifo.sv
../rtl/common/bxw_rr_arb.sv
../rtl/common/bxw_ram_1r1w.sv
../rtl/bxw_binv_send.sv
binv_send_check.sv
