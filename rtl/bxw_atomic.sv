module bxw_atomic
  import bxw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                            valid_i,
    input amo_op_e                         op_i,
    input amo_size_e                       size_i,
    input logic      [   ByteIdxWidth-1:0] offset_i,
    input logic      [AmoOperandWidth-1:0] operand_i,
    input logic      [AmoOperandWidth-1:0] compare_i,
    input logic      [     SectorBits-1:0] sector_i,

    // old value and the integer result as a masked write, same cycle
    output logic [AmoOperandWidth-1:0] old_o,
    output logic [    SectorBytes-1:0] mask_o,
    output logic [     SectorBits-1:0] data_o,

    // fp32 sum as a masked write, two cycles later
    output logic                   fadd_valid_o,
    output logic [SectorBytes-1:0] fadd_mask_o,
    output logic [ SectorBits-1:0] fadd_data_o
);

  localparam int unsigned Words = SectorBits / 32;
  localparam int unsigned Doubles = SectorBits / 64;
  localparam int unsigned WordIdxWidth = $clog2(Words);

  // lane select
  logic [WordIdxWidth-1:0] word_index;
  logic [WordIdxWidth-2:0] double_index;
  logic [31:0] old_word;
  logic [63:0] old_double;
  logic wide;

  assign wide = size_i == AmoSize64;
  assign word_index = offset_i[ByteIdxWidth-1:2];
  assign double_index = offset_i[ByteIdxWidth-1:3];
  assign old_word = sector_i[32*word_index+:32];
  assign old_double = sector_i[64*double_index+:64];
  assign old_o = wide ? old_double : {32'(0), old_word};

  // integer operation on 64 bits, with 32-bit values extended by signedness
  logic is_signed;
  logic [63:0] left;
  logic [63:0] right;
  logic less;
  logic equal;
  logic [63:0] result;
  logic write;

  assign is_signed = op_i == AmoMin || op_i == AmoMax;
  assign left = wide ? old_double : {{32{is_signed && old_word[31]}}, old_word};
  assign right = wide ? operand_i : {{32{is_signed && operand_i[31]}}, operand_i[31:0]};
  assign less = is_signed ? $signed(left) < $signed(right) : left < right;
  assign equal = wide ? old_double == compare_i : old_word == compare_i[31:0];

  always_comb begin
    result = right;
    write  = 1'b1;
    unique case (op_i)
      AmoAdd: result = left + right;
      AmoMin, AmoMinU: result = less ? left : right;
      AmoMax, AmoMaxU: result = less ? right : left;
      AmoAnd: result = left & right;
      AmoOr: result = left | right;
      AmoXor: result = left ^ right;
      AmoExch: result = right;
      AmoCas: write = equal;
      default: write = 1'b0;
    endcase
  end

  // lane bytes
  logic [SectorBytes-1:0] lane_mask;

  assign lane_mask = wide ? SectorBytes'(8'hff) << (8 * double_index)
                          : SectorBytes'(4'hf) << (4 * word_index);
  assign mask_o = write ? lane_mask : '0;
  assign data_o = wide ? {Doubles{result}} : {Words{result[31:0]}};

  // fp32 add
  logic fadd_start;
  logic [31:0] sum;
  logic [WordIdxWidth-1:0] fadd_word_q[2];

  assign fadd_start = valid_i && op_i == AmoFadd;

  bxw_atomic_fadd u_fadd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fadd_start),
      .a_i    (old_word),
      .b_i    (operand_i[31:0]),
      .valid_o(fadd_valid_o),
      .sum_o  (sum)
  );

  always_ff @(posedge clk_i) begin
    fadd_word_q[0] <= word_index;
    fadd_word_q[1] <= fadd_word_q[0];
  end

  assign fadd_mask_o = SectorBytes'(4'hf) << (4 * fadd_word_q[1]);
  assign fadd_data_o = {Words{sum}};

`ifndef SYNTHESIS
  // only aligned 32-bit fp adds and defined operations arrive
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> op_i <= AmoFadd && !(op_i == AmoFadd && wide));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (offset_i & (wide ? ByteIdxWidth'(7) : ByteIdxWidth'(3))) == '0);
`endif

endmodule
