module tb_data;
  import bxw_pkg::*;
  import atomic_reference::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned FrameWidth = set_width(Cfg) + way_width(Cfg);
  localparam int unsigned Frames = 6;
  localparam int unsigned Beats = beats_per_sector(Cfg);
  localparam int unsigned BeatBits = SectorBits / Beats;
  localparam int unsigned Slots = SectorBits / FillTargetWidth;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned InFlight = 4;

  logic clk;
  logic rst_n;

  logic cmd_valid;
  data_cmd_t cmd;
  logic cmd_almost_full;
  logic fill_valid;
  fill_write_t fill;
  logic fill_ready;
  logic drain_start;
  logic drain_done;
  logic cmd_busy;
  logic wb_valid;
  wb_write_t wb;
  logic wb_ready;
  logic done_valid;
  logic [MaxWbIdWidth-1:0] done_wb;
  logic rsp_valid;
  logic [SmIdWidth-1:0] rsp_sm;
  rsp_t rsp;
  logic rsp_ready;
  logic held_valid;
  logic [MaxHeldIdWidth-1:0] held_index;
  logic [SmIdWidth-1:0] held_sm;
  rsp_t held_rsp;

  bxw_data #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cmd_valid_i         (cmd_valid),
      .cmd_i               (cmd),
      .cmd_almost_full_o   (cmd_almost_full),
      .fill_valid_i        (fill_valid),
      .fill_i              (fill),
      .fill_ready_o        (fill_ready),
      .wb_write_valid_o    (wb_valid),
      .wb_write_o          (wb),
      .wb_write_ready_i    (wb_ready),
      .readout_done_valid_o(done_valid),
      .readout_done_wb_o   (done_wb),
      .drain_start_i       (drain_start),
      .drain_done_o        (drain_done),
      .cmd_busy_o          (cmd_busy),
      .rsp_valid_o         (rsp_valid),
      .rsp_sm_o            (rsp_sm),
      .rsp_o               (rsp),
      .rsp_ready_i         (rsp_ready),
      .held_valid_o        (held_valid),
      .held_index_o        (held_index),
      .held_sm_o           (held_sm),
      .held_rsp_o          (held_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // reference model: sector contents in command order
  logic [SectorBits-1:0] model[Sectors][Frames];
  bit valid[Sectors][Frames];
  bit filling[Sectors][Frames];

  // a dropped sector is refilled only after a drain that began after the drop has ended
  int dropped_at[Sectors][Frames];
  int last_drop;
  int drain_began;
  int drain_done_began;
  bit drain_active;
  int drains;
  logic [FrameWidth-1:0] frame_of[Frames];

  // data_bits is the number of low data bits checked: a sector, an old value or none
  typedef struct {
    rsp_kind_e kind;
    status_e status;
    bit tracked;
    bit hint;
    logic [EpochWidth-1:0] epoch;
    int data_bits;
    logic [SectorBits-1:0] data;
    bit held;
    logic [MaxHeldIdWidth-1:0] held_index;
    int issued;
  } expect_t;

  expect_t expected[int];
  logic [SectorBits-1:0] wb_expected[int];
  int readout_left[int];
  bit done_expected[int];

  int errors;
  int responses;
  int held_responses;
  int hinted_responses;
  int atomic_responses;
  int wb_beats;
  int dones;
  int cycle;
  int max_latency;
  int sent[data_cmd_e];
  int throughs;
  int atomic_ops[AmoFadd+1];

  // traffic knobs, changed per phase
  int ready_percent;
  int command_percent;
  int atomic_percent;
  int hold_percent;
  bit hot;

  function automatic int key(int sm, int tag);
    return sm * 256 + tag;
  endfunction

  function automatic logic [SectorBits-1:0] random_sector();
    logic [SectorBits-1:0] value;
    for (int w = 0; w < SectorBits / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // a free sm and tag pair
  function automatic bit pick_tag(output int sm, output int tag);
    for (int attempt = 0; attempt < 16; attempt++) begin
      sm  = $urandom_range(Cfg.NumSm - 1);
      tag = $urandom_range(255);
      if (!expected.exists(key(sm, tag))) return 1;
    end
    return 0;
  endfunction

  function automatic bit pick_valid(output int sector, output int frame);
    for (int attempt = 0; attempt < 16; attempt++) begin
      sector = $urandom_range(hot ? 1 : Sectors - 1);
      frame  = $urandom_range(hot ? 1 : Frames - 1);
      if (valid[sector][frame]) return 1;
    end
    return 0;
  endfunction

  function automatic void expect_rsp(int sm, int tag, rsp_kind_e kind, status_e status, bit tracked,
                                     int data_bits, logic [SectorBits-1:0] data);
    expected[key(sm, tag)] = '{kind, status, tracked, 0, '0, data_bits, data, 0, '0, cycle};
  endfunction

  // a command with one response may be held
  function automatic void maybe_hold(inout data_cmd_t next, input int sm, input int tag);
    if ($urandom_range(99) >= hold_percent) return;
    next.hold = 1'b1;
    next.held = MaxHeldIdWidth'($urandom);
    expected[key(sm, tag)].held = 1;
    expected[key(sm, tag)].held_index = next.held;
  endfunction

  // atomic on the model: old value out, new value written in command order
  function automatic void make_atomic(inout data_cmd_t next, input int sector, input int frame,
                                      input amo_op_e kind, input amo_size_e width, input int lane,
                                      input longint unsigned argument);
    longint unsigned old;
    longint unsigned compare;
    bit writes;
    next.cmd = DataAtomic;
    next.sector = SectorIdxWidth'(sector);
    next.frame = MaxFrameWidth'(frame_of[frame]);
    next.amo_op = kind;
    next.amo_size = width;
    next.offset = ByteIdxWidth'(width == AmoSize64 ? 8 * lane : 4 * lane);
    next.rsp.kind = RspAtomic;
    atomic_ops[kind]++;
    if (width == AmoSize64) old = model[sector][frame][64*lane+:64];
    else old = model[sector][frame][32*lane+:32];
    compare = $urandom_range(1) ? old : {$urandom, $urandom};
    next.data = random_sector();
    next.data[63:0] = argument;
    next.data[127:64] = compare;
    if (kind == AmoFadd) begin
      model[sector][frame][32*lane+:32] = host_fadd(old[31:0], argument[31:0]);
    end else if (width == AmoSize64) begin
      longint unsigned result;
      writes = reference64(kind, old, argument, compare, result);
      if (writes) model[sector][frame][64*lane+:64] = result;
    end else begin
      int unsigned result;
      writes = reference32(kind, old[31:0], argument[31:0], compare[31:0], result);
      if (writes) model[sector][frame][32*lane+:32] = result;
    end
    expect_rsp(next.sm, next.rsp.tag, RspAtomic, StatusOk, 0, 64, SectorBits'(old));
  endfunction

  function automatic longint unsigned random_operand(amo_op_e kind);
    if (kind == AmoFadd) begin
      int unsigned bits;
      bits = $urandom;
      // mostly ordinary magnitudes, so that chains of adds stay finite
      if ($urandom_range(3) != 0) bits[30:23] = 8'($urandom_range(100, 150));
      return 64'(bits);
    end
    return $urandom_range(3) == 0 ? 64'($urandom_range(3)) : {$urandom, $urandom};
  endfunction

  function automatic void make_random_atomic(inout data_cmd_t next, input int sector,
                                             input int frame);
    amo_op_e   kind;
    amo_size_e width;
    kind  = amo_op_e'($urandom_range(AmoFadd));
    width = kind == AmoFadd ? AmoSize32 : amo_size_e'($urandom_range(1));
    make_atomic(next, sector, frame, kind, width, $urandom_range(width == AmoSize64 ? 3 : 7),
                random_operand(kind));
  endfunction

  // builds one random command and applies it to the model
  function automatic bit make_command(output data_cmd_t next);
    int sm, tag, sector, frame, kind_pick;
    next = '0;
    next.rsp.epoch = {$urandom, $urandom};
    if (!pick_tag(sm, tag)) return 0;
    next.sm = SmIdWidth'(sm);
    next.rsp.tag = ReqTagWidth'(tag);
    kind_pick = $urandom_range(99);

    if (kind_pick < 6) begin
      next.cmd = DataRespond;
      next.sector = SectorIdxWidth'($urandom_range(Sectors - 1));
      next.rsp.kind = RspVictimAck;
      expect_rsp(sm, tag, RspVictimAck, StatusOk, 0, 0, '0);
      maybe_hold(next, sm, tag);
      return 1;
    end
    if (kind_pick < 8) begin
      next.cmd = DataRespond;
      next.sector = SectorIdxWidth'($urandom_range(Sectors - 1));
      next.rsp.kind = RspAtomic;
      next.rsp.status = StatusBadRequest;
      expect_rsp(sm, tag, RspAtomic, StatusBadRequest, 0, 0, '0);
      maybe_hold(next, sm, tag);
      return 1;
    end
    if (kind_pick < 16) return make_fill_done(next);
    if (kind_pick < 21) return make_readout(next);

    if (!pick_valid(sector, frame)) return 0;
    if (kind_pick < 21 + atomic_percent) begin
      make_random_atomic(next, sector, frame);
      maybe_hold(next, sm, tag);
      return 1;
    end
    next.sector = SectorIdxWidth'(sector);
    next.frame  = MaxFrameWidth'(frame_of[frame]);
    next.data   = random_sector();
    if (kind_pick < 55) begin
      next.cmd = DataRead;
      next.rsp.kind = RspReadData;
      next.rsp.tracked = 1'($urandom);
      next.rsp.hint = !next.rsp.tracked && $urandom_range(1);
      expect_rsp(sm, tag, RspReadData, StatusOk, next.rsp.tracked, SectorBits,
                 model[sector][frame]);
      expected[key(sm, tag)].hint  = next.rsp.hint;
      expected[key(sm, tag)].epoch = next.rsp.epoch;
    end else if (kind_pick < 70) begin
      next.cmd = DataWrite;
      next.mask = '1;
      next.rsp.kind = RspWriteAck;
      model[sector][frame] = next.data;
      expect_rsp(sm, tag, RspWriteAck, StatusOk, 0, 0, '0);
    end else if (kind_pick < 78 && make_through(next, sector, frame)) begin
      return 1;
    end else begin
      make_rmw(next, sector, frame);
    end
    maybe_hold(next, sm, tag);
    return 1;
  endfunction

  // system-scope store: the merged sector goes to a write-back entry and nothing is answered
  function automatic bit make_through(inout data_cmd_t next, input int sector, input int frame);
    int wb_entry;
    int start;
    start = $urandom_range(Cfg.WbLines - 1);
    wb_entry = -1;
    for (int i = 0; i < Cfg.WbLines && wb_entry < 0; i++) begin
      int entry;
      entry = (start + i) % Cfg.WbLines;
      if (!readout_left.exists(entry) && !done_expected.exists(entry)) wb_entry = entry;
    end
    if (wb_entry < 0) return 0;
    next.cmd = DataRmw;
    next.through = 1'b1;
    next.sector = SectorIdxWidth'(sector);
    next.frame = MaxFrameWidth'(frame_of[frame]);
    next.data = random_sector();
    next.wb = MaxWbIdWidth'(wb_entry);
    next.rsp.kind = RspWriteAck;
    case ($urandom_range(
        2
    ))
      0: next.mask = '1;
      1: next.mask = '0;
      default: next.mask = {$urandom};
    endcase
    // the hold of a write-through concerns its acknowledge, which the mshr makes
    next.hold = $urandom_range(1);
    next.held = MaxHeldIdWidth'($urandom);
    for (int b = 0; b < SectorBytes; b++) begin
      if (next.mask[b]) model[sector][frame][8*b+:8] = next.data[8*b+:8];
    end
    wb_expected[wb_entry*Sectors+sector] = model[sector][frame];
    readout_left[wb_entry] = 1;
    expected.delete(key(next.sm, next.rsp.tag));
    throughs++;
    return 1;
  endfunction

  function automatic void make_rmw(inout data_cmd_t next, input int sector, input int frame);
    next.cmd = DataRmw;
    next.sector = SectorIdxWidth'(sector);
    next.frame = MaxFrameWidth'(frame_of[frame]);
    next.data = random_sector();
    next.mask = {$urandom};
    next.rsp.kind = RspWriteAck;
    for (int b = 0; b < SectorBytes; b++) begin
      if (next.mask[b]) model[sector][frame][8*b+:8] = next.data[8*b+:8];
    end
    expect_rsp(next.sm, next.rsp.tag, RspWriteAck, StatusOk, 0, 0, '0);
  endfunction

  function automatic bit make_fill_done(inout data_cmd_t next);
    fill_target_t slot;
    int sm, tag, sector, frame;
    bit error;
    if (!pick_valid(sector, frame)) return 0;
    error = $urandom_range(9) == 0;
    next.cmd = DataFillDone;
    next.frame = MaxFrameWidth'(frame_of[frame]);
    next.rsp.kind = RspReadData;
    next.rsp.status = error ? StatusBusError : StatusOk;
    expected.delete(key(next.sm, next.rsp.tag));
    for (int i = 0; i < Slots; i++) begin
      slot = '0;
      if ($urandom_range(2) != 0 && pick_tag(sm, tag)) begin
        sector = $urandom_range(Sectors - 1);
        if (error || valid[sector][frame]) begin
          slot.valid = 1'b1;
          slot.kind = error ? req_kind_e'($urandom_range(2)) : ReqRead;
          slot.tracked = 1'($urandom);
          slot.hint = !slot.tracked && $urandom_range(1);
          slot.system = !slot.tracked && !slot.hint && $urandom_range(1);
          slot.sm = SmIdWidth'(sm);
          slot.tag = ReqTagWidth'(tag);
          slot.sector = SectorIdxWidth'(sector);
          if (error) begin
            expect_rsp(sm, tag,
                       slot.kind == ReqRead ? RspReadData :
                       slot.kind == ReqWrite ? RspWriteAck : RspAtomic,
                       StatusBusError, 0, 0, '0);
          end else begin
            expect_rsp(sm, tag, RspReadData, StatusOk, slot.tracked, SectorBits,
                       model[sector][frame]);
            expected[key(sm, tag)].hint  = slot.hint;
            expected[key(sm, tag)].epoch = next.rsp.epoch;
          end
        end
      end
      next.data[FillTargetWidth*i+:FillTargetWidth] = slot;
    end
    return 1;
  endfunction

  function automatic bit make_readout(inout data_cmd_t next);
    return make_readout_of(next, $urandom_range(Frames - 1), -1);
  endfunction

  // readout of a frame, always including sector wanted when it is not negative
  function automatic bit make_readout_of(inout data_cmd_t next, input int frame, input int wanted);
    int wb_entry;
    int start;
    start = $urandom_range(Cfg.WbLines - 1);
    wb_entry = -1;
    for (int i = 0; i < Cfg.WbLines && wb_entry < 0; i++) begin
      int entry;
      entry = (start + i) % Cfg.WbLines;
      if (!readout_left.exists(entry) && !done_expected.exists(entry)) wb_entry = entry;
    end
    if (wb_entry < 0) return 0;
    next.cmd = DataReadout;
    next.frame = MaxFrameWidth'(frame_of[frame]);
    next.wb = MaxWbIdWidth'(wb_entry);
    next.readout_sectors = '0;
    for (int s = 0; s < Sectors; s++) begin
      if (valid[s][frame] && (s == wanted || $urandom_range(1))) begin
        next.readout_sectors[s] = 1'b1;
        wb_expected[wb_entry*Sectors+s] = model[s][frame];
      end
    end
    expected.delete(key(next.sm, next.rsp.tag));
    if (next.readout_sectors == '0) done_expected[wb_entry] = 1;
    else readout_left[wb_entry] = $countones(next.readout_sectors);
    return 1;
  endfunction

  // tag pipeline stand-in: stops within four commands of seeing the flag
  int   after_flag;
  logic almost_full_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) almost_full_seen <= 1'b0;
    else almost_full_seen <= cmd_almost_full;
  end

  task automatic drive_command();
    data_cmd_t next;
    cmd_valid <= 1'b0;
    if (almost_full_seen) begin
      if (after_flag >= InFlight) return;
    end else begin
      after_flag = 0;
    end
    if ($urandom_range(99) >= command_percent) return;
    if (!make_command(next)) return;
    if (almost_full_seen) after_flag++;
    sent[next.cmd]++;
    cmd <= next;
    cmd_valid <= 1'b1;
  endtask

  // fill source: one sector at a time, beat by beat
  int fill_sector;
  int fill_frame;
  int fill_beat;
  logic [SectorBits-1:0] fill_value;

  bit fills_on;
  logic fill_taken;

  always @(posedge clk) fill_taken <= fill_valid && fill_ready;

  task automatic drive_fill();
    if (!fills_on && !fill_valid) return;
    if (fill_valid && fill_taken) begin
      fill_beat++;
      if (fill_beat == Beats) begin
        fill_valid <= 1'b0;
        filling[fill_sector][fill_frame] = 0;
        valid[fill_sector][fill_frame]   = 1;
        model[fill_sector][fill_frame]   = fill_value;
        return;
      end
    end else if (fill_valid) begin
      return;
    end else begin
      int sector, frame;
      sector = $urandom_range(Sectors - 1);
      frame  = $urandom_range(Frames - 1);
      if (valid[sector][frame] || $urandom_range(3) != 0) return;
      if (dropped_at[sector][frame] >= drain_done_began) return;
      fill_sector = sector;
      fill_frame = frame;
      fill_beat = 0;
      fill_value = random_sector();
      filling[sector][frame] = 1;
    end
    fill_valid  <= 1'b1;
    fill.frame  <= MaxFrameWidth'(frame_of[fill_frame]);
    fill.sector <= SectorIdxWidth'(fill_sector);
    fill.lanes  <= Beats == 1 ? 2'b11 : 2'b01 << fill_beat;
    // the half that a beat does not write carries noise
    fill.data   <= Beats == 1 ? fill_value : random_sector();
    if (Beats > 1)
      fill.data[BeatBits*fill_beat+:BeatBits] <= fill_value[BeatBits*fill_beat+:BeatBits];
  endtask

  // a sector is dropped now and then so that fills keep coming
  task automatic evict_some();
    int sector, frame;
    sector = $urandom_range(Sectors - 1);
    frame  = $urandom_range(Frames - 1);
    if (!filling[sector][frame] && valid[sector][frame] && $urandom_range(199) == 0) begin
      valid[sector][frame] = 0;
      dropped_at[sector][frame] = cycle;
      last_drop = cycle;
    end
  endtask

  // response and write-back checks
  int response_cycle[int];

  function automatic void check_response(logic [SmIdWidth-1:0] sm, rsp_t got, bit on_held,
                                         logic [MaxHeldIdWidth-1:0] index);
    int k;
    string port;
    expect_t want;
    k = key(sm, got.tag);
    port = on_held ? "held" : "response";
    responses++;
    if (!expected.exists(k)) begin
      fail($sformatf("unexpected %s sm %0d tag %0d", port, sm, got.tag));
      return;
    end
    want = expected[k];
    if (got.kind != want.kind || got.status != want.status)
      fail($sformatf(
           "%s sm %0d tag %0d kind %0d status %0d, expected %0d %0d",
           port,
           sm,
           got.tag,
           got.kind,
           got.status,
           want.kind,
           want.status
           ));
    if (on_held != want.held)
      fail($sformatf("sm %0d tag %0d left on the %s port", sm, got.tag, port));
    if (on_held && index != want.held_index)
      fail($sformatf(
           "sm %0d tag %0d held index %0d, expected %0d", sm, got.tag, index, want.held_index));
    if (got.tracked != want.tracked || got.hint != want.hint)
      fail($sformatf(
           "sm %0d tag %0d tracked %0d hint %0d, expected %0d %0d",
           sm,
           got.tag,
           got.tracked,
           got.hint,
           want.tracked,
           want.hint
           ));
    if (want.hint && got.epoch !== want.epoch)
      fail($sformatf("sm %0d tag %0d epoch %h, expected %h", sm, got.tag, got.epoch, want.epoch));
    if (want.data_bits == SectorBits && got.data !== want.data)
      fail($sformatf("sm %0d tag %0d read data differs", sm, got.tag));
    if (want.data_bits == 64 && got.data[63:0] !== want.data[63:0])
      fail($sformatf(
           "sm %0d tag %0d old value %h, expected %h", sm, got.tag, got.data[63:0], want.data[63:0]
           ));
    if (cycle - want.issued > max_latency && ready_percent == 100 && !hot)
      max_latency = cycle - want.issued;
    if (on_held) held_responses++;
    if (want.hint) hinted_responses++;
    if (want.data_bits == 64) atomic_responses++;
    response_cycle[k] = cycle;
    expected.delete(k);
  endfunction

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) check_response(rsp_sm, rsp, 0, '0);
    if (rst_n && held_valid) check_response(held_sm, held_rsp, 1, held_index);
    if (rst_n && wb_valid && wb_ready) begin
      int k;
      k = wb.wb * Sectors + wb.sector;
      wb_beats++;
      if (!wb_expected.exists(k)) begin
        fail($sformatf("unexpected readout wb %0d sector %0d", wb.wb, wb.sector));
      end else begin
        if (wb.data !== wb_expected[k])
          fail($sformatf("readout wb %0d sector %0d differs", wb.wb, wb.sector));
        wb_expected.delete(k);
        readout_left[wb.wb]--;
        if (readout_left[wb.wb] == 0) begin
          readout_left.delete(wb.wb);
          done_expected[wb.wb] = 1;
        end
      end
    end
    if (rst_n && done_valid) begin
      dones++;
      if (!done_expected.exists(done_wb)) fail($sformatf("unexpected readout done %0d", done_wb));
      else done_expected.delete(done_wb);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_active = 0;
      drain_start <= 1'b0;
    end else begin
      if (drain_start) begin
        if (drain_active) fail("drain started while one runs");
        drain_active = 1;
        drain_began  = cycle;
      end
      if (drain_done) begin
        if (!drain_active) fail("drain done without a drain");
        drain_active     = 0;
        drain_done_began = drain_began;
        drains++;
      end
      drain_start <= !drain_active && last_drop >= drain_began;
    end
  end

  task automatic reset_model();
    last_drop        = -1;
    drain_began      = -1;
    drain_done_began = -1;
    drain_active     = 0;
    drain_start      = 1'b0;
    expected.delete();
    wb_expected.delete();
    readout_left.delete();
    done_expected.delete();
    for (int s = 0; s < Sectors; s++) begin
      for (int f = 0; f < Frames; f++) begin
        valid[s][f]      = 0;
        filling[s][f]    = 0;
        dropped_at[s][f] = -2;
      end
    end
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      cycle++;
      rsp_ready = $urandom_range(99) < ready_percent;
      wb_ready  = $urandom_range(99) < ready_percent;
      drive_command();
      drive_fill();
      evict_some();
    end
  endtask

  task automatic drain();
    @(posedge clk);
    #1;
    cycle++;
    cmd_valid <= 1'b0;
    command_percent = 0;
    repeat (400) begin
      @(posedge clk);
      #1;
      cycle++;
      rsp_ready = 1'b1;
      wb_ready  = 1'b1;
      drive_fill();
    end
  endtask

  task automatic check_drained(string phase);
    if (expected.size() != 0) fail($sformatf("%s: %0d responses missing", phase, expected.size()));
    foreach (expected[k]) begin
      $display("missing sm %0d tag %0d kind %0d status %0d issued in cycle %0d", k / 256, k % 256,
               expected[k].kind, expected[k].status, expected[k].issued);
    end
    if (wb_expected.size() != 0)
      fail($sformatf("%s: %0d readout sectors missing", phase, wb_expected.size()));
    if (done_expected.size() != 0 || readout_left.size() != 0)
      fail($sformatf("%s: readout done missing", phase));
  endtask

  // single read on an idle unit
  task automatic latency_probe();
    data_cmd_t next;
    int sector, frame, start;
    while (!pick_valid(sector, frame)) run(1);
    fills_on = 0;
    drain();
    next = '0;
    next.cmd = DataRead;
    next.sector = SectorIdxWidth'(sector);
    next.frame = MaxFrameWidth'(frame_of[frame]);
    next.sm = 1;
    next.rsp.tag = 8'd7;
    next.rsp.kind = RspReadData;
    expect_rsp(1, 7, RspReadData, StatusOk, 0, SectorBits, model[sector][frame]);
    @(posedge clk);
    #1;
    cmd <= next;
    cmd_valid <= 1'b1;
    start = 0;
    @(posedge clk);
    #1;
    cmd_valid <= 1'b0;
    while (!rsp_valid && start < 20) begin
      @(posedge clk);
      #1;
      start++;
    end
    $display("idle read latency: %0d cycles from command to response valid", start + 1);
    if (start + 1 > 3) fail($sformatf("idle read latency %0d above 3", start + 1));
    fills_on = 1;
    drain();
  endtask

  // tag pipeline stand-in for directed sequences: one command a cycle
  task automatic send(data_cmd_t next);
    forever begin
      @(posedge clk);
      #1;
      cycle++;
      rsp_ready = 1'b1;
      wb_ready  = 1'b1;
      if (!almost_full_seen) after_flag = 0;
      if (!almost_full_seen || after_flag < InFlight) break;
      cmd_valid <= 1'b0;
    end
    if (almost_full_seen) after_flag++;
    sent[next.cmd]++;
    cmd <= next;
    cmd_valid <= 1'b1;
  endtask

  task automatic pause(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      cycle++;
      cmd_valid <= 1'b0;
    end
  endtask

  function automatic bit fresh(output data_cmd_t next);
    int sm, tag;
    next = '0;
    next.rsp.epoch = {$urandom, $urandom};
    if (!pick_tag(sm, tag)) return 0;
    next.sm = SmIdWidth'(sm);
    next.rsp.tag = ReqTagWidth'(tag);
    return 1;
  endfunction

  task automatic settle_on_sector(output int sector, output int frame);
    fills_on = 1;
    while (!pick_valid(sector, frame)) run(1);
    fills_on = 0;
    drain();
  endtask

  // Same-sector stream, one command a cycle: an integer atomic of one kind,
  // every integer kind in turn (Integers) or masked stores (Stores). Integer
  // and store streams must answer one per cycle.
  localparam int Integers = -1;
  localparam int Stores = -2;

  task automatic sector_stream(string name, int choice, amo_size_e width, int count);
    data_cmd_t next;
    int sector, frame, lane, first, last;
    int keys[$];
    amo_op_e kind;
    settle_on_sector(sector, frame);
    lane = $urandom_range(width == AmoSize64 ? 3 : 7);
    for (int n = 0; n < count; n++) begin
      // distinct tags, so that every response of the stream is timed
      void'(fresh(next));
      next.sm = SmIdWidth'(n % Cfg.NumSm);
      next.rsp.tag = ReqTagWidth'(n / Cfg.NumSm);
      if (expected.exists(key(next.sm, next.rsp.tag))) fail("stream tag in use");
      if (choice == Stores) begin
        make_rmw(next, sector, frame);
      end else begin
        kind = choice == Integers ? amo_op_e'(n % AmoFadd) : amo_op_e'(choice);
        make_atomic(next, sector, frame, kind, width, lane, random_operand(kind));
      end
      keys.push_back(key(next.sm, next.rsp.tag));
      response_cycle.delete(key(next.sm, next.rsp.tag));
      send(next);
    end
    pause(1);
    drain();
    check_drained(name);
    first = 32'h7fff_ffff;
    last  = 0;
    foreach (keys[i]) begin
      if (!response_cycle.exists(keys[i])) continue;
      if (response_cycle[keys[i]] < first) first = response_cycle[keys[i]];
      if (response_cycle[keys[i]] > last) last = response_cycle[keys[i]];
    end
    $display("%s: %0d responses in %0d cycles", name, count, last - first + 1);
    if (choice != AmoFadd && last - first + 1 != count)
      fail($sformatf("%s: %0d responses took %0d cycles", name, count, last - first + 1));
    fills_on = 1;
  endtask

  // two commands on one sector, the second a given number of cycles after the first
  typedef enum int {
    StepRead,
    StepWrite,
    StepRmw,
    StepAtomic,
    StepFadd,
    StepThrough,
    StepReadout
  } step_e;

  function automatic void make_step(inout data_cmd_t next, input step_e step, input int sector,
                                    input int frame);
    unique case (step)
      StepRead: begin
        next.cmd = DataRead;
        next.sector = SectorIdxWidth'(sector);
        next.frame = MaxFrameWidth'(frame_of[frame]);
        next.rsp.kind = RspReadData;
        expect_rsp(next.sm, next.rsp.tag, RspReadData, StatusOk, 0, SectorBits,
                   model[sector][frame]);
      end
      StepWrite: begin
        next.cmd = DataWrite;
        next.sector = SectorIdxWidth'(sector);
        next.frame = MaxFrameWidth'(frame_of[frame]);
        next.data = random_sector();
        next.mask = '1;
        next.rsp.kind = RspWriteAck;
        model[sector][frame] = next.data;
        expect_rsp(next.sm, next.rsp.tag, RspWriteAck, StatusOk, 0, 0, '0);
      end
      StepRmw: make_rmw(next, sector, frame);
      StepAtomic: begin
        amo_op_e   kind;
        amo_size_e width;
        kind  = amo_op_e'($urandom_range(AmoCas));
        width = amo_size_e'($urandom_range(1));
        make_atomic(next, sector, frame, kind, width, $urandom_range(width == AmoSize64 ? 3 : 7),
                    random_operand(kind));
      end
      StepFadd: begin
        longint unsigned argument;
        argument = random_operand(AmoFadd);
        make_atomic(next, sector, frame, AmoFadd, AmoSize32, $urandom_range(7), argument);
      end
      StepThrough: begin
        if (!make_through(next, sector, frame)) fail("no free write-back entry");
        return;
      end
      default: begin
        if (!make_readout_of(next, frame, sector)) fail("no free write-back entry");
        return;
      end
    endcase
    maybe_hold(next, next.sm, next.rsp.tag);
  endfunction

  task automatic back_to_back();
    data_cmd_t next;
    int sector, frame;
    settle_on_sector(sector, frame);
    for (int first = StepRead; first <= StepReadout; first++) begin
      for (int second = StepRead; second <= StepReadout; second++) begin
        for (int gap = 0; gap < 5; gap++) begin
          if (!fresh(next)) fail("no free tag");
          make_step(next, step_e'(first), sector, frame);
          send(next);
          if (gap != 0) pause(gap);
          if (!fresh(next)) fail("no free tag");
          make_step(next, step_e'(second), sector, frame);
          send(next);
          pause($urandom_range(3));
        end
        if (readout_left.size() + done_expected.size() > Cfg.WbLines / 2) begin
          drain();
        end
      end
    end
    pause(1);
    drain();
    check_drained("back to back");
    fills_on = 1;
  endtask

  // single atomic on an idle unit
  task automatic atomic_latency_probe();
    data_cmd_t next;
    int sector, frame, start;
    settle_on_sector(sector, frame);
    if (!fresh(next)) fail("no free tag");
    make_atomic(next, sector, frame, AmoAdd, AmoSize32, 0, 64'd1);
    send(next);
    start = 0;
    @(posedge clk);
    #1;
    cycle++;
    cmd_valid <= 1'b0;
    while (!rsp_valid && start < 20) begin
      @(posedge clk);
      #1;
      cycle++;
      start++;
    end
    $display("idle atomic latency: %0d cycles from command to response valid", start + 1);
    if (start + 1 > 3) fail($sformatf("idle atomic latency %0d above 3", start + 1));
    drain();
    fills_on = 1;
  endtask

  initial begin
    int seed;
    // +seed=N reseeds, otherwise the simulator's own seed stands
    seed = -1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("build with %0d SMs and %0d-bit AXI beats, seed %0d", Cfg.NumSm, Cfg.AxiDataWidth,
             seed);
    errors = 0;
    cycle = 0;
    max_latency = 0;
    hot = 0;
    fills_on = 1;
    atomic_percent = 10;
    hold_percent = 15;
    held_responses = 0;
    hinted_responses = 0;
    atomic_responses = 0;
    for (int f = 0; f < Frames; f++) frame_of[f] = FrameWidth'($urandom);
    for (int f = 1; f < Frames; f++) begin
      for (int g = 0; g < f; g++) if (frame_of[f] == frame_of[g]) frame_of[f] = frame_of[f] + 1'b1;
    end
    cmd_valid = 1'b0;
    cmd = '0;
    fill_valid = 1'b0;
    fill = '0;
    rsp_ready = 1'b0;
    wb_ready = 1'b0;
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // fill up, then mixed traffic with full readiness
    ready_percent   = 100;
    command_percent = 70;
    run(Cycles / 4);
    latency_probe();

    // backpressure from the router and the write-back buffer
    ready_percent   = 30;
    command_percent = 90;
    run(Cycles / 4);
    drain();
    check_drained("backpressure");

    // back-to-back merges and atomics on two frames
    hot = 1;
    ready_percent = 90;
    command_percent = 100;
    atomic_percent = 25;
    run(Cycles / 4);
    drain();
    check_drained("hot frames");
    hot = 0;
    atomic_percent = 10;

    // same-sector streams and every ordered pair of accesses to one sector
    ready_percent = 100;
    atomic_latency_probe();
    sector_stream("32-bit add stream", AmoAdd, AmoSize32, 64);
    sector_stream("64-bit add stream", AmoAdd, AmoSize64, 64);
    sector_stream("32-bit integer mix stream", Integers, AmoSize32, 80);
    sector_stream("64-bit integer mix stream", Integers, AmoSize64, 80);
    sector_stream("masked store stream", Stores, AmoSize32, 64);
    sector_stream("fp add stream", AmoFadd, AmoSize32, 40);
    back_to_back();

    // reset under traffic, then traffic from the first cycle after it
    ready_percent   = 60;
    command_percent = 80;
    run(Cycles / 8);
    rst_n = 1'b0;
    cmd_valid  <= 1'b0;
    fill_valid <= 1'b0;
    reset_model();
    @(posedge clk);
    if (rsp_valid || held_valid || wb_valid || fill_ready || done_valid || cmd_almost_full)
      fail("outputs active in reset");
    #1 rst_n = 1'b1;
    run(Cycles / 8);
    drain();
    check_drained("after reset");

    $display("commands: read %0d write %0d rmw %0d respond %0d atomic %0d filldone %0d readout %0d",
             sent[DataRead], sent[DataWrite], sent[DataRmw], sent[DataRespond], sent[DataAtomic],
             sent[DataFillDone], sent[DataReadout]);
    $display("responses %0d, readout sectors %0d, readout done %0d, errors %0d", responses,
             wb_beats, dones, errors);
    $display("held responses %0d, hinted reads %0d, atomic results %0d", held_responses,
             hinted_responses, atomic_responses);
    $display("longest response time with the router always ready: %0d cycles", max_latency);
    $display("drains %0d", drains);
    $display("write-throughs %0d", throughs);
    if (responses < 1000 || wb_beats < 100 || dones < 50) fail("too little traffic checked");
    if (throughs < 100) fail("too few write-throughs checked");
    if (held_responses < 100 || hinted_responses < 100 || atomic_responses < 1000)
      fail("too few held, hinted or atomic responses checked");
    foreach (atomic_ops[k]) begin
      if (atomic_ops[k] == 0) fail($sformatf("atomic operation %0d never sent", k));
    end
    if (errors != 0) $fatal(1, "FAILED");
    $display("PASSED");
    $finish;
  end

endmodule
