[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang --top mshr_targets_check bxw_pkg.sv bxw_formal_pkg.sv bxw_fifo.sv bxw_rr_arb.sv bxw_ram_1r1w.sv bxw_mshr_targets.sv mshr_targets_check.sv
prep -top mshr_targets_check

[files]
../rtl/common/bxw_pkg.sv
bxw_formal_pkg.sv
../rtl/common/bxw_fifo.sv
../rtl/common/bxw_rr_arb.sv
../rtl/common/bxw_ram_1r1w.sv
../rtl/bxw_mshr_targets.sv
mshr_targets_check.sv
