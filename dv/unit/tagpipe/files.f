../../../rtl/common/bxw_pkg.sv
../../../rtl/common/bxw_ram_1r1w.sv
../../../rtl/bxw_tagpipe_victim.sv
../../../rtl/bxw_tagpipe_decide.sv
../../../rtl/bxw_tagpipe.sv
