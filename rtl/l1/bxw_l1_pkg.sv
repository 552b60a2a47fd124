package bxw_l1_pkg;

  import bxw_pkg::*;

  // the package exports constants and helpers that not every build or unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  // build configuration
  typedef struct packed {
    int unsigned Ways;
    int unsigned Sets;
    int unsigned SlicePorts;
    int unsigned MissEntries;
    int unsigned MergedLoads;
    int unsigned StoreEntries;
    int unsigned VictimEntries;
    int unsigned InvEntries;
    int unsigned PortQueueDepth;
    int unsigned RspSlots;
    int unsigned FillEntries;
    int unsigned InvBurst;
    int unsigned FillWaitLimit;
  } l1_cfg_t;

  localparam l1_cfg_t L1CfgLarge = '{
      Ways: 4,
      Sets: 128,
      SlicePorts: 4,
      MissEntries: 64,
      MergedLoads: 4,
      StoreEntries: 64,
      VictimEntries: 4,
      InvEntries: 8,
      PortQueueDepth: 4,
      RspSlots: 8,
      FillEntries: 4,
      InvBurst: 8,
      FillWaitLimit: 16
  };

  localparam l1_cfg_t L1CfgSmall = '{
      Ways: 4,
      Sets: 32,
      SlicePorts: 2,
      MissEntries: 32,
      MergedLoads: 4,
      StoreEntries: 32,
      VictimEntries: 4,
      InvEntries: 8,
      PortQueueDepth: 4,
      RspSlots: 8,
      FillEntries: 4,
      InvBurst: 8,
      FillWaitLimit: 16
  };

  // build chosen by the file list, together with the slice build
`ifdef BXW_SMALL
  localparam l1_cfg_t L1CfgDefault = L1CfgSmall;
`else
  localparam l1_cfg_t L1CfgDefault = L1CfgLarge;
`endif

  // field widths sized for the large build
  localparam int unsigned MaxSlicePorts = 4;
  localparam int unsigned SliceIdWidth = $clog2(MaxSlicePorts);
  localparam int unsigned MaxL1SetWidth = 7;
  localparam int unsigned MaxL1WayWidth = 2;
  localparam int unsigned MaxMissIdWidth = 6;
  localparam int unsigned MaxStoreIdWidth = 6;
  localparam int unsigned MaxVictimIdWidth = 2;
  localparam int unsigned HintEpochWidth = 2;

  function automatic int unsigned l1_set_width(l1_cfg_t cfg);
    return $clog2(cfg.Sets);
  endfunction

  function automatic int unsigned l1_way_width(l1_cfg_t cfg);
    return $clog2(cfg.Ways);
  endfunction

  function automatic int unsigned l1_tag_width(l1_cfg_t cfg);
    return LineAddrWidth - $clog2(cfg.Sets);
  endfunction

  function automatic int unsigned l1_frames(l1_cfg_t cfg);
    return cfg.Sets * cfg.Ways;
  endfunction

  // slice-side tags, one range per kind of outstanding request
  function automatic logic [ReqTagWidth-1:0] miss_tag(l1_cfg_t cfg, int unsigned index);
    return ReqTagWidth'(index);
  endfunction

  function automatic logic [ReqTagWidth-1:0] store_tag(l1_cfg_t cfg, int unsigned index);
    return ReqTagWidth'(cfg.MissEntries + index);
  endfunction

  function automatic logic [ReqTagWidth-1:0] victim_tag(l1_cfg_t cfg, int unsigned index);
    return ReqTagWidth'(cfg.MissEntries + cfg.StoreEntries + index);
  endfunction

  typedef enum logic [1:0] {
    TagMiss   = 2'd0,
    TagStore  = 2'd1,
    TagVictim = 2'd2,
    TagNone   = 2'd3
  } tag_class_e;

  function automatic tag_class_e tag_class(l1_cfg_t cfg, logic [ReqTagWidth-1:0] tag);
    if (32'(tag) < cfg.MissEntries) begin
      return TagMiss;
    end
    if (32'(tag) < cfg.MissEntries + cfg.StoreEntries) begin
      return TagStore;
    end
    if (32'(tag) < cfg.MissEntries + cfg.StoreEntries + cfg.VictimEntries) begin
      return TagVictim;
    end
    return TagNone;
  endfunction

  // line to slice port: xor of the two-bit groups of the line address, so
  // that neighbouring lines and strided streams spread over the slices
  function automatic logic [SliceIdWidth-1:0] slice_of(l1_cfg_t cfg,
                                                       logic [LineAddrWidth-1:0] line);
    logic [SliceIdWidth-1:0] fold;
    fold = '0;
    for (int unsigned bit_index = 0; bit_index + 1 < LineAddrWidth; bit_index += 2) begin
      fold ^= line[bit_index+:2];
    end
    fold ^= SliceIdWidth'(line[LineAddrWidth-1]);
    return fold & SliceIdWidth'(cfg.SlicePorts - 1);
  endfunction

  function automatic logic [MaxL1SetWidth-1:0] l1_set_of(l1_cfg_t cfg,
                                                         logic [LineAddrWidth-1:0] line);
    return MaxL1SetWidth'(line) & MaxL1SetWidth'(cfg.Sets - 1);
  endfunction

  // sm request channel
  typedef enum logic [2:0] {
    L1Load    = 3'd0,
    L1Store   = 3'd1,
    L1Atomic  = 3'd2,
    L1Acquire = 3'd3,
    L1Release = 3'd4,
    L1AcqRel  = 3'd5
  } l1_kind_e;

  typedef struct packed {
    l1_kind_e               kind;
    scope_e                 scope;
    logic [ReqTagWidth-1:0] tag;
    logic [AddrWidth-1:0]   addr;
    logic [SectorBytes-1:0] mask;
    logic [SectorBits-1:0]  data;
    amo_op_e                amo_op;
    amo_size_e              amo_size;
  } l1_req_t;

  // sm response channel
  typedef enum logic [1:0] {
    L1RspLoad   = 2'd0,
    L1RspStore  = 2'd1,
    L1RspAtomic = 2'd2,
    L1RspFence  = 2'd3
  } l1_rsp_kind_e;

  typedef struct packed {
    l1_rsp_kind_e           kind;
    status_e                status;
    logic [ReqTagWidth-1:0] tag;
    logic [SectorBits-1:0]  data;
  } l1_rsp_t;

  // sector state in flops
  typedef enum logic [1:0] {
    SectorInvalid   = 2'd0,
    SectorUntracked = 2'd1,
    SectorTracked   = 2'd2,
    SectorHinted    = 2'd3
  } sector_state_e;

  typedef struct packed {
    sector_state_e             state;
    logic [HintEpochWidth-1:0] epoch;
  } sector_t;

  typedef struct packed {
    logic                    valid;
    logic [SliceIdWidth-1:0] slice;
    sector_t [Sectors-1:0]   sectors;
  } frame_state_t;

  // sm operation from intake into the pipeline
  typedef struct packed {
    l1_kind_e                kind;
    scope_e                  scope;
    logic                    bad;
    logic [ReqTagWidth-1:0]  tag;
    logic [AddrWidth-1:0]    addr;
    logic [SectorBytes-1:0]  mask;
    logic [SectorBits-1:0]   data;
    amo_op_e                 amo_op;
    amo_size_e               amo_size;
    logic [SliceIdWidth-1:0] slice;
  } l1_op_t;

  // reservations handed back at p1
  typedef struct packed {
    logic                    miss;
    logic                    store;
    logic                    port;
    logic [SliceIdWidth-1:0] slice;
    logic                    rsp;
  } l1_return_t;

  // state updates from the pipeline at p1
  typedef struct packed {
    logic                     valid;
    logic [MaxL1SetWidth-1:0] set;
    logic [MaxL1WayWidth-1:0] way;
    logic [Sectors-1:0]       sectors;
  } sector_drop_t;

  typedef struct packed {
    logic                     valid;
    logic [MaxL1SetWidth-1:0] set;
    logic [MaxL1WayWidth-1:0] way;
    logic [SliceIdWidth-1:0]  slice;
  } frame_alloc_t;

  // fill install from the miss unit
  typedef struct packed {
    logic                      valid;
    logic [MaxL1SetWidth-1:0]  set;
    logic [MaxL1WayWidth-1:0]  way;
    logic [SectorIdxWidth-1:0] sector;
    sector_state_e             state;
    logic [HintEpochWidth-1:0] epoch;
  } install_t;

  // miss entry allocation and merge at p2
  typedef struct packed {
    logic [LineAddrWidth-1:0]  line;
    logic [SectorIdxWidth-1:0] sector;
    logic [MaxL1SetWidth-1:0]  set;
    logic [MaxL1WayWidth-1:0]  way;
    logic                      install;
    logic                      marked;
    logic [SliceIdWidth-1:0]   slice;
    logic [ReqTagWidth-1:0]    tag;
  } miss_alloc_t;

  // miss entry lookup at p1
  typedef struct packed {
    logic [LineAddrWidth-1:0]  line;
    logic [SectorIdxWidth-1:0] sector;
    logic [MaxL1SetWidth-1:0]  set;
  } miss_lookup_t;

  // bank commands
  typedef struct packed {
    logic [MaxL1SetWidth-1:0]  set;
    logic [MaxL1WayWidth-1:0]  way;
    logic [SectorIdxWidth-1:0] sector;
  } bank_addr_t;

  typedef struct packed {
    logic                   valid;
    bank_addr_t             addr;
    logic [SectorBytes-1:0] mask;
    logic [SectorBits-1:0]  data;
  } bank_write_t;

  // hinted sectors of an evicted frame, read out at p2
  typedef struct packed {
    logic                                   valid;
    logic [MaxL1SetWidth-1:0]               set;
    logic [MaxL1WayWidth-1:0]               way;
    logic [LineAddrWidth-1:0]               line;
    logic [SliceIdWidth-1:0]                slice;
    logic [Sectors-1:0]                     sectors;
    logic [Sectors-1:0][EpochWidth-1:0]     epochs;
  } victim_readout_t;

  // store and atomic table entry, written at p2
  typedef struct packed {
    logic [ReqTagWidth-1:0]    tag;
    logic                      atomic;
    logic                      updated;
    bank_addr_t                frame;
  } store_entry_t;

  // sm-side answers from the miss unit
  typedef struct packed {
    logic [ReqTagWidth-1:0] tag;
    status_e                status;
    logic [SectorBits-1:0]  data;
  } answer_t;

endpackage
