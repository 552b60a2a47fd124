module bxw_data
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg   = CfgDefault,
    parameter type  rsp_t = bxw_pkg::rsp_t
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as data
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // commands from the tag pipeline
    input  logic      cmd_valid_i,
    input  data_cmd_t cmd_i,
    output logic      cmd_almost_full_o,
    output logic      cmd_busy_o,

    // fill writes from the mshr
    input  logic        fill_valid_i,
    input  fill_write_t fill_i,
    output logic        fill_ready_o,

    // victim sectors to the write-back buffer
    output logic                         wb_write_valid_o,
    output wb_write_t                    wb_write_o,
    input  logic                         wb_write_ready_i,
    output logic                         readout_done_valid_o,
    output logic      [MaxWbIdWidth-1:0] readout_done_wb_o,

    // drain of the commands accepted before a read is issued
    input  logic drain_start_i,
    output logic drain_done_o,

    // responses to the router
    output logic                 rsp_valid_o,
    output logic [SmIdWidth-1:0] rsp_sm_o,
    output rsp_t                 rsp_o,
    input  logic                 rsp_ready_i,

    // responses of held commands, always taken
    output logic                      held_valid_o,
    output logic [MaxHeldIdWidth-1:0] held_index_o,
    output logic [     SmIdWidth-1:0] held_sm_o,
    output rsp_t                      held_rsp_o
);

  localparam int unsigned Banks = Sectors;
  localparam int unsigned FrameWidth = set_width(Cfg) + way_width(Cfg);
  localparam int unsigned Lanes = SectorBits / Cfg.AxiDataWidth;
  localparam int unsigned LaneGroup = 2 / Lanes;
  localparam int unsigned FillSlots = SectorBits / FillTargetWidth;
  localparam int unsigned FillSlotWidth = $clog2(FillSlots);
  localparam int unsigned WbEntries = Cfg.WbLines;
  localparam int unsigned WbIndexWidth = $clog2(WbEntries);

  // the tag pipeline sees the flag one cycle late with up to four operations
  // in flight, so eight entries of slack cover it with two to spare
  localparam int unsigned CmdDepth = 16;
  localparam int unsigned CmdSlack = 8;
  localparam int unsigned CmdBusy = 2;
  localparam int unsigned CmdCountWidth = $clog2(CmdDepth + 1);

  // command queue and head register
  data_cmd_t head;
  data_cmd_t queue_head;
  logic head_valid;
  logic head_free;
  logic queue_to_head;
  logic cmd_to_head;
  logic queue_push;
  logic cmd_full;
  logic cmd_empty;
  logic cmd_pop;
  logic [CmdCountWidth-1:0] cmd_count;

  bxw_fifo #(
      .T         (data_cmd_t),
      .Depth     (CmdDepth),
      .AlmostFull(CmdDepth - CmdSlack)
  ) u_cmd_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (queue_push),
      .data_i       (cmd_i),
      .full_o       (cmd_full),
      .pop_i        (queue_to_head),
      .data_o       (queue_head),
      .empty_o      (cmd_empty),
      .count_o      (cmd_count),
      .almost_full_o(cmd_almost_full_o)
  );

  // backlog for the mshr, which then holds back fill-done passes
  assign cmd_busy_o = 32'(cmd_count) >= CmdBusy;

  // The head is held in a register so that dispatch and the bank ports start
  // from flops. A command that finds the queue empty goes straight to the free
  // head register, so the register adds no cycle.
  assign head_free = !head_valid || cmd_pop;
  assign queue_to_head = head_free && !cmd_empty;
  assign cmd_to_head = head_free && cmd_empty && cmd_valid_i;
  assign queue_push = cmd_valid_i && !cmd_to_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid <= 1'b0;
    end else if (head_free) begin
      head_valid <= !cmd_empty || cmd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_to_head) begin
      head <= queue_head;
    end else if (cmd_to_head) begin
      head <= cmd_i;
    end
  end

  // fill-done descriptors
  // The descriptor that dispatches next is picked one cycle ahead, when its command enters the
  // head or the one before it leaves, so the bank selects start from flops.
  typedef struct packed {
    logic [FillSlotWidth-1:0] index;
    logic [Banks-1:0]         targets;
    logic [FillSlots-1:0]     rest;
  } slot_pick_t;

  function automatic slot_pick_t pick_slot(logic [SectorBits-1:0] data, logic [FillSlots-1:0] left);
    // only the valid and sector fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    fill_target_t [FillSlots-1:0] descriptors;
    /* verilator lint_on UNUSEDSIGNAL */
    slot_pick_t pick;
    descriptors = data[FillSlots*FillTargetWidth-1:0];
    pick.index  = '0;
    for (int i = FillSlots - 1; i >= 0; i--) begin
      if (left[i]) begin
        pick.index = FillSlotWidth'(i);
      end
    end
    pick.targets = left == '0 ? '0 : Banks'(1) << descriptors[pick.index].sector;
    pick.rest = left & ~(FillSlots'(1) << pick.index);
    return pick;
  endfunction

  function automatic logic [FillSlots-1:0] valid_slots(logic [SectorBits-1:0] data);
    // only the valid fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    fill_target_t [FillSlots-1:0] descriptors;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [FillSlots-1:0] valid;
    descriptors = data[FillSlots*FillTargetWidth-1:0];
    for (int i = 0; i < FillSlots; i++) begin
      valid[i] = descriptors[i].valid;
    end
    return valid;
  endfunction

  fill_target_t [FillSlots-1:0] slots;
  slot_pick_t slot_q;
  slot_pick_t queue_pick;
  slot_pick_t command_pick;
  slot_pick_t next_pick;
  // valid is carried by the pick, and the system and spare bits are
  // already folded into tracked and hint by the tag pipeline
  // verilator lint_off UNUSEDSIGNAL
  fill_target_t slot;
  // verilator lint_on UNUSEDSIGNAL

  assign slots = head.data[FillSlots*FillTargetWidth-1:0];
  assign slot = slots[slot_q.index];

  assign queue_pick = pick_slot(queue_head.data, valid_slots(queue_head.data));
  assign command_pick = pick_slot(cmd_i.data, valid_slots(cmd_i.data));
  assign next_pick = pick_slot(head.data, slot_q.rest);

  // dispatch to the banks
  logic [Banks-1:0] bank_valid;
  logic [Banks-1:0] bank_ready;
  data_cmd_e bank_cmd;
  rsp_t bank_rsp;
  logic [SmIdWidth-1:0] bank_sm;
  logic bank_hold;
  logic [Banks-1:0] targets;
  logic dispatch;
  logic readout_empty;

  always_comb begin
    bank_cmd = head.cmd;
    bank_rsp = head.rsp;
    bank_sm = head.sm;
    bank_hold = head.hold;
    targets = Banks'(1) << head.sector;
    readout_empty = 1'b0;
    unique case (head.cmd)
      DataReadout: begin
        targets = head.readout_sectors;
        readout_empty = head.readout_sectors == '0;
      end
      DataAtomic: begin
        bank_rsp.kind = RspAtomic;
      end
      DataFillDone: begin
        bank_sm = slot.sm;
        bank_hold = 1'b0;
        bank_rsp.tag = slot.tag;
        targets = slot_q.targets;
        if (head.rsp.status == StatusOk) begin
          bank_cmd = DataRead;
          bank_rsp.kind = RspReadData;
          bank_rsp.tracked = slot.tracked;
          bank_rsp.hint = slot.hint;
          bank_rsp.epoch = slot.hint ? head.rsp.epoch : '0;
        end else begin
          bank_cmd = DataRespond;
          bank_rsp.tracked = 1'b0;
          bank_rsp.hint = 1'b0;
          unique case (slot.kind)
            ReqRead:   bank_rsp.kind = RspReadData;
            ReqWrite:  bank_rsp.kind = RspWriteAck;
            ReqAtomic: bank_rsp.kind = RspAtomic;
            default:   bank_rsp.kind = RspVictimAck;
          endcase
        end
      end
      default: begin
      end
    endcase
  end

  assign dispatch   = head_valid && (targets & ~bank_ready) == '0;
  assign bank_valid = dispatch ? targets : '0;

  always_comb begin
    cmd_pop = dispatch;
    if (head.cmd == DataFillDone && slot_q.rest != '0) begin
      cmd_pop = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (queue_to_head) begin
      slot_q <= queue_pick;
    end else if (cmd_to_head) begin
      slot_q <= command_pick;
    end else if (dispatch && head.cmd == DataFillDone) begin
      slot_q <= next_pick;
    end
  end

  // pending operations per bank
  localparam int unsigned PendingWidth = $clog2(CmdDepth * FillSlots + 8);

  logic [PendingWidth-1:0] pending_q[Banks];
  logic [PendingWidth-1:0] accepted[Banks];
  logic [PendingWidth-1:0] pending_kept[Banks];
  logic [PendingWidth-1:0] pending_added[Banks];
  logic [Banks-1:0] issued;
  fill_target_t [FillSlots-1:0] accepted_slots;

  assign accepted_slots = cmd_i.data[FillSlots*FillTargetWidth-1:0];

  // cmd_valid_i settles late in t3, so both sums are formed from the command
  // fields and the valid only selects between them
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      accepted[b] = '0;
      unique case (cmd_i.cmd)
        DataReadout: accepted[b] = PendingWidth'(cmd_i.readout_sectors[b]);
        DataFillDone: begin
          for (int i = 0; i < FillSlots; i++) begin
            if (accepted_slots[i].valid && accepted_slots[i].sector == SectorIdxWidth'(b)) begin
              accepted[b] = accepted[b] + 1'b1;
            end
          end
        end
        default: accepted[b] = PendingWidth'(cmd_i.sector == SectorIdxWidth'(b));
      endcase
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      pending_kept[b]  = pending_q[b] - PendingWidth'(issued[b]);
      pending_added[b] = pending_q[b] + accepted[b] - PendingWidth'(issued[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < Banks; b++) begin
        pending_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        pending_q[b] <= cmd_valid_i ? pending_added[b] : pending_kept[b];
      end
    end
  end

  // fill port
  logic [Lanes-1:0] fill_lanes;
  logic [Banks-1:0] fill_blocked;
  logic [SectorIdxWidth-1:0] fill_bank;
  logic live_q;
  logic fill_take;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      fill_lanes[l] = |fill_i.lanes[l*LaneGroup+:LaneGroup];
    end
  end

  assign fill_bank = fill_i.sector;
  assign fill_ready_o = live_q && !fill_blocked[fill_bank];
  assign fill_take = fill_valid_i && fill_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // drain for bxw_mshr
  // A fill may overwrite a frame whose old line still has commands queued here
  // (a clean victim needs no readout), so bxw_mshr lets the beats of an entry
  // through only after a drain that started after its allocation has ended. A
  // drain counts down the commands that were pending at each bank when it
  // started. Banks issue in order, so all of them have issued once every count
  // is zero.
  logic drain_active_q;
  logic [PendingWidth-1:0] drain_count_q[Banks];
  logic drain_clear;

  always_comb begin
    drain_clear = 1'b1;
    for (int b = 0; b < Banks; b++) begin
      if (drain_count_q[b] != '0) begin
        drain_clear = 1'b0;
      end
    end
  end

  assign drain_done_o = drain_active_q && drain_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q <= 1'b0;
      for (int b = 0; b < Banks; b++) begin
        drain_count_q[b] <= '0;
      end
    end else if (drain_start_i) begin
      drain_active_q <= 1'b1;
      for (int b = 0; b < Banks; b++) begin
        drain_count_q[b] <= pending_q[b] - PendingWidth'(issued[b]);
      end
    end else if (drain_done_o) begin
      drain_active_q <= 1'b0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (drain_count_q[b] != '0) begin
          drain_count_q[b] <= drain_count_q[b] - PendingWidth'(issued[b]);
        end
      end
    end
  end

  // banks
  logic [Banks-1:0] bank_rsp_valid;
  logic [Banks-1:0] bank_rsp_ready;
  logic [SmIdWidth-1:0] bank_rsp_sm[Banks];
  rsp_t bank_rsp_out[Banks];
  logic [Banks-1:0] bank_rsp_hold;
  logic [MaxHeldIdWidth-1:0] bank_rsp_held[Banks];
  logic [Banks-1:0] bank_wb_valid;
  logic [Banks-1:0] bank_wb_ready;
  wb_write_t bank_wb[Banks];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    bxw_data_bank #(
        .Cfg  (Cfg),
        .rsp_t(rsp_t),
        .Bank (b)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .op_valid_i    (bank_valid[b]),
        .op_ready_o    (bank_ready[b]),
        .op_cmd_i      (bank_cmd),
        .op_frame_i    (head.frame[FrameWidth-1:0]),
        .op_mask_i     (head.mask),
        .op_data_i     (head.data),
        .op_sm_i       (bank_sm),
        .op_rsp_i      (bank_rsp),
        .op_wb_i       (head.wb),
        .op_offset_i   (head.offset),
        .op_amo_op_i   (head.amo_op),
        .op_amo_size_i (head.amo_size),
        .op_hold_i     (bank_hold),
        .op_held_i     (head.held),
        .op_through_i  (head.through),
        .fill_valid_i  (fill_take && fill_bank == SectorIdxWidth'(b)),
        .fill_frame_i  (fill_i.frame[FrameWidth-1:0]),
        .fill_lanes_i  (fill_lanes),
        .fill_data_i   (fill_i.data),
        .fill_blocked_o(fill_blocked[b]),
        .issued_o      (issued[b]),
        .rsp_valid_o   (bank_rsp_valid[b]),
        .rsp_ready_i   (bank_rsp_ready[b]),
        .rsp_sm_o      (bank_rsp_sm[b]),
        .rsp_o         (bank_rsp_out[b]),
        .rsp_hold_o    (bank_rsp_hold[b]),
        .rsp_held_o    (bank_rsp_held[b]),
        .wb_valid_o    (bank_wb_valid[b]),
        .wb_ready_i    (bank_wb_ready[b]),
        .wb_o          (bank_wb[b])
    );
  end

  // response select, held while the router stalls so the payload stays put
  logic [Banks-1:0] rsp_request;
  logic [Banks-1:0] rsp_arb_grant;
  logic [Banks-1:0] rsp_grant;
  logic [Banks-1:0] rsp_grant_q;
  logic rsp_stalled_q;

  assign rsp_request = bank_rsp_valid & ~bank_rsp_hold;

  // the one-hot grant is used, not the index
  // verilator lint_off PINCONNECTEMPTY
  bxw_rr_arb #(
      .Requesters(Banks)
  ) u_rsp_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (rsp_request),
      .grant_o      (rsp_arb_grant),
      .grant_index_o(),
      .advance_i    (rsp_ready_i)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign rsp_grant = rsp_stalled_q ? rsp_grant_q : rsp_arb_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_stalled_q <= 1'b0;
      rsp_grant_q   <= '0;
    end else begin
      rsp_stalled_q <= rsp_valid_o && !rsp_ready_i;
      rsp_grant_q   <= rsp_grant;
    end
  end

  assign rsp_valid_o = |rsp_request;

  always_comb begin
    rsp_sm_o = '0;
    rsp_o = '0;
    for (int b = 0; b < Banks; b++) begin
      if (rsp_grant[b]) begin
        rsp_sm_o = bank_rsp_sm[b];
        rsp_o = bank_rsp_out[b];
      end
    end
  end

  // held response select
  logic [Banks-1:0] held_request;
  logic [Banks-1:0] held_grant;

  assign held_request = bank_rsp_valid & bank_rsp_hold;

  // the one-hot grant is used, not the index
  // verilator lint_off PINCONNECTEMPTY
  bxw_rr_arb #(
      .Requesters(Banks)
  ) u_held_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (held_request),
      .grant_o      (held_grant),
      .grant_index_o(),
      .advance_i    (1'b1)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign held_valid_o   = |held_request;
  assign bank_rsp_ready = (rsp_ready_i ? rsp_grant : '0) | held_grant;

  always_comb begin
    held_index_o = '0;
    held_sm_o = '0;
    held_rsp_o = '0;
    for (int b = 0; b < Banks; b++) begin
      if (held_grant[b]) begin
        held_index_o = bank_rsp_held[b];
        held_sm_o = bank_rsp_sm[b];
        held_rsp_o = bank_rsp_out[b];
      end
    end
  end

  // write-back select
  logic [Banks-1:0] wb_arb_grant;
  logic [Banks-1:0] wb_grant;
  logic [Banks-1:0] wb_grant_q;
  logic wb_stalled_q;

  // the one-hot grant is used, not the index
  // verilator lint_off PINCONNECTEMPTY
  bxw_rr_arb #(
      .Requesters(Banks)
  ) u_wb_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (bank_wb_valid),
      .grant_o      (wb_arb_grant),
      .grant_index_o(),
      .advance_i    (wb_write_ready_i)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign wb_grant = wb_stalled_q ? wb_grant_q : wb_arb_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_stalled_q <= 1'b0;
      wb_grant_q   <= '0;
    end else begin
      wb_stalled_q <= wb_write_valid_o && !wb_write_ready_i;
      wb_grant_q   <= wb_grant;
    end
  end

  assign wb_write_valid_o = |bank_wb_valid;
  assign bank_wb_ready = wb_write_ready_i ? wb_grant : '0;

  always_comb begin
    wb_write_o = '0;
    for (int b = 0; b < Banks; b++) begin
      if (wb_grant[b]) begin
        wb_write_o = bank_wb[b];
      end
    end
  end

  // readout completion
  logic [Sectors-1:0] readout_left_q[WbEntries];
  logic [WbEntries-1:0] done_pending_q;
  logic [WbEntries-1:0] done_set;
  logic [WbEntries-1:0] done_clear;
  logic wb_taken;
  logic [WbIndexWidth-1:0] taken_entry;
  logic [WbIndexWidth-1:0] start_entry;
  logic readout_start;
  logic readout_valid_q;
  logic [MaxWbIdWidth-1:0] readout_wb_q;
  logic [WbIndexWidth-1:0] done_index;

  assign wb_taken = wb_write_valid_o && wb_write_ready_i;
  assign taken_entry = wb_write_o.wb[WbIndexWidth-1:0];
  assign start_entry = head.wb[WbIndexWidth-1:0];
  assign readout_start = dispatch && head.cmd == DataReadout;

  // a write-through copies its one sector into its write-back entry like a readout
  logic through_start;

  assign through_start = dispatch && head.through;

  always_comb begin
    done_set = '0;
    if (readout_start && readout_empty) begin
      done_set[start_entry] = 1'b1;
    end
    if (wb_taken && readout_left_q[taken_entry] == (Sectors'(1) << wb_write_o.sector)) begin
      done_set[taken_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < WbEntries; e++) begin
        readout_left_q[e] <= '0;
      end
    end else begin
      if (wb_taken) begin
        readout_left_q[taken_entry][wb_write_o.sector] <= 1'b0;
      end
      if (readout_start) begin
        readout_left_q[start_entry] <= head.readout_sectors;
      end
      if (through_start) begin
        readout_left_q[start_entry] <= Sectors'(1) << head.sector;
      end
    end
  end

  always_comb begin
    done_index = '0;
    for (int e = WbEntries - 1; e >= 0; e--) begin
      if (done_pending_q[e]) begin
        done_index = WbIndexWidth'(e);
      end
    end
    done_clear = '0;
    if (done_pending_q != '0) begin
      done_clear[done_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pending_q <= '0;
      readout_valid_q <= 1'b0;
      readout_wb_q <= '0;
    end else begin
      done_pending_q <= (done_pending_q & ~done_clear) | done_set;
      readout_valid_q <= done_pending_q != '0;
      readout_wb_q <= MaxWbIdWidth'(done_index);
    end
  end

  assign readout_done_valid_o = readout_valid_q;
  assign readout_done_wb_o = readout_wb_q;

`ifndef SYNTHESIS
  // command queue never overflows, and never holds commands behind an empty head
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(queue_push && cmd_full));
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid || cmd_empty);

  // the picked descriptor is the lowest valid one not yet dispatched
  function automatic logic pick_consistent(fill_target_t [FillSlots-1:0] descriptors,
                                           slot_pick_t pick);
    if (pick.targets == '0) begin
      return pick.rest == '0 && !descriptors[pick.index].valid;
    end
    for (int i = 0; i < FillSlots; i++) begin
      if (pick.rest[i] && (i <= int'(pick.index) || !descriptors[i].valid)) return 1'b0;
    end
    return descriptors[pick.index].valid &&
        pick.targets == Banks'(1) << descriptors[pick.index].sector;
  endfunction

  fill_done_pick_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid && head.cmd == DataFillDone |-> pick_consistent(
      slots, slot_q
  ))
  else $error("bxw_data: fill-done descriptor picked out of order");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      bank_valid
  ) || head.cmd == DataReadout);

  // readouts of one entry never overlap
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      readout_start || through_start |-> readout_left_q[start_entry] == '0 &&
      !done_pending_q[start_entry]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i.through |-> cmd_i.cmd == DataRmw);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_taken |-> readout_left_q[taken_entry][wb_write_o.sector]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_set & done_pending_q) == '0);

  // outputs hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ) && $stable(
      rsp_sm_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_write_valid_o && !wb_write_ready_i |=> wb_write_valid_o && $stable(
      wb_write_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      rsp_grant
  ) && $onehot0(
      wb_grant
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> rsp_grant != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_write_valid_o |-> wb_grant != '0);

  // pending counts never wrap, and one drain runs at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_start_i |-> !drain_active_q);
  for (genvar b = 0; b < Banks; b++) begin : g_pending_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) issued[b] |-> pending_q[b] != '0);
  end

  // a bank answers on one output at a time, and fill-done and readout commands are never held
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rsp_grant & held_grant) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i.hold |-> cmd_i.cmd != DataFillDone && cmd_i.cmd != DataReadout);

  // a fill writes at least one lane
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_i && fill_ready_o |-> fill_i.lanes != '0);
`endif

endmodule
