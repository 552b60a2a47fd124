module bxw_binv_held
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type rsp_t = bxw_pkg::rsp_t,
    localparam int unsigned SlotWidth = $clog2(Cfg.HeldResps),
    localparam int unsigned JobIndexWidth = $clog2(Cfg.Jobs)
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // slot taken at t3
    input logic                     hold_valid_i,
    input logic [    SlotWidth-1:0] hold_slot_i,
    input logic                     hold_read_i,
    input logic [JobIndexWidth-1:0] hold_job_i,

    // job life
    input logic                     freed_valid_i,
    input logic [JobIndexWidth-1:0] freed_index_i,
    input logic                     retired_valid_i,
    input logic [JobIndexWidth-1:0] retired_index_i,

    // responses from the data banks
    input logic                 held_valid_i,
    input logic [SlotWidth-1:0] held_slot_i,
    input logic [SmIdWidth-1:0] held_sm_i,
    input rsp_t                 held_rsp_i,

    // released responses
    output logic                 rsp_valid_o,
    output logic [SmIdWidth-1:0] rsp_sm_o,
    output rsp_t                 rsp_o,
    input  logic                 rsp_ready_i,

    // offers
    output logic [SlotWidth-1:0] slot_index_o,
    output logic                 slot_ok_o,
    output logic                 read_hold_ok_o,
    output logic                 target_hold_ok_o,

    output logic credit_return_o,
    output logic read_released_o
);

  localparam int unsigned Slots = Cfg.HeldResps;
  localparam int unsigned Buffers = Cfg.ReadHolds;
  localparam int unsigned BufferWidth = (Buffers > 1) ? $clog2(Buffers) : 1;
  localparam int unsigned ReadCountWidth = $clog2(Buffers + 1);
  localparam int unsigned ReadMargin = 8;
  localparam int unsigned TargetMargin = 4;
  localparam int unsigned UpperDataWidth = SectorBits - AmoOperandWidth;

  // every slot keeps what a store acknowledge or an atomic result needs, and
  // a read slot also owns one of the buffers for the rest of the sector
  typedef struct packed {
    logic [SmIdWidth-1:0]       sm;
    rsp_kind_e                  kind;
    status_e                    status;
    logic [ReqTagWidth-1:0]     tag;
    logic                       tracked;
    logic                       hint;
    logic [AmoOperandWidth-1:0] lower_data;
  } slot_word_t;

  typedef struct packed {
    logic [UpperDataWidth-1:0] upper_data;
    logic [EpochWidth-1:0]     epoch;
  } buffer_word_t;

  localparam int unsigned SlotWordWidth = $bits(slot_word_t);
  localparam int unsigned BufferWordWidth = $bits(buffer_word_t);

  if (Buffers < ReadMargin || Slots < Cfg.IssueCredits + Cfg.ReadHolds) begin : gen_parameter_check
    $error("bxw_binv_held: too few held slots or read buffers for the offered margins");
  end

  function automatic logic [SlotWidth-1:0] first_free_slot(logic [Slots-1:0] used);
    logic [SlotWidth-1:0] index;
    index = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (!used[i]) begin
        index = SlotWidth'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [BufferWidth-1:0] first_free_buffer(logic [Buffers-1:0] used);
    logic [BufferWidth-1:0] index;
    index = '0;
    for (int i = Buffers - 1; i >= 0; i--) begin
      if (!used[i]) begin
        index = BufferWidth'(i);
      end
    end
    return index;
  endfunction

  // slot state
  logic         [          Slots-1:0] used_q;
  logic         [          Slots-1:0] read_q;
  logic         [          Slots-1:0] arrived_q;
  logic         [          Slots-1:0] gone_q;
  logic         [          Slots-1:0] picked_q;
  logic         [  JobIndexWidth-1:0] job_q               [Slots];
  logic         [    BufferWidth-1:0] buffer_q            [Slots];
  logic         [        Buffers-1:0] buffer_used_q;
  logic         [ ReadCountWidth-1:0] read_used_q;

  // offers
  logic         [      SlotWidth-1:0] slot_index_q;
  logic                               slot_ok_q;
  logic         [    BufferWidth-1:0] buffer_index_q;
  logic                               buffer_ok_q;
  logic                               read_hold_ok_q;
  logic                               target_hold_ok_q;

  // release pipeline
  logic                               pick_valid_q;
  logic         [      SlotWidth-1:0] pick_slot_q;
  logic                               pick_read_q;
  logic         [    BufferWidth-1:0] pick_buffer_q;
  logic                               out_valid_q;
  logic         [      SlotWidth-1:0] out_slot_q;
  logic                               out_read_q;
  logic         [    BufferWidth-1:0] out_buffer_q;
  logic                               credit_return_q;
  logic                               read_released_q;

  logic         [          Slots-1:0] releasable;
  logic         [          Slots-1:0] grant;
  logic         [      SlotWidth-1:0] grant_slot;
  logic                               out_move;
  logic                               pick_move;
  logic                               pick_take;
  logic                               read_now;
  logic                               handshake;
  logic                               read_freed;
  logic                               hold_buffer;
  logic         [          Slots-1:0] hold_onehot;
  logic         [          Slots-1:0] free_onehot;
  logic         [          Slots-1:0] used_kept;
  logic         [          Slots-1:0] used_taken;
  logic         [        Buffers-1:0] buffer_free_onehot;
  logic         [        Buffers-1:0] buffer_kept;
  logic         [        Buffers-1:0] buffer_taken;
  logic         [ ReadCountWidth-1:0] read_kept;
  logic         [ ReadCountWidth-1:0] read_taken;
  logic         [    BufferWidth-1:0] arrival_buffer;
  logic         [    BufferWidth-1:0] pick_buffer;
  logic                               arrival_read;
  logic                               pick_read;
  logic         [      SlotWidth-1:0] slot_first_kept;
  logic         [      SlotWidth-1:0] slot_first_taken;
  logic         [    BufferWidth-1:0] buffer_first_kept;
  logic         [    BufferWidth-1:0] buffer_first_taken;
  slot_word_t                         arrival_slot_word;
  buffer_word_t                       arrival_buffer_word;
  logic         [  SlotWordWidth-1:0] slot_rdata;
  logic         [BufferWordWidth-1:0] buffer_rdata;
  slot_word_t                         out_slot_word;
  buffer_word_t                       out_buffer_word;

  // release choice
  assign releasable = used_q & arrived_q & gone_q & ~picked_q;
  assign handshake  = out_valid_q && rsp_ready_i;
  assign out_move   = !out_valid_q || rsp_ready_i;
  assign read_now   = pick_valid_q && out_move;
  assign pick_move  = !pick_valid_q || out_move;
  assign pick_take  = pick_move && (releasable != '0);
  assign read_freed = handshake && out_read_q;

  bxw_rr_arb #(
      .Requesters(Slots)
  ) u_release (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (releasable),
      .grant_o      (grant),
      .grant_index_o(grant_slot),
      .advance_i    (pick_move)
  );

  // allocation and release masks
  assign hold_buffer = hold_valid_i && hold_read_i;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      hold_onehot[slot] = hold_valid_i && hold_slot_i == SlotWidth'(slot);
      free_onehot[slot] = handshake && out_slot_q == SlotWidth'(slot);
    end
    for (int unsigned buffer = 0; buffer < Buffers; buffer++) begin
      buffer_free_onehot[buffer] = read_freed && out_buffer_q == BufferWidth'(buffer);
    end
  end

  // the hold arrives late from t3, so both outcomes of each offer are formed ahead of it
  assign used_kept    = used_q & ~free_onehot;
  assign used_taken   = used_kept | (Slots'(1) << slot_index_q);
  assign buffer_kept  = buffer_used_q & ~buffer_free_onehot;
  assign buffer_taken = buffer_kept | (Buffers'(1) << buffer_index_q);
  assign read_kept    = read_used_q - ReadCountWidth'(read_freed);
  assign read_taken   = read_kept + 1'b1;
  assign slot_first_kept    = first_free_slot(used_kept);
  assign slot_first_taken   = first_free_slot(used_taken);
  assign buffer_first_kept  = first_free_buffer(buffer_kept);
  assign buffer_first_taken = first_free_buffer(buffer_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q           <= '0;
      read_q           <= '0;
      arrived_q        <= '0;
      gone_q           <= '0;
      picked_q         <= '0;
      buffer_used_q    <= '0;
      read_used_q      <= '0;
      slot_index_q     <= '0;
      slot_ok_q        <= 1'b1;
      buffer_index_q   <= '0;
      buffer_ok_q      <= 1'b1;
      read_hold_ok_q   <= 1'b1;
      target_hold_ok_q <= 1'b1;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (hold_onehot[slot]) begin
          read_q[slot]    <= hold_read_i;
          arrived_q[slot] <= 1'b0;
          gone_q[slot]    <= 1'b0;
        end else if (free_onehot[slot]) begin
          arrived_q[slot] <= 1'b0;
          gone_q[slot]    <= 1'b0;
        end else begin
          if (held_valid_i && held_slot_i == SlotWidth'(slot)) begin
            arrived_q[slot] <= 1'b1;
          end
          // read slots follow the job to its free, store slots to its return
          // to the free list, so a returned issue credit always finds a job
          if (used_q[slot] && read_q[slot] && freed_valid_i && job_q[slot] == freed_index_i) begin
            gone_q[slot] <= 1'b1;
          end
          if (used_q[slot] && !read_q[slot] && retired_valid_i && job_q[slot] == retired_index_i) begin
            gone_q[slot] <= 1'b1;
          end
        end
      end
      used_q <= hold_valid_i ? used_kept | hold_onehot : used_kept;
      picked_q <= (picked_q & ~free_onehot) | (pick_take ? grant : '0);

      buffer_used_q <= hold_buffer ? buffer_taken : buffer_kept;
      read_used_q <= hold_buffer ? read_taken : read_kept;

      slot_index_q <= hold_valid_i ? slot_first_taken : slot_first_kept;
      slot_ok_q <= hold_valid_i ? used_taken != '1 : used_kept != '1;
      buffer_index_q <= hold_buffer ? buffer_first_taken : buffer_first_kept;
      buffer_ok_q <= hold_buffer ? buffer_taken != '1 : buffer_kept != '1;
      read_hold_ok_q   <= hold_buffer ? 32'(read_taken) + ReadMargin <= Buffers :
          32'(read_kept) + ReadMargin <= Buffers;
      target_hold_ok_q <= hold_buffer ? 32'(read_taken) + TargetMargin <= Buffers :
          32'(read_kept) + TargetMargin <= Buffers;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (hold_onehot[slot]) begin
        job_q[slot]    <= hold_job_i;
        buffer_q[slot] <= buffer_index_q;
      end
    end
  end

  // response storage
  // slots are selected by comparison, so a pool that is not a power of two
  // has no index past its end to decode
  always_comb begin
    arrival_read   = 1'b0;
    arrival_buffer = '0;
    pick_read      = 1'b0;
    pick_buffer    = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (held_slot_i == SlotWidth'(slot)) begin
        arrival_read   = read_q[slot];
        arrival_buffer = buffer_q[slot];
      end
      if (grant[slot]) begin
        pick_read   = read_q[slot];
        pick_buffer = buffer_q[slot];
      end
    end
  end

  always_comb begin
    arrival_slot_word.sm           = held_sm_i;
    arrival_slot_word.kind         = held_rsp_i.kind;
    arrival_slot_word.status       = held_rsp_i.status;
    arrival_slot_word.tag          = held_rsp_i.tag;
    arrival_slot_word.tracked      = held_rsp_i.tracked;
    arrival_slot_word.hint         = held_rsp_i.hint;
    arrival_slot_word.lower_data   = held_rsp_i.data[AmoOperandWidth-1:0];
    arrival_buffer_word.upper_data = held_rsp_i.data[SectorBits-1:AmoOperandWidth];
    arrival_buffer_word.epoch      = held_rsp_i.epoch;
  end

  bxw_ram_1r1w #(
      .Depth(1 << SlotWidth),
      .Width(SlotWordWidth)
  ) u_slot_words (
      .clk_i    (clk_i),
      .re_i     (read_now),
      .raddr_i  (pick_slot_q),
      .rdata_o  (slot_rdata),
      .we_i     (held_valid_i),
      .lane_we_i(1'b1),
      .waddr_i  (held_slot_i),
      .wdata_i  (arrival_slot_word)
  );

  bxw_ram_1r1w #(
      .Depth(1 << BufferWidth),
      .Width(BufferWordWidth)
  ) u_buffer_words (
      .clk_i    (clk_i),
      .re_i     (read_now && pick_read_q),
      .raddr_i  (pick_buffer_q),
      .rdata_o  (buffer_rdata),
      .we_i     (held_valid_i && arrival_read),
      .lane_we_i(1'b1),
      .waddr_i  (arrival_buffer),
      .wdata_i  (arrival_buffer_word)
  );

  // release pipeline: pick, then the ram word on the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q    <= 1'b0;
      out_valid_q     <= 1'b0;
      credit_return_q <= 1'b0;
      read_released_q <= 1'b0;
    end else begin
      if (pick_move) begin
        pick_valid_q <= pick_take;
      end
      if (out_move) begin
        out_valid_q <= pick_valid_q;
      end
      credit_return_q <= handshake && !out_read_q;
      read_released_q <= read_freed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_take) begin
      pick_slot_q   <= grant_slot;
      pick_read_q   <= pick_read;
      pick_buffer_q <= pick_buffer;
    end
    if (read_now) begin
      out_slot_q   <= pick_slot_q;
      out_read_q   <= pick_read_q;
      out_buffer_q <= pick_buffer_q;
    end
  end

  assign out_slot_word   = slot_word_t'(slot_rdata);
  assign out_buffer_word = buffer_word_t'(buffer_rdata);

  // a store slot has no buffer, so the rest of its response reads as zero
  always_comb begin
    rsp_o                           = '0;
    rsp_o.kind                      = out_slot_word.kind;
    rsp_o.status                    = out_slot_word.status;
    rsp_o.tag                       = out_slot_word.tag;
    rsp_o.tracked                   = out_slot_word.tracked;
    rsp_o.hint                      = out_slot_word.hint;
    rsp_o.data[AmoOperandWidth-1:0] = out_slot_word.lower_data;
    if (out_read_q) begin
      rsp_o.data[SectorBits-1:AmoOperandWidth] = out_buffer_word.upper_data;
      rsp_o.epoch = out_buffer_word.epoch;
    end
  end

  assign rsp_valid_o      = out_valid_q;
  assign rsp_sm_o         = out_slot_word.sm;
  assign slot_index_o     = slot_index_q;
  assign slot_ok_o        = slot_ok_q;
  assign read_hold_ok_o   = read_hold_ok_q;
  assign target_hold_ok_o = target_hold_ok_q;
  assign credit_return_o  = credit_return_q;
  assign read_released_o  = read_released_q;

`ifndef SYNTHESIS
  // store holds taken and credits returned since reset
  int unsigned                       store_holds_q;
  int unsigned                       credits_q;
  logic        [ ReadCountWidth-1:0] read_slots;
  logic        [$clog2(Slots+1)-1:0] store_slots;

  assign read_slots  = ReadCountWidth'($countones(used_q & read_q));
  assign store_slots = ($clog2(Slots + 1))'($countones(used_q & ~read_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_holds_q <= 0;
      credits_q     <= 0;
    end else begin
      store_holds_q <= store_holds_q + 32'(hold_valid_i && !hold_read_i);
      credits_q     <= credits_q + 32'(credit_return_o);
    end
  end

  // a response whose job was freed leaves within this many cycles with rsp_ready high,
  // which covers the return of a store job to the free list and every other slot ahead
  localparam int unsigned ReleaseBound = Slots + 7;

  logic [Slots-1:0] job_freed_q;
  int unsigned release_wait_q[Slots];
  logic release_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_freed_q <= '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        release_wait_q[slot] <= 0;
      end
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (hold_onehot[slot]) begin
          job_freed_q[slot]    <= 1'b0;
          release_wait_q[slot] <= 0;
        end else begin
          if (freed_valid_i && job_q[slot] == freed_index_i) begin
            job_freed_q[slot] <= 1'b1;
          end
          if (used_q[slot] && arrived_q[slot] && job_freed_q[slot] && rsp_ready_i) begin
            release_wait_q[slot] <= release_wait_q[slot] + 1;
          end
        end
      end
    end
  end

  always_comb begin
    release_late = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (used_q[slot] && release_wait_q[slot] >= ReleaseBound) begin
        release_late = 1'b1;
      end
    end
  end

  a_release_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !release_late)
  else $error("bxw_binv_held: a response waited %0d cycles after its job was freed", ReleaseBound);

  a_hold_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_valid_i |-> slot_ok_q && hold_slot_i == slot_index_q && !used_q[hold_slot_i])
  else $error("bxw_binv_held: hold did not take the offered free slot");

  a_hold_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_buffer |-> buffer_ok_q && !buffer_used_q[buffer_index_q])
  else $error("bxw_binv_held: read hold with every read buffer in use");

  a_read_class_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(read_slots) <= Cfg.ReadHolds)
  else $error("bxw_binv_held: %0d read slots in use", $sampled(read_slots));

  a_store_class_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(store_slots) <= Cfg.IssueCredits)
  else $error("bxw_binv_held: %0d store slots in use", $sampled(store_slots));

  a_read_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_used_q == read_slots && 32'($countones(
      buffer_used_q
  )) == 32'(read_slots))
  else $error("bxw_binv_held: read slot count and buffers disagree");

  a_arrival_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_valid_i |-> 32'(held_slot_i) < Slots && used_q[held_slot_i] && !arrived_q[held_slot_i])
  else $error("bxw_binv_held: response for slot %0d that waits for none", $sampled(held_slot_i));

  a_arrival_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_valid_i && !read_q[held_slot_i] |-> held_rsp_i.kind != RspReadData)
  else $error("bxw_binv_held: read data for a store slot");

  a_release_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_take |-> used_q[grant_slot] && arrived_q[grant_slot] && gone_q[grant_slot])
  else $error("bxw_binv_held: slot released before its response and its job were done");

  a_gone_once_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((arrived_q | gone_q | picked_q) & ~used_q) == '0)
  else $error("bxw_binv_held: state left on a free slot");

  a_credit_per_store_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_holds_q - credits_q == 32'(store_slots) + 32'(credit_return_o))
  else $error("bxw_binv_held: credits returned do not match the store slots released");

  // a slot is picked exactly while it sits in the release pipeline
  logic [Slots-1:0] in_pipeline;

  assign in_pipeline = (pick_valid_q ? Slots'(1) << pick_slot_q : '0) |
      (out_valid_q ? Slots'(1) << out_slot_q : '0);

  a_picked_in_pipeline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      picked_q == in_pipeline && (picked_q & ~(used_q & arrived_q & gone_q)) == '0 &&
      !(pick_valid_q && out_valid_q && pick_slot_q == out_slot_q))
  else $error("bxw_binv_held: picked slots differ from the release pipeline");

  a_pipeline_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!pick_valid_q || pick_read_q == read_q[pick_slot_q]) &&
      (!out_valid_q || out_read_q == read_q[out_slot_q]))
  else $error("bxw_binv_held: release pipeline lost the kind of its slot");

  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ) && $stable(
      rsp_sm_o
  ))
  else $error("bxw_binv_held: released response changed before it was taken");
`endif

endmodule
