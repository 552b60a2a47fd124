../../../rtl/common/bxw_pkg.sv
../../../rtl/common/bxw_ram_1r1w.sv
../../../rtl/bxw_share_filter.sv
../../../rtl/bxw_share.sv
