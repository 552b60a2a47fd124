../../../rtl/common/bxw_pkg.sv
../../../rtl/common/bxw_fifo.sv
../../../rtl/common/bxw_rr_arb.sv
../../../rtl/common/bxw_ram_1rw.sv
../../../rtl/common/bxw_ram_1r1w.sv
../../../rtl/bxw_atomic_fadd.sv
../../../rtl/bxw_atomic.sv
../../../rtl/bxw_data_bank.sv
../../../rtl/bxw_data.sv
../../../rtl/bxw_regs.sv
../../../rtl/bxw_mem_atomic.sv
../../../rtl/bxw_mem.sv
../atomic/atomic_reference.sv
