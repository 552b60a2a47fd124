module bxw_atomic_fadd (
    input logic clk_i,
    // disable iff in the assertions samples the reset as data
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic        valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        valid_o,
    output logic [31:0] sum_o
);

  localparam int unsigned ExpWidth = 8;
  localparam int unsigned FractionWidth = 23;
  localparam int unsigned SignificandWidth = FractionWidth + 1;
  localparam int unsigned ExtraBits = 3;
  localparam int unsigned AlignedWidth = SignificandWidth + ExtraBits;
  localparam int unsigned SumWidth = AlignedWidth + 1;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned ShiftOutWidth = 1 << ShiftWidth;
  localparam int unsigned WideWidth = AlignedWidth + ShiftOutWidth;
  localparam logic [ExpWidth-1:0] ExpMax = '1;
  localparam logic [31:0] CanonicalNan = 32'h7fc0_0000;

  typedef struct packed {
    logic                     sign;
    logic [ExpWidth-1:0]      exponent;
    logic [FractionWidth-1:0] fraction;
  } float_t;

  // stage 1: classify, order by magnitude, exponent difference
  float_t a;
  float_t b;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic swap;
  float_t larger;
  logic [ExpWidth-1:0] smaller_exponent;
  logic [FractionWidth-1:0] smaller_fraction;
  logic [ExpWidth-1:0] a_scale;
  logic [ExpWidth-1:0] b_scale;
  logic [ExpWidth-1:0] difference_ab;
  logic [ExpWidth-1:0] difference_ba;
  logic [ExpWidth-1:0] difference;

  assign a = a_i;
  assign b = b_i;
  assign a_nan = a.exponent == ExpMax && a.fraction != '0;
  assign b_nan = b.exponent == ExpMax && b.fraction != '0;
  assign a_inf = a.exponent == ExpMax && a.fraction == '0;
  assign b_inf = b.exponent == ExpMax && b.fraction == '0;

  // subnormals share the scale of exponent 1
  assign a_scale = a.exponent == '0 ? ExpWidth'(1) : a.exponent;
  assign b_scale = b.exponent == '0 ? ExpWidth'(1) : b.exponent;
  assign difference_ab = a_scale - b_scale;
  assign difference_ba = b_scale - a_scale;

  assign swap = b_i[30:0] > a_i[30:0];
  assign larger = swap ? b : a;
  assign {smaller_exponent, smaller_fraction} = swap ? a_i[30:0] : b_i[30:0];
  assign difference = swap ? difference_ba : difference_ab;

  logic s1_valid_q;
  logic s1_special_q;
  logic [31:0] s1_special_value_q;
  logic s1_subtract_q;
  logic s1_sign_q;
  logic s1_zero_sign_q;
  logic [ExpWidth-1:0] s1_scale_q;
  logic [ShiftWidth-1:0] s1_shift_q;
  logic [SignificandWidth-1:0] s1_larger_q;
  logic [SignificandWidth-1:0] s1_smaller_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_special_q <= a_nan || b_nan || a_inf || b_inf;
      if (a_nan || b_nan || (a_inf && b_inf && a.sign != b.sign)) begin
        s1_special_value_q <= CanonicalNan;
      end else begin
        s1_special_value_q <= {a_inf ? a.sign : b.sign, ExpMax, FractionWidth'(0)};
      end
      s1_subtract_q <= a.sign != b.sign;
      s1_sign_q <= larger.sign;
      s1_zero_sign_q <= a.sign && b.sign;
      s1_scale_q <= swap ? b_scale : a_scale;
      s1_shift_q <= difference >= ExpWidth'(ShiftOutWidth - 1) ? '1 : ShiftWidth'(difference);
      s1_larger_q <= {larger.exponent != '0, larger.fraction};
      s1_smaller_q <= {smaller_exponent != '0, smaller_fraction};
    end
  end

  // stage 2: align and add
  // The smaller significand is shifted into a field with 32 bits below the
  // guard and round bits. Everything that lands there only sets the sticky
  // bit, which is enough for round-to-nearest-even.
  logic [WideWidth-1:0] wide;
  logic [AlignedWidth-1:0] aligned;
  logic [AlignedWidth-1:0] larger_extended;
  logic [SumWidth-1:0] sum;

  assign wide = {s1_smaller_q, ExtraBits'(0), ShiftOutWidth'(0)} >> s1_shift_q;
  assign aligned = {
    wide[WideWidth-1-:AlignedWidth-1], wide[ShiftOutWidth] || wide[ShiftOutWidth-1:0] != '0
  };
  assign larger_extended = {s1_larger_q, ExtraBits'(0)};
  assign sum = s1_subtract_q ? SumWidth'(larger_extended) - SumWidth'(aligned)
                             : SumWidth'(larger_extended) + SumWidth'(aligned);

  logic s2_valid_q;
  logic s2_special_q;
  logic [31:0] s2_special_value_q;
  logic s2_sign_q;
  logic s2_zero_sign_q;
  logic [ExpWidth-1:0] s2_scale_q;
  logic [ShiftWidth-1:0] s2_shift_limit_q;
  logic [SumWidth-1:0] s2_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_special_q <= s1_special_q;
      s2_special_value_q <= s1_special_value_q;
      s2_sign_q <= s1_sign_q;
      s2_zero_sign_q <= s1_zero_sign_q;
      s2_scale_q <= s1_scale_q;
      s2_shift_limit_q <= s1_scale_q > ExpWidth'(ShiftOutWidth) ? '1 : ShiftWidth'(s1_scale_q - 1'b1);
      s2_sum_q <= sum;
    end
  end

  // stage 3: normalize, round, pack
  logic [ShiftWidth-1:0] leading_zeros;
  logic [ShiftWidth-1:0] left_shift;
  logic [AlignedWidth-1:0] shifted;
  logic carry;
  logic [FractionWidth-1:0] fraction;
  logic guard;
  logic sticky;
  logic [ExpWidth:0] exponent;
  logic round_up;
  logic [30:0] magnitude;
  logic zero;

  always_comb begin
    leading_zeros = ShiftWidth'(AlignedWidth);
    for (int i = 0; i < AlignedWidth; i++) begin
      if (s2_sum_q[i]) begin
        leading_zeros = ShiftWidth'(AlignedWidth - 1 - i);
      end
    end
  end

  // the left shift stops at the subnormal scale, so a small result stays
  // subnormal with exponent field zero
  assign left_shift = leading_zeros < s2_shift_limit_q ? leading_zeros : s2_shift_limit_q;
  assign shifted = s2_sum_q[AlignedWidth-1:0] << left_shift;
  assign carry = s2_sum_q[SumWidth-1];
  assign zero = s2_sum_q == '0;

  always_comb begin
    if (carry) begin
      fraction = s2_sum_q[SumWidth-2-:FractionWidth];
      guard = s2_sum_q[ExtraBits];
      sticky = s2_sum_q[ExtraBits-1:0] != '0;
      exponent = {1'b0, s2_scale_q} + 1'b1;
    end else begin
      fraction = shifted[AlignedWidth-2-:FractionWidth];
      guard = shifted[ExtraBits-1];
      sticky = shifted[ExtraBits-2:0] != '0;
      exponent = shifted[AlignedWidth-1] ? {1'b0, s2_scale_q} - (ExpWidth + 1)'(left_shift) : '0;
    end
  end

  // a carry out of the fraction moves into the exponent, which also covers
  // subnormal to normal and overflow to infinity
  assign round_up  = guard && (sticky || fraction[0]);
  assign magnitude = {exponent[ExpWidth-1:0], fraction} + 31'(round_up);

  always_comb begin
    if (s2_special_q) begin
      sum_o = s2_special_value_q;
    end else if (zero) begin
      sum_o = {s2_zero_sign_q, 31'(0)};
    end else if (exponent >= {1'b0, ExpMax}) begin
      sum_o = {s2_sign_q, ExpMax, FractionWidth'(0)};
    end else begin
      sum_o = {s2_sign_q, magnitude};
    end
  end

  assign valid_o = s2_valid_q;

`ifndef SYNTHESIS
  // the larger magnitude leads, so a subtraction never goes negative
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && s1_subtract_q |-> larger_extended >= aligned);
`endif

endmodule
