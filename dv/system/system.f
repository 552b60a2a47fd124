-F ../../rtl/bxw_small.f
-F ../../rtl/bxw_l1_units.f
bxw_system_tb.sv
