../../../rtl/common/bxw_pkg.sv
../../../rtl/bxw_regs.sv
