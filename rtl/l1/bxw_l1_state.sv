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
  function automatic logic [Sectors-1:0] expired_hints(
      logic valid, sector_t [Sectors-1:0] sectors, logic advance, logic [HintEpochWidth-1:0] epoch);
    logic [HintEpochWidth-1:0] previous;
    logic [       Sectors-1:0] expired;
    previous = epoch - 1'b1;
    for (int unsigned sector = 0; sector < Sectors; sector++) begin
      expired[sector] = advance && valid && sectors[sector].state == SectorHinted &&
          sectors[sector].epoch != epoch && sectors[sector].epoch != previous;
    end
    return expired;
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
        logic advance;
        logic [HintEpochWidth-1:0] epoch;
        logic [Sectors-1:0] expired;
        logic [Sectors-1:0] installed;

        // Expired hints are found from the registered frame, off the path of the p1 commands.
        // A sector installed in this cycle was already compared with the new epoch.
        advance = 1'b0;
        epoch   = '0;
        for (int unsigned port = 0; port < Cfg.SlicePorts; port++) begin
          if (frames_q[set][way].slice == SliceIdWidth'(port)) begin
            advance = advance_i[port];
            epoch   = advance_epoch_i[port];
          end
        end
        expired =
            expired_hints(frames_q[set][way].valid, frames_q[set][way].sectors, advance, epoch);
        installed = '0;

        frame = frames_q[set][way];

        if (alloc_i.valid && frame_is(alloc_i.set, alloc_i.way, set, way)) begin
          frame.valid   = 1'b1;
          frame.slice   = alloc_i.slice;
          frame.sectors = '0;
        end

        if (install_i.valid && frame_is(install_i.set, install_i.way, set, way)) begin
          frame.sectors[install_i.sector].state = install_i.state;
          frame.sectors[install_i.sector].epoch = install_i.epoch;
          installed[install_i.sector] = 1'b1;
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

        for (int unsigned sector = 0; sector < Sectors; sector++) begin
          if (expired[sector] && !installed[sector] &&
              frame.sectors[sector].state == SectorHinted) begin
            frame.sectors[sector].state = SectorUntracked;
            frame.sectors[sector].epoch = '0;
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

  // hints stay within one epoch of their port, from the cycle after an advance on
  function automatic logic hint_current(sector_t sector, logic [HintEpochWidth-1:0] epoch);
    return sector.state != SectorHinted || sector.epoch == epoch || sector.epoch == epoch - 1'b1;
  endfunction

  logic    [  SliceIdWidth-1:0] install_slice;
  sector_t                      install_sector;
  logic    [HintEpochWidth-1:0] install_epoch;
  logic    [HintEpochWidth-1:0] read_epoch     [Cfg.Ways];
  logic                         read_advancing [Cfg.Ways];
  logic                         read_untracked;
  logic                         acquire_q;

  assign install_slice  = frames_q[install_i.set[SetWidth-1:0]][install_i.way[WayWidth-1:0]].slice;
  assign install_sector = '{state: install_i.state, epoch: install_i.epoch};

  always_comb begin
    install_epoch  = '0;
    read_untracked = 1'b0;
    for (int unsigned way = 0; way < Cfg.Ways; way++) begin
      read_epoch[way]     = '0;
      read_advancing[way] = 1'b0;
      for (int unsigned port = 0; port < Cfg.SlicePorts; port++) begin
        if (read_o[way].slice == SliceIdWidth'(port)) begin
          read_epoch[way]     = advance_epoch_i[port];
          read_advancing[way] = advance_i[port];
        end
      end
      for (int unsigned sector = 0; sector < Sectors; sector++) begin
        if (read_o[way].sectors[sector].state inside {SectorUntracked, SectorHinted}) begin
          read_untracked = 1'b1;
        end
      end
    end
    for (int unsigned port = 0; port < Cfg.SlicePorts; port++) begin
      if (install_slice == SliceIdWidth'(port)) begin
        install_epoch = advance_epoch_i[port];
      end
    end
  end

  hinted_install_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_i.valid |-> hint_current(
      install_sector, install_epoch
  ))
  else $error("bxw_l1_state: hinted install more than one epoch old");

  for (genvar way = 0; way < Cfg.Ways; way++) begin : gen_hint_checks
    for (genvar sector = 0; sector < Sectors; sector++) begin : gen_sector
      read_hint_current :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_o[way].valid && !read_advancing[way] |->
          hint_current(
          read_o[way].sectors[sector], read_epoch[way]
      ))
      else
        $error("bxw_l1_state: hinted sector %0d of way %0d more than one epoch old", sector, way);
    end
  end

  // an acquire leaves only tracked copies behind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_q <= 1'b0;
    end else begin
      acquire_q <= acquire_i;
    end
  end

  acquire_clears_read_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acquire_q |-> !read_untracked)
  else $error("bxw_l1_state: untracked sector left after an acquire");
`endif

endmodule
