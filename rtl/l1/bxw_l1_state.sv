module bxw_l1_state
  import bxw_pkg::*;
  import bxw_l1_pkg::*;
#(
    parameter l1_cfg_t Cfg = L1CfgDefault,
    localparam int unsigned SetWidth = l1_set_width(Cfg),
    localparam int unsigned WayWidth = l1_way_width(Cfg)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // p1 read of one set
    input  logic         [MaxL1SetWidth-1:0] read_set_i,
    output frame_state_t                     read_o    [Cfg.Ways],

    // updates
    input sector_drop_t                      drop_i,
    input frame_alloc_t                      alloc_i,
    input logic                              acquire_i,
    input install_t                          install_i,
    input sector_drop_t                      error_drop_i,
    input logic                              advance_i      [Cfg.SlicePorts],
    input logic         [HintEpochWidth-1:0] advance_epoch_i[Cfg.SlicePorts]
);

  frame_state_t frames_q   [Cfg.Sets][Cfg.Ways];
  frame_state_t frames_next[Cfg.Sets][Cfg.Ways];

  function automatic logic frame_is(logic [MaxL1SetWidth-1:0] set, logic [MaxL1WayWidth-1:0] way,
                                    int unsigned set_index, int unsigned way_index);
    return 32'(set) == set_index && 32'(way) == way_index;
  endfunction

  function automatic frame_state_t drop_sectors(frame_state_t frame, logic [Sectors-1:0] sectors);
    for (int unsigned sector = 0; sector < Sectors; sector++) begin
      if (sectors[sector]) begin
        frame.sectors[sector] = '0;
      end
    end
    return frame;
  endfunction

  // a hint older than the epoch before the new one leaves its sector untracked
  function automatic frame_state_t expire_hints(frame_state_t frame,
                                                logic [HintEpochWidth-1:0] epoch);
    logic [HintEpochWidth-1:0] previous;
    previous = epoch - 1'b1;
    for (int unsigned sector = 0; sector < Sectors; sector++) begin
      if (frame.sectors[sector].state == SectorHinted &&
          frame.sectors[sector].epoch != epoch && frame.sectors[sector].epoch != previous) begin
        frame.sectors[sector].state = SectorUntracked;
        frame.sectors[sector].epoch = '0;
      end
    end
    return frame;
  endfunction

  // p1 read
  for (genvar way = 0; way < Cfg.Ways; way++) begin : gen_read
    assign read_o[way] = frames_q[read_set_i[SetWidth-1:0]][way];
  end

  // next state, later steps win
  always_comb begin
    for (int unsigned set = 0; set < Cfg.Sets; set++) begin
      for (int unsigned way = 0; way < Cfg.Ways; way++) begin
        frame_state_t frame;
        frame = frames_q[set][way];

        if (alloc_i.valid && frame_is(alloc_i.set, alloc_i.way, set, way)) begin
          frame.valid   = 1'b1;
          frame.slice   = alloc_i.slice;
          frame.sectors = '0;
        end

        if (install_i.valid && frame_is(install_i.set, install_i.way, set, way)) begin
          frame.sectors[install_i.sector].state = install_i.state;
          frame.sectors[install_i.sector].epoch = install_i.epoch;
        end

        if (drop_i.valid && frame_is(drop_i.set, drop_i.way, set, way)) begin
          frame = drop_sectors(frame, drop_i.sectors);
        end

        if (acquire_i) begin
          for (int unsigned sector = 0; sector < Sectors; sector++) begin
            if (frame.sectors[sector].state inside {SectorUntracked, SectorHinted}) begin
              frame.sectors[sector] = '0;
            end
          end
        end

        for (int unsigned port = 0; port < Cfg.SlicePorts; port++) begin
          if (advance_i[port] && frame.valid && frame.slice == SliceIdWidth'(port)) begin
            frame = expire_hints(frame, advance_epoch_i[port]);
          end
        end

        if (error_drop_i.valid && frame_is(error_drop_i.set, error_drop_i.way, set, way)) begin
          frame = drop_sectors(frame, error_drop_i.sectors);
        end

        frames_next[set][way] = frame;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < Cfg.Sets; set++) begin
        for (int unsigned way = 0; way < Cfg.Ways; way++) begin
          frames_q[set][way] <= '0;
        end
      end
    end else begin
      frames_q <= frames_next;
    end
  end

`ifndef SYNTHESIS
  // an install lands in a frame that its miss entry keeps allocated
  install_into_valid_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    install_i.valid |-> frames_q[install_i.set[SetWidth-1:0]][install_i.way[WayWidth-1:0]].valid)
  else $error("bxw_l1_state: install into a frame that was never allocated");

  install_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    install_i.valid |-> install_i.state != SectorInvalid)
  else $error("bxw_l1_state: install without a state");

  // a frame taken by a miss is unlocked, so no fill of it installs in that cycle
  alloc_apart_from_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i.valid && install_i.valid |-> alloc_i.set != install_i.set ||
      alloc_i.way != install_i.way)
  else $error("bxw_l1_state: frame allocated and installed in one cycle");

  // set fields beyond the build stay zero
  set_fields_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(read_set_i) < Cfg.Sets && (!alloc_i.valid || 32'(alloc_i.set) < Cfg.Sets) &&
      (!install_i.valid || 32'(install_i.set) < Cfg.Sets) &&
      (!drop_i.valid || 32'(drop_i.set) < Cfg.Sets))
  else $error("bxw_l1_state: set index beyond the build");

  // an acquire leaves only tracked copies behind
  logic acquire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_q <= 1'b0;
    end else begin
      acquire_q <= acquire_i;
    end
  end

  function automatic logic set_has_untracked(logic [SetWidth-1:0] set);
    for (int unsigned way = 0; way < Cfg.Ways; way++) begin
      for (int unsigned sector = 0; sector < Sectors; sector++) begin
        if (frames_q[set][way].sectors[sector].state inside {SectorUntracked, SectorHinted}) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  acquire_clears_read_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acquire_q |-> !set_has_untracked(
      read_set_i[SetWidth-1:0]
  ))
  else $error("bxw_l1_state: untracked sector left after an acquire");
`endif

endmodule
