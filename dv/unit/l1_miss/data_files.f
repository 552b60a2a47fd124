../../../rtl/common/bxw_pkg.sv
../../../rtl/l1/bxw_l1_pkg.sv
../../../rtl/common/bxw_ram_1rw.sv
../../../rtl/l1/bxw_l1_data.sv
