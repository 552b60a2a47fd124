../../../rtl/common/bxw_pkg.sv
../../../rtl/bxw_atomic_fadd.sv
../../../rtl/bxw_atomic.sv
atomic_reference.sv
