common/bxw_pkg.sv
common/bxw_reset_sync.sv
common/bxw_fifo.sv
common/bxw_rr_arb.sv
common/bxw_ram_1rw.sv
common/bxw_ram_1r1w.sv
bxw_ingress_group.sv
bxw_ingress_replay.sv
bxw_ingress.sv
bxw_tagpipe_victim.sv
bxw_tagpipe_decide.sv
bxw_tagpipe.sv
bxw_mshr_free_list.sv
bxw_mshr_targets.sv
bxw_mshr_tracker.sv
bxw_mshr_wb_buffer.sv
bxw_mshr_system.sv
bxw_mshr.sv
bxw_atomic_fadd.sv
bxw_atomic.sv
bxw_data_bank.sv
bxw_data.sv
bxw_binv_send.sv
bxw_binv_held.sv
bxw_binv.sv
bxw_share_filter.sv
bxw_share.sv
bxw_regs.sv
bxw_mem_atomic.sv
bxw_mem.sv
bxw_resp.sv
bxw_epoch.sv
bxw_top.sv
