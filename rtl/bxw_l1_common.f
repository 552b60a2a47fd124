common/bxw_pkg.sv
common/bxw_reset_sync.sv
common/bxw_fifo.sv
common/bxw_rr_arb.sv
common/bxw_ram_1rw.sv
common/bxw_ram_1r1w.sv
-F bxw_l1_units.f
