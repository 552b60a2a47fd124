../../../rtl/common/bxw_pkg.sv
../../../rtl/l1/bxw_l1_pkg.sv
../../../rtl/common/bxw_rr_arb.sv
../../../rtl/l1/bxw_l1_miss.sv
