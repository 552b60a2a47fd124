module bxw_mem_atomic
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned MshrIdWidth = mshr_id_width(Cfg),
    localparam int unsigned AxiDataWidth = Cfg.AxiDataWidth,
    localparam int unsigned AxiStrbWidth = Cfg.AxiDataWidth / 8
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as data
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic enable_i,

    // system-scope atomics from the mshr
    input  logic                            amo_valid_i,
    output logic                            amo_ready_o,
    input  logic      [    MshrIdWidth-1:0] amo_id_i,
    input  logic      [      AddrWidth-1:0] amo_addr_i,
    input  amo_op_e                         amo_op_i,
    input  amo_size_e                       amo_size_i,
    input  logic      [AmoOperandWidth-1:0] amo_operand_i,
    input  logic      [AmoOperandWidth-1:0] amo_compare_i,

    // write address and data, taken in axi order
    output logic                    aw_valid_o,
    input  logic                    aw_ready_i,
    output logic [  AxiIdWidth-1:0] aw_id_o,
    output logic [   AddrWidth-1:0] aw_addr_o,
    output logic [             2:0] aw_size_o,
    output logic [             1:0] aw_burst_o,
    output logic [             5:0] aw_atop_o,
    output logic                    w_valid_o,
    input  logic                    w_ready_i,
    output logic [AxiDataWidth-1:0] w_data_o,
    output logic [AxiStrbWidth-1:0] w_strb_o,

    // read beats and write responses with an atomic id
    input logic                    r_valid_i,
    input logic [  AxiIdWidth-1:0] r_id_i,
    input logic [AxiDataWidth-1:0] r_data_i,
    input logic                    r_error_i,
    input logic                    b_valid_i,
    input logic [  AxiIdWidth-1:0] b_id_i,
    input logic                    b_error_i,

    // completions to the mshr
    output logic                       amo_done_valid_o,
    output logic [    MshrIdWidth-1:0] amo_done_id_o,
    output logic [AmoOperandWidth-1:0] amo_done_data_o,
    output logic                       amo_done_error_o
);

  localparam int unsigned Slots = 8;
  localparam int unsigned SlotIdWidth = $clog2(Slots);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned WordBytes = 4;
  localparam int unsigned WordBits = WordBytes * 8;
  localparam int unsigned Words = AxiStrbWidth / WordBytes;
  localparam int unsigned WordIndexWidth = $clog2(Words);
  localparam int unsigned LaneWidth = $clog2(AxiStrbWidth);
  localparam int unsigned PatternBits = 128;
  localparam int unsigned PatternBytes = PatternBits / 8;
  localparam logic [AxiIdWidth-1:0] AtomicIdBase = AxiIdWidth'(128);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [2:0] SizeWord = 3'd2;
  localparam logic [2:0] SizeDouble = 3'd3;
  localparam logic [2:0] SizeQuad = 3'd4;

  // awatop, little endian
  localparam logic [5:0] AtopLoadAdd = 6'b100000;
  localparam logic [5:0] AtopLoadClear = 6'b100001;
  localparam logic [5:0] AtopLoadExclusiveOr = 6'b100010;
  localparam logic [5:0] AtopLoadSet = 6'b100011;
  localparam logic [5:0] AtopLoadSignedMax = 6'b100100;
  localparam logic [5:0] AtopLoadSignedMin = 6'b100101;
  localparam logic [5:0] AtopLoadUnsignedMax = 6'b100110;
  localparam logic [5:0] AtopLoadUnsignedMin = 6'b100111;
  localparam logic [5:0] AtopSwap = 6'b110000;
  localparam logic [5:0] AtopCompare = 6'b110001;

  typedef enum logic [1:0] {
    ShapeWord,
    ShapeDouble,
    ShapeCompareWord,
    ShapeCompareDouble
  } shape_e;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AddrWidth-1:0]  addr;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [5:0]            atop;
  } atomic_address_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
  } atomic_beat_t;

  function automatic logic [AxiIdWidth-1:0] atomic_id(logic [MshrIdWidth-1:0] index);
    return AtomicIdBase + AxiIdWidth'(index);
  endfunction

  function automatic logic [5:0] atomic_opcode(amo_op_e op);
    logic [5:0] opcode;
    case (op)
      AmoAdd:  opcode = AtopLoadAdd;
      AmoAnd:  opcode = AtopLoadClear;
      AmoXor:  opcode = AtopLoadExclusiveOr;
      AmoOr:   opcode = AtopLoadSet;
      AmoMax:  opcode = AtopLoadSignedMax;
      AmoMin:  opcode = AtopLoadSignedMin;
      AmoMaxU: opcode = AtopLoadUnsignedMax;
      AmoMinU: opcode = AtopLoadUnsignedMin;
      AmoExch: opcode = AtopSwap;
      AmoCas:  opcode = AtopCompare;
      default: opcode = AtopLoadAdd;
    endcase
    return opcode;
  endfunction

  // request decode
  logic                                  accept;
  logic                                  compare;
  logic                                  wide;
  shape_e                                shape;
  logic            [ WordIndexWidth-1:0] word;
  logic                                  upper_half;
  logic            [AmoOperandWidth-1:0] operand;
  logic            [    PatternBits-1:0] pattern;
  logic            [   PatternBytes-1:0] enables;
  logic            [      LaneWidth-1:0] first_lane;
  atomic_address_t                       request_address;
  atomic_beat_t                          request_beat;

  assign compare = amo_op_i == AmoCas;
  assign wide = amo_size_i == AmoSize64;
  assign word = amo_addr_i[LaneWidth-1:2];
  assign upper_half = wide ? amo_addr_i[3] : amo_addr_i[2];
  assign shape = shape_e'({compare, wide});

  // and is sent as a clear of the inverted operand
  assign operand = (amo_op_i == AmoAnd) ? ~amo_operand_i : amo_operand_i;

  // data pattern, repeated over the bus so that the strobes alone pick the lanes
  always_comb begin
    case (shape)
      ShapeWord: pattern = {4{operand[WordBits-1:0]}};
      ShapeDouble: pattern = {2{operand}};
      ShapeCompareWord:
      pattern = upper_half ? {2{amo_compare_i[WordBits-1:0], operand[WordBits-1:0]}} :
          {2{operand[WordBits-1:0], amo_compare_i[WordBits-1:0]}};
      default: pattern = upper_half ? {amo_compare_i, operand} : {operand, amo_compare_i};
    endcase
  end

  // strobes from the start of the container
  always_comb begin
    case (shape)
      ShapeWord: begin
        enables = 16'h000f;
        first_lane = {word, 2'b00};
      end
      ShapeDouble, ShapeCompareWord: begin
        enables = 16'h00ff;
        first_lane = {word, 2'b00} & ~LaneWidth'(7);
      end
      default: begin
        enables = 16'hffff;
        first_lane = {word, 2'b00} & ~LaneWidth'(15);
      end
    endcase
  end

  always_comb begin
    request_address.id = atomic_id(amo_id_i);
    request_address.addr = amo_addr_i;
    request_address.atop = atomic_opcode(amo_op_i);
    request_address.burst = (compare && upper_half) ? BurstWrap : BurstIncr;
    if (compare) begin
      request_address.size = wide ? SizeQuad : SizeDouble;
    end else begin
      request_address.size = wide ? SizeDouble : SizeWord;
    end
    request_beat.data = {(AxiDataWidth / PatternBits) {pattern}};
    request_beat.strb = AxiStrbWidth'(enables) << first_lane;
  end

  // address and data queues
  atomic_address_t address_head;
  atomic_beat_t beat_head;
  logic address_full;
  logic address_empty;
  logic beat_full;
  logic beat_empty;

  // unused count and flag outputs of the queues
  // verilator lint_off PINCONNECTEMPTY
  bxw_fifo #(
      .T    (atomic_address_t),
      .Depth(QueueDepth)
  ) u_address_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (accept),
      .data_i       (request_address),
      .full_o       (address_full),
      .pop_i        (aw_valid_o && aw_ready_i),
      .data_o       (address_head),
      .empty_o      (address_empty),
      .count_o      (),
      .almost_full_o()
  );

  bxw_fifo #(
      .T    (atomic_beat_t),
      .Depth(QueueDepth)
  ) u_beat_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (accept),
      .data_i       (request_beat),
      .full_o       (beat_full),
      .pop_i        (w_valid_o && w_ready_i),
      .data_o       (beat_head),
      .empty_o      (beat_empty),
      .count_o      (),
      .almost_full_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign aw_valid_o = !address_empty;
  assign aw_id_o = address_head.id;
  assign aw_addr_o = address_head.addr;
  assign aw_size_o = address_head.size;
  assign aw_burst_o = address_head.burst;
  assign aw_atop_o = address_head.atop;
  assign w_valid_o = !beat_empty;
  assign w_data_o = beat_head.data;
  assign w_strb_o = beat_head.strb;

  // slot table
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0] slot_read_q;
  logic [Slots-1:0] slot_response_q;
  logic [Slots-1:0] slot_error_q;
  logic [Slots-1:0] slot_wide_q;
  logic [MshrIdWidth-1:0] slot_id_q[Slots];
  logic [WordIndexWidth-1:0] slot_word_q[Slots];
  logic [AmoOperandWidth-1:0] slot_data_q[Slots];
  logic [Slots-1:0] slot_free;
  logic [Slots-1:0] slot_allocate;
  logic [Slots-1:0] slot_done;
  logic [Slots-1:0] slot_grant;
  logic [SlotIdWidth-1:0] grant_index;

  // lowest free slot
  assign slot_free = ~slot_valid_q;
  assign slot_allocate = (slot_free & (~slot_free + 1'b1)) & {Slots{accept}};

  assign amo_ready_o = enable_i && (slot_free != '0) && !address_full && !beat_full;
  assign accept = amo_valid_i && amo_ready_o;

  // read beats and responses, registered before the lookup
  logic read_valid_q;
  logic [AxiIdWidth-1:0] read_id_q;
  logic [AxiDataWidth-1:0] read_data_q;
  logic read_error_q;
  logic response_valid_q;
  logic [AxiIdWidth-1:0] response_id_q;
  logic response_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q     <= 1'b0;
      response_valid_q <= 1'b0;
    end else begin
      read_valid_q     <= r_valid_i;
      response_valid_q <= b_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      read_id_q    <= r_id_i;
      read_data_q  <= r_data_i;
      read_error_q <= r_error_i;
    end
    if (b_valid_i) begin
      response_id_q    <= b_id_i;
      response_error_q <= b_error_i;
    end
  end

  // lookup by id
  logic [Slots-1:0] read_match;
  logic [Slots-1:0] response_match;
  logic [WordIndexWidth-1:0] read_word;
  logic read_wide;
  logic [WordBits-1:0] read_low;
  logic [WordBits-1:0] read_high;
  logic [AmoOperandWidth-1:0] read_value;

  always_comb begin
    read_word = '0;
    read_wide = 1'b0;
    for (int unsigned s = 0; s < Slots; s++) begin
      read_match[s] = read_valid_q && slot_valid_q[s] && (read_id_q == atomic_id(slot_id_q[s]));
      response_match[s] = response_valid_q && slot_valid_q[s] &&
          (response_id_q == atomic_id(slot_id_q[s]));
      if (read_match[s]) begin
        read_word = read_word | slot_word_q[s];
        read_wide = read_wide | slot_wide_q[s];
      end
    end
  end

  // old value from the lanes of the address
  always_comb begin
    read_low  = '0;
    read_high = '0;
    for (int unsigned w = 0; w < Words; w++) begin
      if (read_word == WordIndexWidth'(w)) begin
        read_low = read_data_q[w*WordBits+:WordBits];
        if (w + 1 < Words) begin
          read_high = read_data_q[(w+1)*WordBits+:WordBits];
        end
      end
    end
    read_value = {read_high & {WordBits{read_wide}}, read_low};
  end

  // completion, one per cycle
  assign slot_done = slot_valid_q & slot_read_q & slot_response_q;

  bxw_rr_arb #(
      .Requesters(Slots)
  ) u_done_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (slot_done),
      .grant_o      (slot_grant),
      .grant_index_o(grant_index),
      .advance_i    (1'b1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q    <= '0;
      slot_read_q     <= '0;
      slot_response_q <= '0;
      slot_error_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (slot_allocate[s]) begin
          slot_valid_q[s]    <= 1'b1;
          slot_read_q[s]     <= 1'b0;
          slot_response_q[s] <= 1'b0;
          slot_error_q[s]    <= 1'b0;
        end else begin
          if (slot_grant[s]) begin
            slot_valid_q[s] <= 1'b0;
          end
          if (read_match[s]) begin
            slot_read_q[s] <= 1'b1;
          end
          if (response_match[s]) begin
            slot_response_q[s] <= 1'b1;
          end
          if ((read_match[s] && read_error_q) || (response_match[s] && response_error_q)) begin
            slot_error_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slots; s++) begin
      if (slot_allocate[s]) begin
        slot_id_q[s]   <= amo_id_i;
        slot_word_q[s] <= word;
        slot_wide_q[s] <= wide;
      end
      if (read_match[s]) begin
        slot_data_q[s] <= read_value;
      end
    end
  end

  // completion register
  logic done_valid_q;
  logic [MshrIdWidth-1:0] done_id_q;
  logic [AmoOperandWidth-1:0] done_data_q;
  logic done_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= slot_done != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_done != '0) begin
      done_id_q    <= slot_id_q[grant_index];
      done_data_q  <= slot_data_q[grant_index];
      done_error_q <= slot_error_q[grant_index];
    end
  end

  assign amo_done_valid_o = done_valid_q;
  assign amo_done_id_o    = done_id_q;
  assign amo_done_data_o  = done_data_q;
  assign amo_done_error_o = done_error_q;

`ifndef SYNTHESIS
  logic [Slots-1:0] id_in_flight;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      id_in_flight[s] = slot_valid_q[s] && (slot_id_q[s] == amo_id_i);
    end
  end

  // requests hold until taken
  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      amo_valid_i && !amo_ready_o |=> amo_valid_i && $stable(
      amo_id_i
  ) && $stable(
      amo_addr_i
  ) && $stable(
      amo_op_i
  ) && $stable(
      amo_size_i
  ) && $stable(
      amo_operand_i
  ) && $stable(
      amo_compare_i
  ));

  // only operations that have an axi5 form, at aligned addresses
  a_request_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> amo_op_i inside {AmoAdd, AmoMin, AmoMax, AmoMinU, AmoMaxU, AmoAnd, AmoOr, AmoXor,
                                  AmoExch, AmoCas});
  a_request_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> amo_addr_i[1:0] == 2'b00 && (!wide || !amo_addr_i[2]));

  // an mshr index names one atomic at a time
  a_id_not_reused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> id_in_flight == '0);

  // exactly one read beat and one response per atomic
  a_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_q |-> $onehot(
      read_match
  ) && (read_match & slot_read_q) == '0);
  a_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) response_valid_q |-> $onehot(
      response_match
  ) && (response_match & slot_response_q) == '0);
  a_completion_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_grant & (slot_allocate | read_match | response_match)) == '0);

  // ids from 128 up only
  a_read_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> r_id_i >= AtomicIdBase);
  a_response_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> b_id_i >= AtomicIdBase);
`endif

endmodule
