package bxw_pkg;

  // the package exports constants and helpers that not every build or unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  // build configuration
  typedef struct packed {
    int unsigned NumSm;
    int unsigned Ways;
    int unsigned Sets;
    int unsigned Mshrs;
    int unsigned Targets;
    int unsigned WbLines;
    int unsigned Trackers;
    int unsigned PoolEntries;
    int unsigned Jobs;
    int unsigned EvictJobs;
    int unsigned IssueCredits;
    int unsigned ReadHolds;
    int unsigned HeldResps;
    int unsigned LinkCredits;
    int unsigned ReplayDepth;
    int unsigned SmQueueDepth;
    int unsigned RspQueueDepth;
    int unsigned AxiDataWidth;
    int unsigned EpochCycles;
    int unsigned MonitorEntries;
    int unsigned MonitorWays;
    int unsigned FilterBits;
  } cfg_t;

  localparam cfg_t CfgLarge = '{
      NumSm: 32,
      Ways: 16,
      Sets: 512,
      Mshrs: 128,
      Targets: 8,
      WbLines: 16,
      Trackers: 128,
      PoolEntries: 32,
      Jobs: 32,
      EvictJobs: 8,
      IssueCredits: 24,
      ReadHolds: 16,
      HeldResps: 40,
      LinkCredits: 8,
      ReplayDepth: 8,
      SmQueueDepth: 2,
      RspQueueDepth: 4,
      AxiDataWidth: 256,
      EpochCycles: 4096,
      MonitorEntries: 256,
      MonitorWays: 4,
      FilterBits: 1024
  };

  localparam cfg_t CfgSmall = '{
      NumSm: 8,
      Ways: 8,
      Sets: 256,
      Mshrs: 64,
      Targets: 8,
      WbLines: 16,
      Trackers: 64,
      PoolEntries: 16,
      Jobs: 16,
      EvictJobs: 4,
      IssueCredits: 12,
      ReadHolds: 16,
      HeldResps: 28,
      LinkCredits: 8,
      ReplayDepth: 8,
      SmQueueDepth: 2,
      RspQueueDepth: 4,
      AxiDataWidth: 128,
      EpochCycles: 4096,
      MonitorEntries: 256,
      MonitorWays: 4,
      FilterBits: 1024
  };

  // Requests of one sm between its port queue and their last pass through T3. Every one of them
  // may end up waiting in the hold queue, so the hold queue has this many entries per sm.
  localparam int unsigned SmLiveOps = 4;

  function automatic int unsigned hold_entries(cfg_t cfg);
    return cfg.NumSm * SmLiveOps;
  endfunction

  // the shared replay queue, then the hold queue
  function automatic int unsigned replay_entries(cfg_t cfg);
    return cfg.ReplayDepth + hold_entries(cfg);
  endfunction

  // build chosen by the file list
`ifdef BXW_SMALL
  localparam cfg_t CfgDefault = CfgSmall;
`else
  localparam cfg_t CfgDefault = CfgLarge;
`endif

  // fixed geometry, identical in both builds
  localparam int unsigned AddrWidth = 48;
  localparam int unsigned LineBytes = 128;
  localparam int unsigned SectorBytes = 32;
  localparam int unsigned Sectors = LineBytes / SectorBytes;
  localparam int unsigned SectorBits = SectorBytes * 8;
  localparam int unsigned SectorIdxWidth = $clog2(Sectors);
  localparam int unsigned ByteIdxWidth = $clog2(SectorBytes);
  localparam int unsigned LineOffsetWidth = $clog2(LineBytes);
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned RegionBytes = 4096;
  localparam int unsigned RegionAddrWidth = AddrWidth - $clog2(RegionBytes);

  // struct field widths sized for the large build
  localparam int unsigned MaxSm = 32;
  localparam int unsigned SmIdWidth = $clog2(MaxSm);
  localparam int unsigned ReqTagWidth = 8;
  localparam int unsigned JobIdWidth = 5;
  localparam int unsigned EpochWidth = 48;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned AmoOperandWidth = 64;
  localparam int unsigned MaxMshrIdWidth = 7;
  localparam int unsigned MaxWayIdWidth = 4;
  localparam int unsigned MaxSetIdWidth = 9;
  localparam int unsigned MaxFrameWidth = MaxSetIdWidth + MaxWayIdWidth;
  localparam int unsigned MaxPoolIdWidth = 5;
  localparam int unsigned MaxWbIdWidth = 4;
  localparam int unsigned MaxTrackerIdWidth = 7;
  localparam int unsigned MaxHeldIdWidth = 6;
  localparam int unsigned MaxLineTagWidth = LineAddrWidth - 8;

  // derived widths of one build
  function automatic int unsigned set_width(cfg_t cfg);
    return $clog2(cfg.Sets);
  endfunction

  function automatic int unsigned way_width(cfg_t cfg);
    return $clog2(cfg.Ways);
  endfunction

  function automatic int unsigned line_tag_width(cfg_t cfg);
    return LineAddrWidth - $clog2(cfg.Sets);
  endfunction

  function automatic int unsigned pool_count_width(cfg_t cfg);
    return $clog2(cfg.PoolEntries + 1);
  endfunction

  function automatic int unsigned mshr_id_width(cfg_t cfg);
    return $clog2(cfg.Mshrs);
  endfunction

  function automatic int unsigned beats_per_line(cfg_t cfg);
    return (LineBytes * 8) / cfg.AxiDataWidth;
  endfunction

  function automatic int unsigned beats_per_sector(cfg_t cfg);
    return SectorBits / cfg.AxiDataWidth;
  endfunction

  // request channel
  typedef enum logic [1:0] {
    ReqRead       = 2'd0,
    ReqWrite      = 2'd1,
    ReqAtomic     = 2'd2,
    ReqVictimFill = 2'd3
  } req_kind_e;

  typedef enum logic [1:0] {
    ScopeCta    = 2'd0,
    ScopeGpu    = 2'd1,
    ScopeSystem = 2'd2,
    ScopeRsvd   = 2'd3
  } scope_e;

  typedef enum logic [3:0] {
    AmoAdd  = 4'd0,
    AmoMin  = 4'd1,
    AmoMax  = 4'd2,
    AmoMinU = 4'd3,
    AmoMaxU = 4'd4,
    AmoAnd  = 4'd5,
    AmoOr   = 4'd6,
    AmoXor  = 4'd7,
    AmoExch = 4'd8,
    AmoCas  = 4'd9,
    AmoFadd = 4'd10
  } amo_op_e;

  typedef enum logic {
    AmoSize32 = 1'b0,
    AmoSize64 = 1'b1
  } amo_size_e;

  typedef struct packed {
    req_kind_e              kind;
    scope_e                 scope;
    logic [SmIdWidth-1:0]   sm;
    logic [ReqTagWidth-1:0] tag;
    logic [AddrWidth-1:0]   addr;
    logic [SectorBytes-1:0] mask;
    logic [SectorBits-1:0]  data;
    amo_op_e                amo_op;
    amo_size_e              amo_size;
    logic [EpochWidth-1:0]  epoch;
  } req_t;

  // response channel
  typedef enum logic [1:0] {
    RspReadData  = 2'd0,
    RspWriteAck  = 2'd1,
    RspAtomic    = 2'd2,
    RspVictimAck = 2'd3
  } rsp_kind_e;

  typedef enum logic [1:0] {
    StatusOk         = 2'd0,
    StatusBusError   = 2'd1,
    StatusBadRequest = 2'd2,
    StatusRsvd       = 2'd3
  } status_e;

  typedef struct packed {
    rsp_kind_e              kind;
    status_e                status;
    logic [ReqTagWidth-1:0] tag;
    logic                   tracked;
    logic                   hint;
    logic [EpochWidth-1:0]  epoch;
    logic [SectorBits-1:0]  data;
  } rsp_t;

  // invalidation and acknowledge channels
  typedef struct packed {
    logic [LineAddrWidth-1:0] line;
    logic [JobIdWidth-1:0]    job;
  } inv_t;

  typedef struct packed {logic [JobIdWidth-1:0] job;} ack_t;

  // line state
  typedef enum logic {
    ModeInclusive = 1'b0,
    ModeExclusive = 1'b1
  } line_mode_e;

  typedef struct packed {
    logic [MaxLineTagWidth-1:0] tag;
    logic                       valid;
    logic                       busy;
    logic                       inv_pending;
    line_mode_e                 mode;
    logic [Sectors-1:0]         sector_valid;
    logic [Sectors-1:0]         sector_dirty;
    logic [MaxSm-1:0]           sharers;
    logic [1:0]                 rrpv;
  } way_state_t;

  // tag pipeline operation
  typedef enum logic [1:0] {
    SrcNew    = 2'd0,
    SrcReplay = 2'd1,
    SrcMshr   = 2'd2
  } op_src_e;

  typedef enum logic [1:0] {
    OpRequest  = 2'd0,
    OpFillDone = 2'd1,
    OpTarget   = 2'd2,
    OpJobDone  = 2'd3
  } op_type_e;

  // what a replayed op waits for
  typedef enum logic [3:0] {
    WaitMshr     = 4'd0,
    WaitReadHold = 4'd1,
    WaitEvictJob = 4'd2,
    WaitOrder    = 4'd3,
    WaitVictim   = 4'd4,
    WaitPool     = 4'd5,
    WaitSm       = 4'd6,
    WaitCredit   = 4'd7,
    WaitFill     = 4'd8
  } replay_wait_e;

  typedef struct packed {
    op_src_e                   src;
    op_type_e                  op_type;
    req_t                      req;
    logic [LineAddrWidth-1:0]  line;
    logic [MaxSetIdWidth-1:0]  set;
    logic [SeqWidth-1:0]       seq;
    logic                      fill_waited;
    logic                      fill_failed;
    logic                      fill_live;
    logic [MaxMshrIdWidth-1:0] mshr;
    logic                      last;
    logic                      error;
    logic [Sectors-1:0]        fill_sectors;
    logic [MaxSm-1:0]          read_sms;
    replay_wait_e              replay_wait;
  } op_t;

  // commands from the tag pipeline to the data banks
  typedef enum logic [2:0] {
    DataRead     = 3'd0,
    DataWrite    = 3'd1,
    DataRmw      = 3'd2,
    DataAtomic   = 3'd3,
    DataReadout  = 3'd4,
    DataRespond  = 3'd5,
    DataFillDone = 3'd6
  } data_cmd_e;

  // read targets served by a fill-done pass, packed into the data field
  typedef struct packed {
    logic                      valid;
    req_kind_e                 kind;
    logic                      tracked;
    logic [SmIdWidth-1:0]      sm;
    logic [ReqTagWidth-1:0]    tag;
    logic [SectorIdxWidth-1:0] sector;
    logic                      system;
    logic                      hint;
    logic [10:0]               spare;
  } fill_target_t;

  localparam int unsigned FillTargetWidth = $bits(fill_target_t);

  typedef struct packed {
    data_cmd_e                 cmd;
    logic [MaxFrameWidth-1:0]  frame;
    logic [SectorIdxWidth-1:0] sector;
    logic [ByteIdxWidth-1:0]   offset;
    logic [SectorBytes-1:0]    mask;
    logic [SectorBits-1:0]     data;
    amo_op_e                   amo_op;
    amo_size_e                 amo_size;
    logic [SmIdWidth-1:0]      sm;
    rsp_t                      rsp;
    logic [MaxWbIdWidth-1:0]   wb;
    logic [Sectors-1:0]        readout_sectors;
    logic                      hold;
    logic [MaxHeldIdWidth-1:0] held;
    logic                      through;
  } data_cmd_t;

  // miss status holding register records
  typedef struct packed {
    req_kind_e                 kind;
    scope_e                    scope;
    logic [SmIdWidth-1:0]      sm;
    logic [ReqTagWidth-1:0]    tag;
    logic [SectorIdxWidth-1:0] sector;
    logic [ByteIdxWidth-1:0]   offset;
    logic [SectorBytes-1:0]    mask;
    amo_op_e                   amo_op;
    amo_size_e                 amo_size;
    logic [MaxPoolIdWidth-1:0] pool;
  } target_t;

  typedef struct packed {
    logic [LineAddrWidth-1:0]     line;
    logic [MaxFrameWidth-1:0]     frame;
    logic                         new_frame;
    logic [Sectors-1:0]           fill_sectors;
    logic                         victim_dirty;
    logic [MaxWbIdWidth-1:0]      wb;
    logic [LineAddrWidth-1:0]     victim_line;
    logic [MaxTrackerIdWidth-1:0] tracker;
    target_t                      target;
    logic                         store_data;
    logic [SectorBits-1:0]        data;
    logic                         wait_victim;
    logic [JobIdWidth-1:0]        wait_victim_job;
    logic                         wait_own;
    logic [JobIdWidth-1:0]        wait_own_job;
    logic                         targetless;
    logic                         system_atomic;
  } mshr_alloc_t;

  typedef struct packed {
    logic [MaxMshrIdWidth-1:0] mshr;
    target_t                   target;
    logic                      store_data;
    logic [SectorBits-1:0]     data;
  } mshr_append_t;

  // read targets of a live entry, for stores that must not queue behind a tracked read
  typedef struct packed {
    logic                     valid;
    logic                     closed;
    logic                     full;
    logic                     read_any;
    logic                     read_many;
    logic [SmIdWidth-1:0]     read_sm;
    logic [LineAddrWidth-1:0] line;
  } mshr_status_t;

  // write-through of a system-scope store, and the acknowledge made at its b response
  typedef struct packed {
    logic [LineAddrWidth-1:0]     line;
    logic [SectorIdxWidth-1:0]    sector;
    logic [SectorBytes-1:0]       strobe;
    logic [MaxWbIdWidth-1:0]      wb;
    logic [MaxTrackerIdWidth-1:0] tracker;
    logic [SmIdWidth-1:0]         sm;
    logic [ReqTagWidth-1:0]       tag;
    logic                         hold;
    logic [MaxHeldIdWidth-1:0]    held;
  } through_t;

  // back-invalidation job commands from T3
  typedef struct packed {
    logic                      create;
    logic [JobIdWidth-1:0]     index;
    logic [LineAddrWidth-1:0]  line;
    logic [MaxSetIdWidth-1:0]  set;
    logic                      store;
    logic                      counted;
    logic [MaxSm-1:0]          sms;
    logic                      hold;
    logic                      hold_read;
    logic [MaxHeldIdWidth-1:0] held;
  } job_cmd_t;

  typedef struct packed {
    logic                     live;
    logic [LineAddrWidth-1:0] line;
  } job_status_t;

  // fill and write-back data paths
  typedef struct packed {
    logic [MaxFrameWidth-1:0]  frame;
    logic [SectorIdxWidth-1:0] sector;
    logic [1:0]                lanes;
    logic [SectorBits-1:0]     data;
  } fill_write_t;

  typedef struct packed {
    logic [MaxWbIdWidth-1:0]   wb;
    logic [SectorIdxWidth-1:0] sector;
    logic [SectorBits-1:0]     data;
  } wb_write_t;

  // events counted in the register file
  typedef struct packed {
    logic                 hit;
    logic                 miss;
    logic [SmIdWidth:0]   back_inv;
    logic                 victim_kept;
    logic                 victim_dropped;
    logic                 writeback;
    logic                 writeback_error;
    logic                 fill_error;
  } events_t;

  // order of two issue sequence numbers, which wrap
  function automatic logic seq_older(logic [SeqWidth-1:0] first, logic [SeqWidth-1:0] second);
    logic [SeqWidth-1:0] distance;
    distance = first - second;
    return distance[SeqWidth-1];
  endfunction

  // set hash
  function automatic logic [MaxSetIdWidth-1:0] set_hash(cfg_t cfg, logic [LineAddrWidth-1:0] line);
    logic [MaxSetIdWidth-1:0] folded;
    int unsigned bits;
    bits   = set_width(cfg);
    folded = '0;
    for (int unsigned bit_index = 0; bit_index < LineAddrWidth; bit_index++) begin
      folded[bit_index%bits] ^= line[bit_index];
    end
    return folded;
  endfunction

  function automatic logic [LineAddrWidth-1:0] line_tag(cfg_t cfg, logic [LineAddrWidth-1:0] line);
    return line >> set_width(cfg);
  endfunction

  // recovers the line address from the stored tag and the set index
  function automatic logic [LineAddrWidth-1:0] line_from_tag(
      cfg_t cfg, logic [LineAddrWidth-1:0] tag, logic [MaxSetIdWidth-1:0] set);
    logic [MaxSetIdWidth-1:0] folded;
    logic [LineAddrWidth-1:0] upper;
    int unsigned bits;
    bits   = set_width(cfg);
    upper  = tag << bits;
    folded = '0;
    for (int unsigned bit_index = bits; bit_index < LineAddrWidth; bit_index++) begin
      folded[bit_index%bits] ^= upper[bit_index];
    end
    folded = (set ^ folded) & MaxSetIdWidth'((1 << bits) - 1);
    return upper | LineAddrWidth'(folded);
  endfunction

  // The fill-done pass of a line ends the fill that its waiting operations met on their last
  // pass. A failed one answers the system-scope stores among them, and a later fill of the
  // line answers only the stores that meet it.
  function automatic op_t fill_end_mark(op_t op, logic fill_end, logic fill_error,
                                        logic [LineAddrWidth-1:0] line);
    if (fill_end && op.op_type == OpRequest && op.fill_live && op.line == line) begin
      if (fill_error && (op.req.kind == ReqWrite ||
                         (op.req.kind == ReqAtomic && op.req.scope != ScopeSystem))) begin
        op.fill_failed = 1'b1;
      end
      op.fill_live = 1'b0;
    end
    return op;
  endfunction

  // register map
  localparam int unsigned ApbAddrWidth = 12;
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegBuild = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] RegErrStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegErrAddrLo = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegErrAddrHi = 12'h01c;
  localparam logic [ApbAddrWidth-1:0] RegPolicy = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegThreshold = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegEpochLength = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegBudget = 12'h02c;
  localparam logic [ApbAddrWidth-1:0] RegWindow = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegLowMark = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegForcedBase = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegCounterBase = 12'h100;
  localparam int unsigned ForcedWindows = 4;
  localparam int unsigned ForcedWindowStride = 16;
  localparam int unsigned Counters = 6;
  localparam logic [31:0] IdValue = 32'h4258_4c32;

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
