../../../rtl/common/bxw_pkg.sv
../../../rtl/common/bxw_fifo.sv
../../../rtl/common/bxw_rr_arb.sv
../../../rtl/common/bxw_ram_1r1w.sv
../../../rtl/bxw_binv_send.sv
../../../rtl/bxw_binv_held.sv
../../../rtl/bxw_binv.sv
