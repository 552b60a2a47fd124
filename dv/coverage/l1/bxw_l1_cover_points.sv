module bxw_l1_cover_points
  import bxw_pkg::*;
  import bxw_l1_pkg::*;
#(
    parameter l1_cfg_t Cfg = L1CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // top-level ports
    input logic sm_rsp_valid_i,
    input logic sm_rsp_ready_i,

    // signals between units
    input logic                                op_valid_i,
    input logic                                op_take_i,
    input logic                                inv_head_valid_i  [Cfg.SlicePorts],
    input logic                                inv_take_i        [Cfg.SlicePorts],
    input logic                                mark_line_valid_i,
    input logic            [LineAddrWidth-1:0] mark_line_i,
    input logic                                mark_all_i,
    input logic                                miss_alloc_valid_i,
    input miss_alloc_t                         miss_alloc_i,
    input logic                                miss_merge_valid_i,
    input bank_write_t                         fill_write_i,
    input logic                                fill_grant_i,
    input logic                                fill_starved_i,
    input install_t                            install_i,
    input logic                                fill_valid_i      [Cfg.SlicePorts],
    input rsp_t                                fill_i            [Cfg.SlicePorts],
    input logic                                fill_ready_i      [Cfg.SlicePorts],
    input victim_readout_t                     victim_i,
    input logic                                vf_valid_i        [Cfg.SlicePorts],
    input logic                                vf_ready_i        [Cfg.SlicePorts],
    input bank_write_t                         bank_write_i,
    input sector_drop_t                        error_drop_i,
    input logic                                acquire_i,
    input logic                                advance_i         [Cfg.SlicePorts]
);

  logic [Cfg.SlicePorts-1:0] inv_waiting;
  logic [Cfg.SlicePorts-1:0] inv_taken;
  logic [Cfg.SlicePorts-1:0] fill_error;
  logic [Cfg.SlicePorts-1:0] victim_sent;
  logic [Cfg.SlicePorts-1:0] epoch_advance;

  for (genvar p = 0; p < Cfg.SlicePorts; p++) begin : g_port
    assign inv_waiting[p] = inv_head_valid_i[p];
    assign inv_taken[p] = inv_take_i[p];
    assign fill_error[p] = fill_valid_i[p] && fill_ready_i[p] && fill_i[p].status != StatusOk;
    assign victim_sent[p] = vf_valid_i[p] && vf_ready_i[p];
    assign epoch_advance[p] = advance_i[p];
  end

  // pipeline sources
  cp_l1_sm_op_behind_invalidation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i && inv_taken != '0);
  cp_l1_sm_op_between_invalidations :
  cover property (@(posedge clk_i) disable iff (!rst_ni) op_take_i && inv_waiting != '0);
  cp_l1_invalidations_on_every_port :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inv_waiting == '1);

  // miss entries and marks
  cp_l1_load_merged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) miss_merge_valid_i);
  cp_l1_entry_without_install :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      miss_alloc_valid_i && !miss_alloc_i.install);
  cp_l1_entry_marked_at_allocation :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      miss_alloc_valid_i && (mark_all_i || (mark_line_valid_i && mark_line_i == miss_alloc_i.line)));
  cp_l1_line_mark_beside_fill_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mark_line_valid_i && fill_write_i.valid);
  cp_l1_fill_waits_for_bank :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_write_i.valid && !fill_grant_i);
  cp_l1_fill_starved :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_starved_i);
  cp_l1_fill_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_error != '0);

  // installs
  cp_l1_install_tracked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      install_i.valid && install_i.state == SectorTracked);
  cp_l1_install_untracked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      install_i.valid && install_i.state == SectorUntracked);
  cp_l1_install_hinted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      install_i.valid && install_i.state == SectorHinted);

  // stores, acquires, epochs and victim fills
  cp_l1_store_updates_copy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_write_i.valid);
  cp_l1_store_error_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_drop_i.valid);
  cp_l1_acquire_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acquire_i);
  cp_l1_epoch_advance :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_advance != '0);
  cp_l1_victim_readout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) victim_i.valid);
  cp_l1_victim_fill_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) victim_sent != '0);

  // sm response back-pressure
  cp_l1_sm_response_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sm_rsp_valid_i && !sm_rsp_ready_i);

endmodule
