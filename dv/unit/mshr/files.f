../../../rtl/common/bxw_pkg.sv
../../../rtl/common/bxw_fifo.sv
../../../rtl/common/bxw_ram_1rw.sv
../../../rtl/common/bxw_ram_1r1w.sv
../../../rtl/bxw_mshr_free_list.sv
../../../rtl/bxw_mshr_tracker.sv
../../../rtl/bxw_mshr_wb_buffer.sv
../../../rtl/bxw_mshr_system.sv
../../../rtl/bxw_mshr_targets.sv
../../../rtl/bxw_mshr.sv
