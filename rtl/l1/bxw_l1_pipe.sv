module bxw_l1_pipe
  import bxw_pkg::*;
  import bxw_l1_pkg::*;
#(
    parameter l1_cfg_t Cfg = L1CfgDefault,
    parameter type req_t = bxw_pkg::req_t,
    parameter type inv_t = bxw_pkg::inv_t,
    localparam int unsigned PortIndexWidth = $clog2(Cfg.SlicePorts)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // sm operation from intake
    input  logic       op_valid_i,
    input  l1_op_t     op_i,
    output logic       op_take_o,
    output logic       fence_done_o,
    output l1_return_t return_o,

    // invalidation heads of the ports
    input  logic inv_valid_i[Cfg.SlicePorts],
    input  inv_t inv_i      [Cfg.SlicePorts],
    output logic inv_take_o [Cfg.SlicePorts],
    output logic inv_done_o [Cfg.SlicePorts],

    // sector state
    output logic         [MaxL1SetWidth-1:0] state_set_o,
    input  frame_state_t                     state_i    [Cfg.Ways],
    output sector_drop_t                     drop_o,
    output frame_alloc_t                     alloc_o,
    output logic                             acquire_o,

    // miss entries
    output miss_lookup_t                      lookup_o,
    input  logic                              merge_found_i,
    input  logic         [MaxMissIdWidth-1:0] merge_index_i,
    input  logic         [      Cfg.Ways-1:0] locked_ways_i,
    output logic                              mark_line_valid_o,
    output logic         [ LineAddrWidth-1:0] mark_line_o,
    output logic                              mark_all_o,
    output logic                              miss_alloc_valid_o,
    output miss_alloc_t                       miss_alloc_o,
    input  logic         [MaxMissIdWidth-1:0] miss_alloc_index_i,
    output logic                              miss_merge_valid_o,
    output logic         [MaxMissIdWidth-1:0] miss_merge_index_o,
    output logic         [   ReqTagWidth-1:0] miss_merge_tag_o,

    // banks
    output logic                             bank_read_valid_o,
    output bank_addr_t                       bank_read_o,
    input  logic            [SectorBits-1:0] bank_read_data_i,
    output bank_write_t                      bank_write_o,
    output victim_readout_t                  victim_o,

    // slice requests
    output logic                  push_valid_o[Cfg.SlicePorts],
    output req_t                  push_o,
    input  logic [EpochWidth-1:0] epoch_i     [Cfg.SlicePorts],

    // store table and p3 responses
    output logic                               store_alloc_valid_o,
    output store_entry_t                       store_alloc_o,
    input  logic         [MaxStoreIdWidth-1:0] store_alloc_index_i,
    output logic                               p3_rsp_valid_o,
    output l1_rsp_t                            p3_rsp_o,
    input  logic         [      SmIdWidth-1:0] sm_id_i
);

  localparam int unsigned SetWidth = l1_set_width(Cfg);
  localparam int unsigned WayWidth = l1_way_width(Cfg);
  localparam int unsigned TagWidth = l1_tag_width(Cfg);
  localparam int unsigned BurstWidth = $clog2(Cfg.InvBurst + 1);

  typedef logic [Cfg.Ways-1:0][TagWidth-1:0] tag_word_t;

  localparam int unsigned WordWidth = $bits(tag_word_t);

  // hinted sectors of a victim frame, carried from p1 to p2
  typedef struct packed {
    logic [LineAddrWidth-1:0]               line;
    logic [SliceIdWidth-1:0]                slice;
    logic [Sectors-1:0]                     sectors;
    logic [Sectors-1:0][HintEpochWidth-1:0] epochs;
  } victim_hints_t;

  function automatic l1_rsp_kind_e response_kind(l1_kind_e kind);
    case (kind)
      L1Load:   return L1RspLoad;
      L1Store:  return L1RspStore;
      L1Atomic: return L1RspAtomic;
      default:  return L1RspFence;
    endcase
  endfunction

  function automatic logic is_fence(l1_kind_e kind);
    return kind inside {L1Acquire, L1Release, L1AcqRel};
  endfunction

  // p0
  logic          [Cfg.SlicePorts-1:0] inv_request;
  logic          [Cfg.SlicePorts-1:0] inv_grant;
  logic          [PortIndexWidth-1:0] inv_grant_index;
  logic                               inv_any;
  logic                               take_inv;
  logic                               take_op;
  logic                               p0_valid;
  logic          [ LineAddrWidth-1:0] p0_line;
  logic          [    BurstWidth-1:0] burst_q;

  // tag ram
  logic          [     WordWidth-1:0] ram_rdata;
  logic                               ram_we;
  logic          [      Cfg.Ways-1:0] ram_lane_we;
  logic          [     WordWidth-1:0] ram_wdata;

  // p1
  logic                               p1_valid_q;
  logic                               p1_inv_q;
  logic          [PortIndexWidth-1:0] p1_port_q;
  l1_op_t                             p1_op_q;
  logic          [ LineAddrWidth-1:0] p1_line_q;
  logic          [      SetWidth-1:0] p1_set;
  logic          [      TagWidth-1:0] p1_tag;
  logic          [SectorIdxWidth-1:0] p1_sector;
  tag_word_t                          p1_word;
  logic          [      Cfg.Ways-1:0] p1_match;
  logic          [      Cfg.Ways-1:0] p1_valid_ways;
  logic                               p1_line_hit;
  logic          [      WayWidth-1:0] p1_hit_way;
  sector_state_e                      p1_sector_state;
  logic                               p1_sm;
  logic                               p1_good;
  logic                               p1_inv;
  logic                               p1_load;
  logic                               p1_store;
  logic                               p1_atomic;
  logic                               p1_fence;
  logic                               p1_acquire;
  logic                               p1_system;
  logic                               p1_load_hit;
  logic                               p1_load_merge;
  logic                               p1_load_alloc;
  logic                               p1_install;
  logic                               p1_take_frame;
  logic          [      WayWidth-1:0] p1_alloc_way;
  logic                               p1_store_update;
  logic                               p1_sector_drop;
  logic          [      Cfg.Ways-1:0] p1_locked;
  logic                               p1_victim_found;
  logic          [      WayWidth-1:0] p1_victim_way;
  frame_state_t                       p1_victim_frame;
  victim_hints_t                      p1_victim;
  logic                               p1_touch;
  logic          [      WayWidth-1:0] p1_touch_way;

  // p2
  logic                               p2_valid_q;
  logic                               p2_inv_q;
  logic          [PortIndexWidth-1:0] p2_port_q;
  l1_op_t                             p2_op_q;
  logic          [ LineAddrWidth-1:0] p2_line_q;
  logic          [      WayWidth-1:0] p2_hit_way_q;
  logic                               p2_bad;
  logic                               p2_fence_q;
  logic                               p2_load_hit_q;
  logic                               p2_load_merge_q;
  logic          [MaxMissIdWidth-1:0] p2_merge_index_q;
  logic                               p2_load_alloc_q;
  logic                               p2_install_q;
  logic                               p2_take_frame_q;
  logic          [      WayWidth-1:0] p2_alloc_way_q;
  logic                               p2_store_update_q;
  logic                               p2_write_q;
  victim_hints_t                      p2_victim_q;
  logic          [      SetWidth-1:0] p2_set;
  logic          [      TagWidth-1:0] p2_tag;
  logic          [SectorIdxWidth-1:0] p2_sector;
  logic                               p2_push;
  logic          [    EpochWidth-1:0] p2_epoch;
  logic          [    EpochWidth-1:0] p2_epoch_before;
  logic          [       Sectors-1:0] p2_victim_kept;

  // p3
  logic                               p3_valid_q;
  logic                               p3_inv_q;
  logic          [PortIndexWidth-1:0] p3_port_q;
  l1_kind_e                           p3_kind_q;
  logic          [   ReqTagWidth-1:0] p3_tag_q;
  logic                               p3_bad_q;
  logic                               p3_fence_q;
  logic                               p3_load_hit_q;
  logic                               p3_store_update_q;
  bank_addr_t                         p3_bank_q;
  logic          [   SectorBytes-1:0] p3_mask_q;
  logic          [    SectorBits-1:0] p3_data_q;
  logic                               p3_tag_we_q;
  logic          [      SetWidth-1:0] p3_set_q;
  logic          [      WayWidth-1:0] p3_way_q;
  logic          [      TagWidth-1:0] p3_line_tag_q;

  // p0 source select
  for (genvar port = 0; port < Cfg.SlicePorts; port++) begin : gen_inv_request
    assign inv_request[port] = inv_valid_i[port];
    assign inv_take_o[port]  = take_inv && inv_grant[port];
  end

  assign inv_any   = |inv_request;
  assign take_op   = op_valid_i && (!inv_any || 32'(burst_q) >= Cfg.InvBurst);
  assign take_inv  = inv_any && !take_op;
  assign p0_valid  = take_inv || take_op;
  assign op_take_o = take_op;

  bxw_rr_arb #(
      .Requesters(Cfg.SlicePorts)
  ) u_inv_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (inv_request),
      .grant_o      (inv_grant),
      .grant_index_o(inv_grant_index),
      .advance_i    (take_inv)
  );

  // invalidations taken in a row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= '0;
    end else if (!take_inv) begin
      burst_q <= '0;
    end else if (32'(burst_q) < Cfg.InvBurst) begin
      burst_q <= burst_q + 1'b1;
    end
  end

  assign p0_line = take_inv ? inv_i[inv_grant_index].line : op_i.addr[AddrWidth-1:LineOffsetWidth];

  // tag ram, one lane per way
  bxw_ram_1r1w #(
      .Depth(Cfg.Sets),
      .Width(WordWidth),
      .Lanes(Cfg.Ways)
  ) u_tag_ram (
      .clk_i    (clk_i),
      .re_i     (p0_valid),
      .raddr_i  (p0_line[SetWidth-1:0]),
      .rdata_o  (ram_rdata),
      .we_i     (ram_we),
      .lane_we_i(ram_lane_we),
      .waddr_i  (p2_set),
      .wdata_i  (ram_wdata)
  );

  // stage p1 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_inv_q   <= 1'b0;
      p1_line_q  <= '0;
    end else begin
      p1_valid_q <= p0_valid;
      p1_inv_q   <= take_inv;
      if (p0_valid) begin
        p1_line_q <= p0_line;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p0_valid) begin
      p1_port_q <= inv_grant_index;
      p1_op_q   <= op_i;
    end
  end

  assign p1_set = p1_line_q[SetWidth-1:0];
  assign p1_tag = TagWidth'(p1_line_q >> SetWidth);
  assign p1_sector = p1_op_q.addr[LineOffsetWidth-1:ByteIdxWidth];

  // p1 tag word, with the writes of p3 and then p2 forwarded
  always_comb begin
    p1_word = tag_word_t'(ram_rdata);
    if (p3_tag_we_q && p3_set_q == p1_set) begin
      p1_word[p3_way_q] = p3_line_tag_q;
    end
    if (p2_take_frame_q && p2_set == p1_set) begin
      p1_word[p2_alloc_way_q] = p2_tag;
    end
  end

  // p1 compare
  assign state_set_o = MaxL1SetWidth'(p1_set);

  always_comb begin
    p1_hit_way = '0;
    for (int way = 0; way < Cfg.Ways; way++) begin
      p1_valid_ways[way] = state_i[way].valid;
      p1_match[way] = state_i[way].valid && p1_word[way] == p1_tag;
      if (p1_match[way]) begin
        p1_hit_way = p1_hit_way | WayWidth'(way);
      end
    end
  end

  assign p1_line_hit = |p1_match;
  assign p1_sector_state = p1_line_hit ? state_i[p1_hit_way].sectors[p1_sector].state :
                                         SectorInvalid;

  // p1 decision
  assign p1_sm = p1_valid_q && !p1_inv_q;
  assign p1_good = p1_sm && !p1_op_q.bad;
  assign p1_inv = p1_valid_q && p1_inv_q;
  assign p1_load = p1_good && p1_op_q.kind == L1Load;
  assign p1_store = p1_good && p1_op_q.kind == L1Store;
  assign p1_atomic = p1_good && p1_op_q.kind == L1Atomic;
  assign p1_fence = p1_sm && is_fence(p1_op_q.kind);
  assign p1_acquire = p1_good && p1_op_q.kind inside {L1Acquire, L1AcqRel} &&
                      p1_op_q.scope inside {ScopeGpu, ScopeSystem};
  assign p1_system = p1_op_q.scope == ScopeSystem;

  always_comb begin
    p1_load_hit = 1'b0;
    if (p1_load && !p1_system) begin
      if (p1_op_q.scope == ScopeCta) begin
        p1_load_hit = p1_sector_state != SectorInvalid;
      end else begin
        p1_load_hit = p1_sector_state == SectorTracked;
      end
    end
  end

  // system-scope loads never merge and never install
  assign p1_load_merge = p1_load && !p1_system && !p1_load_hit && merge_found_i;
  assign p1_load_alloc = p1_load && !p1_load_hit && !p1_load_merge;
  assign p1_take_frame = p1_load_alloc && !p1_system && !p1_line_hit && p1_victim_found;
  assign p1_install = p1_load_alloc && !p1_system && (p1_line_hit || p1_victim_found);
  assign p1_alloc_way = p1_line_hit ? p1_hit_way : p1_victim_way;

  assign p1_store_update = p1_store && p1_sector_state == SectorTracked;
  assign p1_sector_drop = (p1_store && p1_sector_state inside {SectorUntracked, SectorHinted}) ||
                          (p1_atomic && p1_sector_state != SectorInvalid);

  // p1 victim choice, the frame taken at p2 is kept out
  always_comb begin
    p1_locked = locked_ways_i;
    if (p2_take_frame_q && p2_set == p1_set) begin
      p1_locked[p2_alloc_way_q] = 1'b1;
    end
  end

  assign p1_touch = p1_load_hit || p1_store_update || p1_install;
  assign p1_touch_way = p1_load_hit || p1_store_update ? p1_hit_way : p1_alloc_way;

  bxw_l1_pipe_plru #(
      .Cfg(Cfg)
  ) u_plru (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .set_i      (p1_set),
      .valid_i    (p1_valid_ways),
      .locked_i   (p1_locked),
      .found_o    (p1_victim_found),
      .way_o      (p1_victim_way),
      .touch_i    (p1_touch),
      .touch_way_i(p1_touch_way)
  );

  // hinted sectors of the victim
  assign p1_victim_frame = state_i[p1_victim_way];

  always_comb begin
    p1_victim.line  = (LineAddrWidth'(p1_word[p1_victim_way]) << SetWidth) | LineAddrWidth'(p1_set);
    p1_victim.slice = p1_victim_frame.slice;
    for (int sector = 0; sector < Sectors; sector++) begin
      p1_victim.sectors[sector] = p1_victim_frame.valid &&
                                  p1_victim_frame.sectors[sector].state == SectorHinted;
      p1_victim.epochs[sector] = p1_victim_frame.sectors[sector].epoch;
    end
  end

  // p1 state commands and marks
  always_comb begin
    drop_o = '0;
    drop_o.valid = (p1_inv && p1_line_hit) || p1_sector_drop;
    drop_o.set = MaxL1SetWidth'(p1_set);
    drop_o.way = MaxL1WayWidth'(p1_hit_way);
    drop_o.sectors = p1_inv ? '1 : Sectors'(1) << p1_sector;
  end

  always_comb begin
    alloc_o = '0;
    alloc_o.valid = p1_take_frame;
    alloc_o.set = MaxL1SetWidth'(p1_set);
    alloc_o.way = MaxL1WayWidth'(p1_victim_way);
    alloc_o.slice = p1_op_q.slice;
  end

  assign acquire_o = p1_acquire;
  assign mark_all_o = p1_acquire;
  assign mark_line_valid_o = p1_inv || p1_store || p1_atomic;
  assign mark_line_o = p1_line_q;

  always_comb begin
    lookup_o = '0;
    lookup_o.line = p1_line_q;
    lookup_o.sector = p1_sector;
    lookup_o.set = MaxL1SetWidth'(p1_set);
  end

  // p1 reservations not used
  always_comb begin
    return_o = '0;
    return_o.miss = p1_load && !p1_load_alloc;
    return_o.port = p1_load && !p1_load_alloc;
    return_o.rsp = (p1_load && !p1_load_hit) || p1_store || p1_atomic;
    return_o.slice = p1_op_q.slice;
  end

  // stage p2 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p2_inv_q <= 1'b0;
      p2_fence_q <= 1'b0;
      p2_load_hit_q <= 1'b0;
      p2_load_merge_q <= 1'b0;
      p2_load_alloc_q <= 1'b0;
      p2_install_q <= 1'b0;
      p2_take_frame_q <= 1'b0;
      p2_store_update_q <= 1'b0;
      p2_write_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
      p2_inv_q <= p1_inv;
      p2_fence_q <= p1_fence;
      p2_load_hit_q <= p1_load_hit;
      p2_load_merge_q <= p1_load_merge;
      p2_load_alloc_q <= p1_load_alloc;
      p2_install_q <= p1_install;
      p2_take_frame_q <= p1_take_frame;
      p2_store_update_q <= p1_store_update;
      p2_write_q <= p1_store || p1_atomic;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_port_q <= p1_port_q;
      p2_op_q <= p1_op_q;
      p2_line_q <= p1_line_q;
      p2_hit_way_q <= p1_hit_way;
      p2_merge_index_q <= merge_index_i;
      p2_alloc_way_q <= p1_alloc_way;
      p2_victim_q <= p1_victim;
    end
  end

  assign p2_bad = p2_valid_q && !p2_inv_q && p2_op_q.bad;
  assign p2_set = p2_line_q[SetWidth-1:0];
  assign p2_tag = TagWidth'(p2_line_q >> SetWidth);
  assign p2_sector = p2_op_q.addr[LineOffsetWidth-1:ByteIdxWidth];

  // p2 bank read
  assign bank_read_valid_o = p2_load_hit_q || p2_store_update_q;

  always_comb begin
    bank_read_o = '0;
    bank_read_o.set = MaxL1SetWidth'(p2_set);
    bank_read_o.way = MaxL1WayWidth'(p2_hit_way_q);
    bank_read_o.sector = p2_sector;
  end

  // The full epoch of a hint is rebuilt from the current epoch of its port. A hint that
  // matches neither the current epoch nor the one before was passed by an advance after
  // p1 read it, so its sector is dropped rather than sent with a newer epoch.
  assign p2_epoch = epoch_i[PortIndexWidth'(p2_victim_q.slice)];
  assign p2_epoch_before = p2_epoch - 1'b1;

  always_comb begin
    victim_o = '0;
    victim_o.set = MaxL1SetWidth'(p2_set);
    victim_o.way = MaxL1WayWidth'(p2_alloc_way_q);
    victim_o.line = p2_victim_q.line;
    victim_o.slice = p2_victim_q.slice;
    for (int sector = 0; sector < Sectors; sector++) begin
      p2_victim_kept[sector] = 1'b0;
      if (p2_victim_q.sectors[sector]) begin
        if (p2_victim_q.epochs[sector] == p2_epoch[HintEpochWidth-1:0]) begin
          p2_victim_kept[sector]  = 1'b1;
          victim_o.epochs[sector] = p2_epoch;
        end else if (p2_victim_q.epochs[sector] == p2_epoch_before[HintEpochWidth-1:0]) begin
          p2_victim_kept[sector]  = 1'b1;
          victim_o.epochs[sector] = p2_epoch_before;
        end
      end
    end
    victim_o.sectors = p2_victim_kept;
    victim_o.valid   = p2_take_frame_q && p2_victim_kept != '0;
  end

  // p2 miss entry
  assign miss_alloc_valid_o = p2_load_alloc_q;

  always_comb begin
    miss_alloc_o = '0;
    miss_alloc_o.line = p2_line_q;
    miss_alloc_o.sector = p2_sector;
    miss_alloc_o.set = MaxL1SetWidth'(p2_set);
    miss_alloc_o.way = MaxL1WayWidth'(p2_alloc_way_q);
    miss_alloc_o.install = p2_install_q;
    miss_alloc_o.marked = 1'b0;
    miss_alloc_o.slice = p2_op_q.slice;
    miss_alloc_o.tag = p2_op_q.tag;
  end

  assign miss_merge_valid_o = p2_load_merge_q;
  assign miss_merge_index_o = p2_merge_index_q;
  assign miss_merge_tag_o = p2_op_q.tag;

  // p2 slice request
  assign p2_push = p2_load_alloc_q || p2_write_q;

  for (genvar port = 0; port < Cfg.SlicePorts; port++) begin : gen_push
    assign push_valid_o[port] = p2_push && p2_op_q.slice == SliceIdWidth'(port);
  end

  always_comb begin
    push_o = '0;
    push_o.scope = p2_op_q.scope;
    push_o.sm = sm_id_i;
    push_o.addr = p2_op_q.addr;
    push_o.amo_op = p2_op_q.amo_op;
    push_o.amo_size = p2_op_q.amo_size;
    case (p2_op_q.kind)
      L1Store: begin
        push_o.kind = ReqWrite;
        push_o.tag  = store_tag(Cfg, 32'(store_alloc_index_i));
        push_o.mask = p2_op_q.mask;
        push_o.data = p2_op_q.data;
      end
      L1Atomic: begin
        push_o.kind = ReqAtomic;
        push_o.tag  = store_tag(Cfg, 32'(store_alloc_index_i));
        push_o.data = p2_op_q.data;
      end
      default: begin
        push_o.kind = ReqRead;
        push_o.tag  = miss_tag(Cfg, 32'(miss_alloc_index_i));
      end
    endcase
  end

  // p2 store table
  assign store_alloc_valid_o = p2_write_q;

  always_comb begin
    store_alloc_o = '0;
    store_alloc_o.tag = p2_op_q.tag;
    store_alloc_o.atomic = p2_op_q.kind == L1Atomic;
    store_alloc_o.updated = p2_store_update_q;
    store_alloc_o.frame.set = MaxL1SetWidth'(p2_set);
    store_alloc_o.frame.way = MaxL1WayWidth'(p2_hit_way_q);
    store_alloc_o.frame.sector = p2_sector;
  end

  // p2 tag write
  assign ram_we = p2_take_frame_q;
  assign ram_wdata = WordWidth'({Cfg.Ways{p2_tag}});

  always_comb begin
    ram_lane_we = '0;
    ram_lane_we[p2_alloc_way_q] = 1'b1;
  end

  // stage p3 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
      p3_inv_q <= 1'b0;
      p3_bad_q <= 1'b0;
      p3_fence_q <= 1'b0;
      p3_load_hit_q <= 1'b0;
      p3_store_update_q <= 1'b0;
      p3_tag_we_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
      p3_inv_q <= p2_inv_q;
      p3_bad_q <= p2_bad;
      p3_fence_q <= p2_fence_q;
      p3_load_hit_q <= p2_load_hit_q;
      p3_store_update_q <= p2_store_update_q;
      p3_tag_we_q <= p2_take_frame_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_port_q <= p2_port_q;
      p3_kind_q <= p2_op_q.kind;
      p3_tag_q <= p2_op_q.tag;
      p3_bank_q <= bank_read_o;
      p3_mask_q <= p2_op_q.mask;
      p3_data_q <= p2_op_q.data;
      p3_set_q <= p2_set;
      p3_way_q <= p2_alloc_way_q;
      p3_line_tag_q <= p2_tag;
    end
  end

  // p3 store merge
  always_comb begin
    bank_write_o = '0;
    bank_write_o.valid = p3_store_update_q;
    bank_write_o.addr = p3_bank_q;
    bank_write_o.mask = p3_mask_q;
    bank_write_o.data = p3_data_q;
  end

  // p3 response
  assign p3_rsp_valid_o = p3_load_hit_q || p3_fence_q || p3_bad_q;
  assign fence_done_o   = p3_fence_q && !p3_bad_q;

  always_comb begin
    p3_rsp_o = '0;
    p3_rsp_o.kind = response_kind(p3_kind_q);
    p3_rsp_o.status = p3_bad_q ? StatusBadRequest : StatusOk;
    p3_rsp_o.tag = p3_tag_q;
    p3_rsp_o.data = p3_load_hit_q ? bank_read_data_i : '0;
  end

  // p3 invalidation acknowledge
  for (genvar port = 0; port < Cfg.SlicePorts; port++) begin : gen_inv_done
    assign inv_done_o[port] = p3_inv_q && p3_port_q == PortIndexWidth'(port);
  end

`ifndef SYNTHESIS
  logic [Cfg.SlicePorts-1:0] inv_take_bits;
  logic [Cfg.SlicePorts-1:0] inv_done_bits;
  logic [Cfg.SlicePorts-1:0] push_bits;

  for (genvar port = 0; port < Cfg.SlicePorts; port++) begin : gen_bits
    assign inv_take_bits[port] = inv_take_o[port];
    assign inv_done_bits[port] = inv_done_o[port];
    assign push_bits[port] = push_valid_o[port];
  end

  // one source per p0 slot
  one_source_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({op_take_o, inv_take_bits}))
  else $error("bxw_l1_pipe: two sources taken in one slot");

  take_only_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!op_take_o || op_valid_i) && (inv_take_bits & ~inv_request) == '0)
  else $error("bxw_l1_pipe: source taken without valid");

  sm_slot_after_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_i && 32'(burst_q) >= Cfg.InvBurst |-> op_take_o)
  else $error("bxw_l1_pipe: sm operation passed over after a full burst");

  burst_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(burst_q) <= Cfg.InvBurst)
  else $error("bxw_l1_pipe: invalidation burst count out of range");

  // intake holds an operation that was not taken
  op_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i && !op_take_o |=> $stable(
      op_i
  ))
  else $error("bxw_l1_pipe: sm operation changed before it was taken");

  // every invalidation taken is acknowledged exactly once, three cycles later
  inv_done_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inv_take_bits != '0 |-> ##3 inv_done_bits == $past(
      inv_take_bits, 3
  ))
  else $error("bxw_l1_pipe: invalidation taken but not acknowledged at p3");

  inv_done_only_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_done_bits != '0 |-> $past(
      inv_take_bits, 3
  ) == inv_done_bits)
  else $error("bxw_l1_pipe: acknowledge without an invalidation");

  // the forwarded tag word never holds a line twice
  tags_unique_in_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p1_valid_q |-> $onehot0(p1_match))
  else $error("bxw_l1_pipe: line found in two ways of a set");

  // decisions
  load_outcome_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p1_load |-> $onehot(
      {p1_load_hit, p1_load_merge, p1_load_alloc}
  ))
  else $error("bxw_l1_pipe: load with no single outcome");

  frame_taken_only_when_absent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p1_take_frame |-> !p1_line_hit && !p1_locked[p1_victim_way])
  else $error("bxw_l1_pipe: frame taken for a present line or a locked way");

  system_load_never_installs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    miss_alloc_valid_o && p2_op_q.scope == ScopeSystem |-> !miss_alloc_o.install)
  else $error("bxw_l1_pipe: system-scope load allocated to install");

  store_updates_tracked_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p1_store_update |-> p1_line_hit && state_i[p1_hit_way].sectors[p1_sector].state == SectorTracked)
  else $error("bxw_l1_pipe: store update of a copy that is not tracked");

  // p2 commands
  push_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      push_bits
  ) && (p2_push == (push_bits != '0)))
  else $error("bxw_l1_pipe: push to no port or to two ports");

  victim_only_with_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    victim_o.valid |-> miss_alloc_valid_o && miss_alloc_o.install)
  else $error("bxw_l1_pipe: victim read-out without a frame allocation");

  one_p3_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p3_rsp_valid_o |-> p3_valid_q && !p3_inv_q &&
      $onehot(
      {p3_load_hit_q, p3_fence_q && !p3_bad_q, p3_bad_q}
  ))
  else $error("bxw_l1_pipe: p3 response from two causes");

  bank_read_write_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(bank_read_valid_o && bank_write_o.valid && bank_read_o.sector == bank_write_o.addr.sector))
  else $error("bxw_l1_pipe: bank read at p2 meets a store write at p3");
`endif

endmodule
