module bxw_mshr
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type req_t = bxw_pkg::req_t,
    parameter type rsp_t = bxw_pkg::rsp_t,
    localparam int unsigned MshrIdWidth = mshr_id_width(Cfg),
    localparam int unsigned PoolIdWidth = $clog2(Cfg.PoolEntries),
    localparam int unsigned WbIdWidth = $clog2(Cfg.WbLines),
    localparam int unsigned TrackerIdWidth = $clog2(Cfg.Trackers),
    localparam int unsigned AxiDataWidth = Cfg.AxiDataWidth,
    localparam int unsigned AxiStrbWidth = Cfg.AxiDataWidth / 8
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // line lookup at t2 and t3
    input  logic         [LineAddrWidth-1:0] cam_line_i,
    output logic                             cam_hit_o,
    output logic         [  MshrIdWidth-1:0] cam_index_o,
    output logic                             tracker_cam_hit_o,
    input  logic         [  MshrIdWidth-1:0] status_index_i,
    output mshr_status_t                     status_o,

    // free entries offered to t3
    output logic                      alloc_ok_o,
    output logic [   MshrIdWidth-1:0] alloc_index_o,
    output logic                      pool_ok_o,
    output logic [   PoolIdWidth-1:0] pool_index_o,
    output logic                      wb_ok_o,
    output logic [     WbIdWidth-1:0] wb_index_o,
    output logic                      tracker_ok_o,
    output logic [TrackerIdWidth-1:0] tracker_index_o,
    output logic                      system_ok_o,

    // commands from t3
    input logic                           alloc_valid_i,
    // new_frame has no field in op_t, so it is not passed on
    // verilator lint_off UNUSEDSIGNAL
    input mshr_alloc_t                    alloc_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           append_valid_i,
    input mshr_append_t                   append_i,
    input logic                           filldone_valid_i,
    input logic         [MshrIdWidth-1:0] filldone_index_i,
    input logic                           free_valid_i,
    input logic         [MshrIdWidth-1:0] free_index_i,
    input logic                           through_valid_i,
    input through_t                       through_i,

    // invalidation jobs
    input logic                  job_done_valid_i,
    input logic [JobIdWidth-1:0] job_done_index_i,
    input logic                  target_hold_ok_i,

    // operations into t1
    output logic inject_valid_o,
    output op_t inject_op_o,
    input logic inject_ready_i,
    output logic unblock_o,
    output logic [pool_count_width(Cfg)-1:0] pool_released_o,

    // fill writes into the data banks
    output logic        fill_valid_o,
    output fill_write_t fill_o,
    input  logic        fill_ready_i,

    // victim readout from the data banks
    input  logic                         wb_write_valid_i,
    input  wb_write_t                    wb_write_i,
    output logic                         wb_write_ready_o,
    input  logic                         readout_done_valid_i,
    input  logic      [MaxWbIdWidth-1:0] readout_done_wb_i,

    // drain of the data commands accepted before an allocation
    output logic drain_start_o,
    input  logic drain_done_i,
    input  logic cmd_busy_i,

    // axi read
    output logic                     ar_valid_o,
    input  logic                     ar_ready_i,
    output logic [   AxiIdWidth-1:0] ar_id_o,
    output logic [LineAddrWidth-1:0] ar_line_o,
    input  logic                     r_valid_i,
    output logic                     r_ready_o,
    input  logic [   AxiIdWidth-1:0] r_id_i,
    input  logic [ AxiDataWidth-1:0] r_data_i,
    input  logic [              1:0] r_resp_i,
    input  logic                     r_last_i,

    // axi write
    output logic                     aw_valid_o,
    input  logic                     aw_ready_i,
    output logic [   AxiIdWidth-1:0] aw_id_o,
    output logic [LineAddrWidth-1:0] aw_line_o,
    output logic                     w_valid_o,
    input  logic                     w_ready_i,
    output logic [ AxiDataWidth-1:0] w_data_o,
    output logic [ AxiStrbWidth-1:0] w_strb_o,
    output logic                     w_last_o,
    input  logic                     b_valid_i,
    input  logic [   AxiIdWidth-1:0] b_id_i,
    input  logic [              1:0] b_resp_i,

    // sector of a write-through
    output logic                      aw_sector_o,
    output logic [SectorIdxWidth-1:0] aw_sector_index_o,

    // axi5 atomics
    output logic                            amo_valid_o,
    input  logic                            amo_ready_i,
    output logic      [    MshrIdWidth-1:0] amo_id_o,
    output logic      [      AddrWidth-1:0] amo_addr_o,
    output amo_op_e                         amo_op_o,
    output amo_size_e                       amo_size_o,
    output logic      [AmoOperandWidth-1:0] amo_operand_o,
    output logic      [AmoOperandWidth-1:0] amo_compare_o,
    input  logic                            amo_done_valid_i,
    input  logic      [    MshrIdWidth-1:0] amo_done_id_i,
    input  logic      [AmoOperandWidth-1:0] amo_done_data_i,
    input  logic                            amo_done_error_i,

    // write-through acknowledges and atomic results
    output logic                      rsp_valid_o,
    input  logic                      rsp_ready_i,
    output logic [     SmIdWidth-1:0] rsp_sm_o,
    output rsp_t                      rsp_o,
    output logic                      held_valid_o,
    input  logic                      held_ready_i,
    output logic [MaxHeldIdWidth-1:0] held_index_o,
    output logic [     SmIdWidth-1:0] held_sm_o,
    output rsp_t                      held_rsp_o,

    output logic [LineAddrWidth-1:0] error_line_o,
    output events_t events_o
);

  localparam int unsigned Mshrs = Cfg.Mshrs;
  localparam int unsigned MshrCountWidth = $clog2(Cfg.Mshrs + 1);
  localparam int unsigned TargetIdWidth = $clog2(Cfg.Targets);
  localparam int unsigned TargetCountWidth = $clog2(Cfg.Targets + 1);
  localparam int unsigned Beats = beats_per_line(Cfg);
  localparam int unsigned BeatWidth = $clog2(Beats);
  localparam int unsigned BeatsPerSector = beats_per_sector(Cfg);
  localparam int unsigned SectorShift = $clog2(BeatsPerSector);
  localparam int unsigned ArDepth = 4;
  localparam int unsigned ArCountWidth = $clog2(ArDepth + 1);

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } beat_t;

  typedef struct packed {
    logic [MshrIdWidth-1:0]   index;
    logic [LineAddrWidth-1:0] line;
  } ar_entry_t;

  function automatic logic [MshrIdWidth-1:0] first_set(logic [Mshrs-1:0] vector);
    logic [MshrIdWidth-1:0] index;
    index = '0;
    for (int i = Mshrs - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = MshrIdWidth'(i);
      end
    end
    return index;
  endfunction

  // entry state
  logic      [           Mshrs-1:0] valid_q;
  logic      [           Mshrs-1:0] victim_ready_q;
  logic      [           Mshrs-1:0] issued_q;
  logic      [           Mshrs-1:0] checking_q;
  logic      [           Mshrs-1:0] closed_q;
  logic      [           Mshrs-1:0] error_q;
  logic      [           Mshrs-1:0] victim_wait_q;
  logic      [           Mshrs-1:0] drain_wait_q;
  logic      [           Mshrs-1:0] drain_cover_q;
  logic      [           Mshrs-1:0] own_wait_q;
  logic      [      JobIdWidth-1:0] victim_job_q       [      Mshrs];
  logic      [      JobIdWidth-1:0] own_job_q          [      Mshrs];
  logic      [       BeatWidth-1:0] beat_q             [      Mshrs];
  logic      [TargetCountWidth-1:0] count_q            [      Mshrs];
  logic      [           Mshrs-1:0] read_any_q;
  logic      [           Mshrs-1:0] read_many_q;
  logic      [       SmIdWidth-1:0] read_sm_q          [      Mshrs];
  logic      [   LineAddrWidth-1:0] line_q             [      Mshrs];
  logic      [   MaxFrameWidth-1:0] frame_q            [      Mshrs];
  logic      [         Sectors-1:0] fill_sectors_q     [      Mshrs];
  logic      [     MshrIdWidth-1:0] wb_owner_q         [Cfg.WbLines];

  // local index views
  logic                             alloc_offered;
  logic      [  MshrCountWidth-1:0] free_count;
  logic      [     MshrIdWidth-1:0] append_index;
  logic                             alloc_read;
  logic                             append_read;
  logic      [     MshrIdWidth-1:0] readout_owner;

  // line lookup
  logic      [           Mshrs-1:0] cam_match;

  // data command drain
  logic                             drain_active_q;
  logic                             drain_start;

  // job waits
  logic                             alloc_victim_wait;
  logic                             alloc_own_wait;

  // read issue
  logic      [           Mshrs-1:0] eligible;
  logic      [           Mshrs-1:0] eligible_upper;
  logic                             pick_valid;
  logic      [     MshrIdWidth-1:0] pick_index;
  logic      [     MshrIdWidth-1:0] last_pick_q;
  logic                             p1_valid_q;
  logic      [     MshrIdWidth-1:0] p1_index_q;
  logic      [   LineAddrWidth-1:0] p1_line;
  logic                             p2_valid_q;
  logic      [     MshrIdWidth-1:0] p2_index_q;
  logic      [   LineAddrWidth-1:0] p2_line_q;
  logic                             p2_blocked_q;
  logic                             p2_blocked;
  logic                             tracker_read_match;
  logic                             ar_push;
  ar_entry_t                        ar_push_entry;
  ar_entry_t                        ar_head;
  logic                             ar_pop;
  logic                             ar_full;
  logic                             ar_empty;
  logic                             ar_almost_full;
  logic      [    ArCountWidth-1:0] ar_count;
  logic      [    ArCountWidth-1:0] ar_credit_q;

  // read beats
  logic                             r_full;
  logic                             r_empty;
  logic                             r_almost_full;
  logic      [                 1:0] r_count;
  beat_t                            r_push_beat;
  beat_t                            r_head;
  logic      [     MshrIdWidth-1:0] beat_index;
  logic      [       BeatWidth-1:0] beat;
  logic      [  SectorIdxWidth-1:0] beat_sector;
  logic                             beat_skip;
  logic                             beat_drained;
  logic                             beat_take;
  logic                             beat_final;
  logic                             beat_error;
  logic                             close_valid;

  // fill stage
  logic                             stage_valid_q;
  logic                             stage_skip_q;
  logic                             stage_final_q;
  logic      [     MshrIdWidth-1:0] stage_index_q;
  logic      [   MaxFrameWidth-1:0] stage_frame_q;
  logic      [  SectorIdxWidth-1:0] stage_sector_q;
  logic      [                 1:0] stage_lanes_q;
  logic      [    AxiDataWidth-1:0] stage_data_q;
  logic      [                 1:0] beat_lanes;
  logic                             stage_drain;

  // target records
  logic                             write_valid;
  logic      [     MshrIdWidth-1:0] write_index;
  logic      [   TargetIdWidth-1:0] write_lane;
  logic                             write_store_data;
  logic                             pool_take;
  target_t                          write_target;
  logic      [      SectorBits-1:0] write_data;
  logic      [     MshrIdWidth-1:0] info_index;
  logic                             pool_freed;

  // write side
  logic                             wb_offered;
  logic                             wb_freed;
  logic                             wb_writeback;
  logic      [   LineAddrWidth-1:0] check_line;
  logic      [  TrackerIdWidth-1:0] check_tracker;
  logic                             check_blocked;
  logic                             issue_valid;
  logic      [  TrackerIdWidth-1:0] issue_tracker;
  logic                             tracker_offered;
  logic                             tracker_freed;
  logic                             tracker_error;
  logic                             victim_write;
  logic                             readout_owned;
  logic                             wb_write_ready;

  // system scope
  logic                             release_valid;
  logic      [     MshrIdWidth-1:0] release_index;
  logic                             system_free_valid;
  logic      [     MshrIdWidth-1:0] system_free_index;
  logic      [           Mshrs-1:0] atomic_q;
  logic      [           Mshrs-1:0] entry_ready;
  logic      [     Cfg.WbLines-1:0] wb_through_q;
  logic                             take_write;
  logic      [       WbIdWidth-1:0] take_wb;
  logic      [  TrackerIdWidth-1:0] take_tracker;
  logic      [   LineAddrWidth-1:0] take_line;
  logic      [   LineAddrWidth-1:0] atomic_line;
  logic                             atomic_line_match;
  logic                             through_b_valid;
  logic                             ack_release_valid;
  logic      [  TrackerIdWidth-1:0] ack_release_index;
  logic                             ack_release_ok;

  logic                             mshr_freed_q;
  logic                             fill_error_q;
  logic      [   LineAddrWidth-1:0] fill_error_line_q;
  logic      [   LineAddrWidth-1:0] tracker_error_line;
  logic                             running_q;

  assign append_index  = append_i.mshr[MshrIdWidth-1:0];
  assign alloc_read    = !alloc_i.targetless && alloc_i.target.kind == ReqRead;
  assign append_read   = append_i.target.kind == ReqRead;
  assign readout_owner = wb_owner_q[readout_done_wb_i[WbIdWidth-1:0]];
  assign victim_write  = alloc_valid_i && alloc_i.victim_dirty;
  assign readout_owned = readout_done_valid_i && !wb_through_q[readout_done_wb_i[WbIdWidth-1:0]];

  // an entry is freed by t3, or by the system unit once its atomic is answered
  assign release_valid = free_valid_i || system_free_valid;
  assign release_index = free_valid_i ? free_index_i : system_free_index;

  // mshr free list
  bxw_mshr_free_list #(
      .Cfg    (Cfg),
      .Entries(Mshrs)
  ) u_free (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .take_i         (alloc_valid_i),
      .release_i      (release_valid),
      .release_index_i(release_index),
      .ok_o           (alloc_ok_o),
      .index_o        (alloc_index_o),
      .offered_o      (alloc_offered),
      .count_o        (free_count)
  );


  // a job that dies in the allocation cycle was still live when t3 looked it up
  always_comb begin
    alloc_victim_wait = alloc_i.wait_victim;
    alloc_own_wait    = alloc_i.wait_own;
    if (job_done_valid_i && job_done_index_i == alloc_i.wait_victim_job) begin
      alloc_victim_wait = 1'b0;
    end
    if (job_done_valid_i && job_done_index_i == alloc_i.wait_own_job) begin
      alloc_own_wait = 1'b0;
    end
  end

  // entries
  for (genvar i = 0; i < Mshrs; i++) begin : gen_entry
    logic alloc_here;
    logic append_here;
    logic free_here;
    logic readout_here;
    logic pick_here;
    logic resolve_here;
    logic issue_here;
    logic beat_here;
    logic close_here;
    logic victim_done_here;
    logic own_done_here;

    assign alloc_here   = alloc_valid_i && alloc_index_o == MshrIdWidth'(i);
    assign append_here  = append_valid_i && append_index == MshrIdWidth'(i);
    assign free_here    = release_valid && release_index == MshrIdWidth'(i);
    assign readout_here = readout_owned && readout_owner == MshrIdWidth'(i);
    assign pick_here    = pick_valid && pick_index == MshrIdWidth'(i);
    assign resolve_here = p2_valid_q && p2_index_q == MshrIdWidth'(i);
    assign issue_here   = ar_push && p2_index_q == MshrIdWidth'(i);
    assign beat_here    = beat_take && beat_index == MshrIdWidth'(i);
    assign close_here   = close_valid && stage_index_q == MshrIdWidth'(i);

    assign victim_done_here = job_done_valid_i && victim_job_q[i] == job_done_index_i;
    assign own_done_here    = job_done_valid_i && own_job_q[i] == job_done_index_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i]        <= 1'b0;
        victim_ready_q[i] <= 1'b0;
        issued_q[i]       <= 1'b0;
        checking_q[i]     <= 1'b0;
        closed_q[i]       <= 1'b0;
        error_q[i]        <= 1'b0;
        victim_wait_q[i]  <= 1'b0;
        own_wait_q[i]     <= 1'b0;
        drain_wait_q[i]   <= 1'b0;
        drain_cover_q[i]  <= 1'b0;
        beat_q[i]         <= '0;
        count_q[i]        <= '0;
        read_any_q[i]     <= 1'b0;
        read_many_q[i]    <= 1'b0;
      end else if (alloc_here) begin
        valid_q[i]        <= 1'b1;
        victim_ready_q[i] <= !alloc_i.victim_dirty;
        issued_q[i]       <= alloc_i.system_atomic;
        checking_q[i]     <= 1'b0;
        closed_q[i]       <= alloc_i.system_atomic;
        error_q[i]        <= 1'b0;
        victim_wait_q[i]  <= alloc_victim_wait;
        own_wait_q[i]     <= alloc_own_wait;
        drain_wait_q[i]   <= 1'b1;
        drain_cover_q[i]  <= 1'b0;
        beat_q[i]         <= '0;
        count_q[i]        <= alloc_i.targetless ? '0 : TargetCountWidth'(1);
        read_any_q[i]     <= alloc_read;
        read_many_q[i]    <= 1'b0;
      end else begin
        if (free_here) begin
          valid_q[i] <= 1'b0;
        end
        if (readout_here) begin
          victim_ready_q[i] <= 1'b1;
        end
        if (victim_done_here) begin
          victim_wait_q[i] <= 1'b0;
        end
        if (own_done_here) begin
          own_wait_q[i] <= 1'b0;
        end
        if (drain_start) begin
          drain_wait_q[i]  <= 1'b0;
          drain_cover_q[i] <= drain_cover_q[i] || drain_wait_q[i];
        end else if (drain_done_i) begin
          drain_cover_q[i] <= 1'b0;
        end
        if (pick_here) begin
          checking_q[i] <= 1'b1;
        end else if (resolve_here) begin
          checking_q[i] <= 1'b0;
        end
        if (issue_here) begin
          issued_q[i] <= 1'b1;
        end
        if (append_here) begin
          count_q[i] <= count_q[i] + 1'b1;
        end
        if (append_here && append_read) begin
          read_any_q[i] <= 1'b1;
          if (read_any_q[i] && append_i.target.sm != read_sm_q[i]) begin
            read_many_q[i] <= 1'b1;
          end
        end
        if (beat_here) begin
          beat_q[i] <= beat_q[i] + 1'b1;
          if (beat_error) begin
            error_q[i] <= 1'b1;
          end
        end
        if (close_here) begin
          closed_q[i] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        line_q[i]         <= alloc_i.line;
        frame_q[i]        <= alloc_i.frame;
        fill_sectors_q[i] <= alloc_i.fill_sectors;
        victim_job_q[i]   <= alloc_i.wait_victim_job;
        own_job_q[i]      <= alloc_i.wait_own_job;
      end
      if (alloc_here || (append_here && append_read && !read_any_q[i])) begin
        read_sm_q[i] <= alloc_here ? alloc_i.target.sm : append_i.target.sm;
      end
    end

    assign cam_match[i] = valid_q[i] && line_q[i] == cam_line_i;

    // ready bits are all registers, so a job done reaches the pick one cycle later
    assign eligible[i] = valid_q[i] && victim_ready_q[i] && !victim_wait_q[i] && !own_wait_q[i] &&
        !issued_q[i] && !checking_q[i];
  end

  // read targets of the looked-up entry, the allocating request included
  assign status_o.read_any  = read_any_q[status_index_i];
  assign status_o.read_many = read_many_q[status_index_i];
  assign status_o.read_sm   = read_sm_q[status_index_i];

  always_ff @(posedge clk_i) begin
    if (victim_write) begin
      wb_owner_q[alloc_i.wb[WbIdWidth-1:0]] <= alloc_index_o;
    end
  end

  // system-scope atomics are never picked for a read, and a write-through entry has no owner
  for (genvar i = 0; i < Mshrs; i++) begin : gen_system_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        atomic_q[i] <= 1'b0;
      end else if (alloc_valid_i && alloc_index_o == MshrIdWidth'(i)) begin
        atomic_q[i] <= alloc_i.system_atomic;
      end
    end

    assign entry_ready[i] = valid_q[i] && victim_ready_q[i] && !victim_wait_q[i] && !own_wait_q[i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_through_q <= '0;
    end else if (take_write) begin
      wb_through_q[take_wb] <= through_valid_i;
    end
  end

  // A fill may overwrite a frame whose old line still has reads queued in the data unit, so the
  // beats of an entry wait until every data command accepted up to its allocation has reached its
  // bank. One drain runs at a time and covers every entry allocated before it starts. The drain
  // is over long before the first beat of any real memory, so the check is made on the beat and
  // not on the read.
  assign drain_start   = !drain_active_q && |drain_wait_q;
  assign drain_start_o = drain_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q <= 1'b0;
    end else if (drain_start) begin
      drain_active_q <= 1'b1;
    end else if (drain_done_i) begin
      drain_active_q <= 1'b0;
    end
  end

  // line lookup and live status
  assign cam_hit_o = |cam_match;

  // the match is one-hot, so each index bit is an or of the entries that have it set
  always_comb begin
    cam_index_o = '0;
    for (int i = 0; i < Mshrs; i++) begin
      cam_index_o |= cam_match[i] ? MshrIdWidth'(i) : '0;
    end
  end

  // Every status field is read from registers that an allocation or append writes at the end of
  // its T3 cycle, so the status is already current for the op in T3 behind it.
  assign status_o.valid  = valid_q[status_index_i];
  assign status_o.closed = closed_q[status_index_i];
  assign status_o.full   = count_q[status_index_i] == TargetCountWidth'(Cfg.Targets);
  assign status_o.line   = line_q[status_index_i];

  // read issue: round-robin pick, tracker compare, then the ar queue
  assign eligible_upper  = eligible & ~((Mshrs'(2) << last_pick_q) - 1'b1);
  assign pick_valid      = |eligible && ar_credit_q != '0;
  assign pick_index      = |eligible_upper ? first_set(eligible_upper) : first_set(eligible);

  // a dirty victim written back after the compare still blocks the read
  function automatic logic victim_of_line(logic written, logic [LineAddrWidth-1:0] victim_line,
                                          logic [LineAddrWidth-1:0] line);
    return written && victim_line == line;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pick_q  <= '0;
      p1_valid_q   <= 1'b0;
      p1_index_q   <= '0;
      p2_valid_q   <= 1'b0;
      p2_index_q   <= '0;
      p2_blocked_q <= 1'b0;
      ar_credit_q  <= ArCountWidth'(ArDepth);
    end else begin
      if (pick_valid) begin
        last_pick_q <= pick_index;
      end
      p1_valid_q <= pick_valid;
      p1_index_q <= pick_index;
      p2_valid_q <= p1_valid_q;
      p2_index_q <= p1_index_q;
      p2_blocked_q <= tracker_read_match || victim_of_line(
          victim_write, alloc_i.victim_line, p1_line
      );
      ar_credit_q  <= ar_credit_q - ArCountWidth'(pick_valid) +
          ArCountWidth'(p2_valid_q && p2_blocked) + ArCountWidth'(ar_pop);
    end
  end

  // The line is read with the registered pick, so the 128-entry line mux stays out of the cycle of
  // the round-robin search. A picked entry is live and cannot be reallocated before it is read.
  assign p1_line = line_q[p1_index_q];

  always_ff @(posedge clk_i) begin
    p2_line_q <= p1_line;
  end

  assign p2_blocked = p2_blocked_q || victim_of_line(victim_write, alloc_i.victim_line, p2_line_q);
  assign ar_push = p2_valid_q && !p2_blocked;
  assign ar_push_entry.index = p2_index_q;
  assign ar_push_entry.line = p2_line_q;
  assign ar_pop = ar_valid_o && ar_ready_i;

  bxw_fifo #(
      .T         (ar_entry_t),
      .Depth     (ArDepth),
      .AlmostFull(ArDepth)
  ) u_ar (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (ar_push),
      .data_i       (ar_push_entry),
      .full_o       (ar_full),
      .pop_i        (ar_pop),
      .data_o       (ar_head),
      .empty_o      (ar_empty),
      .count_o      (ar_count),
      .almost_full_o(ar_almost_full)
  );

  assign ar_valid_o       = !ar_empty;
  assign ar_id_o          = AxiIdWidth'(ar_head.index);
  assign ar_line_o        = ar_head.line;

  // read beats, interleaved between ids
  assign r_push_beat.id   = r_id_i;
  assign r_push_beat.data = r_data_i;
  assign r_push_beat.resp = r_resp_i;
  assign r_push_beat.last = r_last_i;
  assign r_ready_o        = running_q && !r_full;

  bxw_fifo #(
      .T         (beat_t),
      .Depth     (2),
      .AlmostFull(2)
  ) u_r (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (r_valid_i && r_ready_o),
      .data_i       (r_push_beat),
      .full_o       (r_full),
      .pop_i        (beat_take),
      .data_o       (r_head),
      .empty_o      (r_empty),
      .count_o      (r_count),
      .almost_full_o(r_almost_full)
  );

  // beat lookup, registered in the fill stage
  assign beat_index  = r_head.id[MshrIdWidth-1:0];
  assign beat        = beat_q[beat_index];
  assign beat_sector = SectorIdxWidth'(beat >> SectorShift);
  assign beat_skip   = !fill_sectors_q[beat_index][beat_sector];
  assign beat_final  = beat == BeatWidth'(Beats - 1);
  assign beat_error  = r_head.resp >= 2'b10;

  if (BeatsPerSector > 1) begin : gen_half_beats
    assign beat_lanes = beat[0] ? 2'b10 : 2'b01;
  end else begin : gen_whole_beats
    assign beat_lanes = 2'b11;
  end

  // Beats go through the stage even when skipped, and the entry closes only when its last beat
  // leaves the stage, so a fill-done pass never reads a sector whose fill is still held here.
  assign stage_drain = stage_valid_q && (stage_skip_q || fill_ready_i);
  assign beat_drained = !drain_wait_q[beat_index] && !drain_cover_q[beat_index];
  assign beat_take = !r_empty && beat_drained && (!stage_valid_q || stage_drain);
  assign close_valid = stage_drain && stage_final_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (beat_take) begin
      stage_valid_q <= 1'b1;
    end else if (stage_drain) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      stage_skip_q   <= beat_skip;
      stage_final_q  <= beat_final;
      stage_index_q  <= beat_index;
      stage_frame_q  <= frame_q[beat_index];
      stage_sector_q <= beat_sector;
      stage_lanes_q  <= beat_lanes;
      stage_data_q   <= r_head.data;
    end
  end

  assign fill_valid_o = stage_valid_q && !stage_skip_q;
  assign fill_o.frame = stage_frame_q;
  assign fill_o.sector = stage_sector_q;
  assign fill_o.lanes = stage_lanes_q;
  assign fill_o.data = {BeatsPerSector{stage_data_q}};

  // target records and the injection engine
  assign write_valid = (alloc_valid_i && !alloc_i.targetless) || append_valid_i;
  assign write_index = alloc_valid_i ? alloc_index_o : append_index;
  assign write_lane = alloc_valid_i ? '0 : TargetIdWidth'(count_q[append_index]);
  assign write_store_data = alloc_valid_i ? alloc_i.store_data : append_i.store_data;
  assign write_target = alloc_valid_i ? alloc_i.target : append_i.target;
  assign write_data = alloc_valid_i ? alloc_i.data : append_i.data;

  // The pool registers get a take of their own, apart from the write enables of the macros, whose
  // pins load the shared net heavily.
  assign pool_take = (alloc_valid_i && !alloc_i.targetless && alloc_i.store_data) ||
                     (!alloc_valid_i && append_valid_i && append_i.store_data);

  bxw_mshr_targets #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_targets (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_valid_i      (write_valid),
      .write_index_i      (write_index),
      .write_lane_i       (write_lane),
      .write_store_data_i (write_store_data),
      .pool_take_i        (pool_take),
      .write_target_i     (write_target),
      .write_data_i       (write_data),
      .pool_ok_o          (pool_ok_o),
      .pool_index_o       (pool_index_o),
      .pool_freed_o       (pool_freed),
      .pool_released_o    (pool_released_o),
      .close_valid_i      (close_valid),
      .close_index_i      (stage_index_q),
      .filldone_valid_i   (filldone_valid_i),
      .filldone_index_i   (filldone_index_i),
      .free_valid_i       (free_valid_i),
      .free_index_i       (free_index_i),
      .info_index_o       (info_index),
      .info_line_i        (line_q[info_index]),
      .info_fill_sectors_i(fill_sectors_q[info_index]),
      .info_error_i       (error_q[info_index]),
      .info_count_i       (count_q[info_index]),
      .inject_valid_o     (inject_valid_o),
      .inject_op_o        (inject_op_o),
      .inject_ready_i     (inject_ready_i),
      .target_hold_ok_i   (target_hold_ok_i),
      .cmd_busy_i         (cmd_busy_i)
  );


  // write-back buffer and write tracker, taken by a dirty victim or a write-through
  assign take_write = victim_write || through_valid_i;
  assign take_wb = through_valid_i ? through_i.wb[WbIdWidth-1:0] : alloc_i.wb[WbIdWidth-1:0];
  assign take_tracker = through_valid_i ? through_i.tracker[TrackerIdWidth-1:0] :
                                                 alloc_i.tracker[TrackerIdWidth-1:0];
  assign take_line = through_valid_i ? through_i.line : alloc_i.victim_line;

  bxw_mshr_wb_buffer #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_valid_i       (take_write),
      .alloc_wb_i          (take_wb),
      .alloc_tracker_i     (take_tracker),
      .alloc_line_i        (take_line),
      .alloc_through_i     (through_valid_i),
      .alloc_sector_i      (through_i.sector),
      .alloc_strobe_i      (through_i.strobe),
      .wb_write_valid_i    (wb_write_valid_i && running_q),
      .wb_write_i          (wb_write_i),
      .wb_write_ready_o    (wb_write_ready),
      .readout_done_valid_i(readout_done_valid_i),
      .readout_done_wb_i   (readout_done_wb_i[WbIdWidth-1:0]),
      .check_line_o        (check_line),
      .check_tracker_o     (check_tracker),
      .check_blocked_i     (check_blocked),
      .issue_valid_o       (issue_valid),
      .issue_tracker_o     (issue_tracker),
      .aw_valid_o          (aw_valid_o),
      .aw_ready_i          (aw_ready_i),
      .aw_id_o             (aw_id_o),
      .aw_line_o           (aw_line_o),
      .aw_sector_o         (aw_sector_o),
      .aw_sector_index_o   (aw_sector_index_o),
      .w_valid_o           (w_valid_o),
      .w_ready_i           (w_ready_i),
      .w_data_o            (w_data_o),
      .w_strb_o            (w_strb_o),
      .w_last_o            (w_last_o),
      .ok_o                (wb_ok_o),
      .index_o             (wb_index_o),
      .offered_o           (wb_offered),
      .freed_o             (wb_freed),
      .writeback_o         (wb_writeback)
  );


  assign wb_write_ready_o = running_q && wb_write_ready;

  bxw_mshr_tracker #(
      .Cfg(Cfg)
  ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(take_write),
      .alloc_index_i(take_tracker),
      .alloc_line_i (take_line),
      .through_i    (through_valid_i),
      .issue_valid_i(issue_valid),
      .issue_index_i(issue_tracker),
      .b_valid_i    (b_valid_i),
      .b_id_i       (b_id_i),
      .b_resp_i     (b_resp_i),
      .read_line_i  (p1_line),
      .read_match_o (tracker_read_match),
      .cam_line_i   (cam_line_i),
      .cam_hit_o    (tracker_cam_hit_o),
      .atomic_line_i(atomic_line),
      .atomic_hit_o (atomic_line_match),
      .settled_o    (through_b_valid),
      .free_i       (ack_release_valid),
      .free_index_i (ack_release_index),
      .free_ok_o    (ack_release_ok),
      .write_line_i (check_line),
      .write_index_i(check_tracker),
      .write_match_o(check_blocked),
      .ok_o         (tracker_ok_o),
      .index_o      (tracker_index_o),
      .offered_o    (tracker_offered),
      .freed_o      (tracker_freed),
      .error_o      (tracker_error),
      .error_line_o (tracker_error_line)
  );


  // write-through acknowledges and system-scope atomics
  bxw_mshr_system #(
      .Cfg  (Cfg),
      .rsp_t(rsp_t)
  ) u_system (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_index_i    (alloc_index_o),
      .alloc_i          (alloc_i),
      .system_ok_o      (system_ok_o),
      .entry_ready_i    (entry_ready),
      .check_line_o     (atomic_line),
      .check_hit_i      (atomic_line_match),
      .amo_valid_o      (amo_valid_o),
      .amo_ready_i      (amo_ready_i),
      .amo_id_o         (amo_id_o),
      .amo_addr_o       (amo_addr_o),
      .amo_op_o         (amo_op_o),
      .amo_size_o       (amo_size_o),
      .amo_operand_o    (amo_operand_o),
      .amo_compare_o    (amo_compare_o),
      .amo_done_valid_i (amo_done_valid_i),
      .amo_done_id_i    (amo_done_id_i),
      .amo_done_data_i  (amo_done_data_i),
      .amo_done_error_i (amo_done_error_i),
      .free_valid_o     (system_free_valid),
      .free_index_o     (system_free_index),
      .free_ok_i        (!free_valid_i),
      .through_valid_i  (through_valid_i),
      .through_i        (through_i),
      .through_b_valid_i(through_b_valid),
      .through_b_index_i(b_id_i[TrackerIdWidth-1:0]),
      .through_b_error_i(b_resp_i >= 2'b10),
      .release_valid_o  (ack_release_valid),
      .release_index_o  (ack_release_index),
      .release_ok_i     (ack_release_ok),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_ready_i      (rsp_ready_i),
      .rsp_sm_o         (rsp_sm_o),
      .rsp_o            (rsp_o),
      .held_valid_o     (held_valid_o),
      .held_ready_i     (held_ready_i),
      .held_index_o     (held_index_o),
      .held_sm_o        (held_sm_o),
      .held_rsp_o       (held_rsp_o)
  );

  // unblock and event pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      mshr_freed_q <= 1'b0;
      fill_error_q <= 1'b0;
    end else begin
      running_q    <= 1'b1;
      mshr_freed_q <= release_valid;
      fill_error_q <= close_valid && error_q[stage_index_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_valid) begin
      fill_error_line_q <= line_q[stage_index_q];
    end
  end

  // a write-back error wins the address when both come together
  assign error_line_o = tracker_error ? tracker_error_line : fill_error_line_q;

  assign unblock_o = mshr_freed_q || pool_freed || wb_freed || tracker_freed;

  always_comb begin
    events_o                 = '0;
    events_o.writeback       = wb_writeback;
    events_o.writeback_error = tracker_error;
    events_o.fill_error      = fill_error_q;
  end

`ifndef SYNTHESIS
  // t3 commands
  a_alloc_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> alloc_offered && !valid_q[alloc_index_o]);
  a_alloc_or_append :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_valid_i && append_valid_i));
  a_alloc_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i && alloc_i.store_data |-> alloc_i.target.pool == MaxPoolIdWidth'(pool_index_o));
  a_alloc_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_write |-> alloc_i.wb == MaxWbIdWidth'(wb_index_o) &&
      alloc_i.tracker == MaxTrackerIdWidth'(tracker_index_o) &&
      wb_offered && tracker_offered);
  a_append_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      append_valid_i |-> MaxMshrIdWidth'(append_index) == append_i.mshr && valid_q[append_index] &&
      !closed_q[append_index] && count_q[append_index] < TargetCountWidth'(Cfg.Targets));
  a_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid |-> valid_q[release_index] &&
      closed_q[release_index]);
  a_free_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_valid_i |-> !atomic_q[free_index_i]) and
      (system_free_valid |-> atomic_q[system_free_index]));
  a_through_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      through_valid_i |-> !alloc_valid_i && !append_valid_i &&
      through_i.wb == MaxWbIdWidth'(wb_index_o) &&
      through_i.tracker == MaxTrackerIdWidth'(tracker_index_o) && wb_offered && tracker_offered);
  a_filldone_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      filldone_valid_i |-> valid_q[filldone_index_i] && closed_q[filldone_index_i]);
  a_readout_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      readout_done_valid_i && !wb_through_q[readout_done_wb_i[WbIdWidth-1:0]] |->
      valid_q[readout_owner] && !victim_ready_q[readout_owner] &&
      MaxWbIdWidth'(readout_done_wb_i[WbIdWidth-1:0]) == readout_done_wb_i);
  a_read_many_has_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (read_many_q & ~read_any_q) == '0);
  a_cam_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cam_match));
  a_mshr_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      valid_q
  ) + int'(free_count) == Mshrs);

  // read issue
  a_issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_push |-> valid_q[p2_index_q] && !issued_q[p2_index_q] && checking_q[p2_index_q]);
  a_ar_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_push |-> !ar_full && !ar_almost_full);
  a_pick_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p1_valid_q |-> valid_q[p1_index_q] && checking_q[p1_index_q] && !issued_q[p1_index_q]);
  a_ar_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(ar_credit_q) + int'(ar_count) + int'(p1_valid_q) + int'(p2_valid_q) == ArDepth);
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_id_o
  ) && $stable(
      ar_line_o
  ));

  // job waits
  a_ar_jobs_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_push |-> !victim_wait_q[p2_index_q] && !own_wait_q[p2_index_q]);
  a_ar_head_jobs_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> !victim_wait_q[ar_head.index] && !own_wait_q[ar_head.index]);
  a_drain_before_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q |-> !drain_wait_q[stage_index_q] && !drain_cover_q[stage_index_q]);
  a_drain_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_done_i |-> drain_active_q);
  a_drain_cover_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_cover_q != '0 |-> drain_active_q);
  a_wait_before_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((victim_wait_q | own_wait_q) & (~valid_q | (issued_q & ~atomic_q) | checking_q)) == '0);

  // previous cycle kept in plain registers, because the checks below sit in a generate loop
  logic [     Mshrs-1:0] victim_wait_past_q;
  logic [     Mshrs-1:0] own_wait_past_q;
  logic [     Mshrs-1:0] alloc_past_q;
  logic                  done_past_valid_q;
  logic [JobIdWidth-1:0] done_past_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_wait_past_q <= '0;
      own_wait_past_q    <= '0;
      alloc_past_q       <= '0;
      done_past_valid_q  <= 1'b0;
      done_past_index_q  <= '0;
    end else begin
      victim_wait_past_q <= victim_wait_q;
      own_wait_past_q    <= own_wait_q;
      alloc_past_q       <= alloc_valid_i ? Mshrs'(1) << alloc_index_o : '0;
      done_past_valid_q  <= job_done_valid_i;
      done_past_index_q  <= job_done_index_i;
    end
  end

  for (genvar i = 0; i < Mshrs; i++) begin : gen_wait_checks
    a_victim_wait_cleared :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        victim_wait_past_q[i] && !victim_wait_q[i] && !alloc_past_q[i] |->
        done_past_valid_q && done_past_index_q == victim_job_q[i]);
    a_own_wait_cleared :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        own_wait_past_q[i] && !own_wait_q[i] && !alloc_past_q[i] |->
        done_past_valid_q && done_past_index_q == own_job_q[i]);
    a_wait_set_by_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!victim_wait_past_q[i] && victim_wait_q[i] || !own_wait_past_q[i] && own_wait_q[i]) |->
        alloc_past_q[i]);
  end

  // read beats
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !r_empty |-> AxiIdWidth'(beat_index) == r_head.id && valid_q[beat_index] &&
      issued_q[beat_index] && !closed_q[beat_index] && r_head.last == beat_final);
  a_r_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_almost_full |-> r_count == 2'd2);
  a_stage_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q |-> valid_q[stage_index_q] && issued_q[stage_index_q] && !closed_q[stage_index_q]);
  a_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(
      fill_o
  ));
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_i && !r_ready_o |=> r_valid_i && $stable(
      r_id_i
  ) && $stable(
      r_data_i
  ) && $stable(
      r_resp_i
  ) && $stable(
      r_last_i
  ));
`endif

endmodule
