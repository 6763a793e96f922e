module ntw_fp32_add
  import ntw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [31:0] in_a,
    input logic [31:0] in_b,
    output logic out_valid,
    output logic [31:0] out_sum
);

  localparam int unsigned ExpWidth = 8;
  localparam int unsigned FracWidth = 23;
  localparam int unsigned SigWidth = FracWidth + 1;
  localparam int unsigned ExtWidth = SigWidth + 3;
  localparam int unsigned SumWidth = ExtWidth + 1;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned AlignWidth = SigWidth + 32;
  localparam logic [31:0] DefaultNan = 32'h7fc00000;

  typedef struct packed {
    logic sign;
    logic [ExpWidth-1:0] exponent;
    logic [FracWidth-1:0] fraction;
  } fp32_t;

  // special results bypass the datapath
  typedef struct packed {
    logic valid;
    logic [31:0] value;
  } special_t;

  fp32_t operand_a;
  fp32_t operand_b;

  assign operand_a = fp32_t'(in_a);
  assign operand_b = fp32_t'(in_b);

  // stage 1: specials, order by magnitude, align the smaller significand
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  special_t align_special;
  logic swap;
  fp32_t larger;
  fp32_t smaller;
  logic [ExpWidth-1:0] larger_exponent;
  logic [ExpWidth-1:0] smaller_exponent;
  logic [SigWidth-1:0] larger_significand;
  logic [SigWidth-1:0] smaller_significand;
  logic [ExpWidth-1:0] exponent_difference;
  logic [ShiftWidth-1:0] align_shift;
  logic [AlignWidth-1:0] smaller_shifted;
  logic [ExtWidth-1:0] smaller_aligned;

  assign a_nan = (operand_a.exponent == '1) && (operand_a.fraction != '0);
  assign b_nan = (operand_b.exponent == '1) && (operand_b.fraction != '0);
  assign a_inf = (operand_a.exponent == '1) && (operand_a.fraction == '0);
  assign b_inf = (operand_b.exponent == '1) && (operand_b.fraction == '0);

  always_comb begin
    align_special = '0;
    if (a_nan || b_nan || (a_inf && b_inf && (operand_a.sign != operand_b.sign))) begin
      align_special = '{valid: 1'b1, value: DefaultNan};
    end else if (a_inf) begin
      align_special = '{valid: 1'b1, value: in_a};
    end else if (b_inf) begin
      align_special = '{valid: 1'b1, value: in_b};
    end
  end

  assign swap = (in_b[30:0] > in_a[30:0]);
  assign larger = swap ? operand_b : operand_a;
  assign smaller = swap ? operand_a : operand_b;

  // a subnormal has exponent field 0 and scale 1, without the hidden bit
  assign larger_exponent = (larger.exponent == '0) ? ExpWidth'(1) : larger.exponent;
  assign smaller_exponent = (smaller.exponent == '0) ? ExpWidth'(1) : smaller.exponent;
  assign larger_significand = {larger.exponent != '0, larger.fraction};
  assign smaller_significand = {smaller.exponent != '0, smaller.fraction};
  assign exponent_difference = larger_exponent - smaller_exponent;

  // past 31 every bit is sticky anyway
  assign align_shift = (exponent_difference > ExpWidth'(31)) ? '1
                                                             : exponent_difference[ShiftWidth-1:0];
  assign smaller_shifted = {smaller_significand, 32'b0} >> align_shift;
  assign smaller_aligned = {
    smaller_shifted[AlignWidth-1-:ExtWidth-1], smaller_shifted[AlignWidth-ExtWidth:0] != '0
  };

  logic valid_1_q;
  special_t special_1_q;
  logic sign_1_q;
  logic subtract_1_q;
  logic [ExpWidth-1:0] exponent_1_q;
  logic [ExtWidth-1:0] larger_1_q;
  logic [ExtWidth-1:0] smaller_1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1_q <= 1'b0;
    end else begin
      valid_1_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      special_1_q <= align_special;
      sign_1_q <= larger.sign;
      subtract_1_q <= larger.sign ^ smaller.sign;
      exponent_1_q <= larger_exponent;
      larger_1_q <= {larger_significand, 3'b000};
      smaller_1_q <= smaller_aligned;
    end
  end

  // stage 2: add or subtract, count leading zeros
  logic [  SumWidth-1:0] sum;
  logic [ShiftWidth-1:0] leading_zeros;

  assign sum = subtract_1_q ? ({1'b0, larger_1_q} - {1'b0, smaller_1_q})
                            : ({1'b0, larger_1_q} + {1'b0, smaller_1_q});

  always_comb begin
    leading_zeros = ShiftWidth'(ExtWidth);
    for (int bit_idx = 0; bit_idx < int'(ExtWidth); bit_idx++) begin
      if (sum[bit_idx]) begin
        leading_zeros = ShiftWidth'(int'(ExtWidth) - 1 - bit_idx);
      end
    end
  end

  logic valid_2_q;
  special_t special_2_q;
  logic sign_2_q;
  logic subtract_2_q;
  logic [ExpWidth-1:0] exponent_2_q;
  logic [SumWidth-1:0] sum_2_q;
  logic [ShiftWidth-1:0] leading_zeros_2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_2_q <= 1'b0;
    end else begin
      valid_2_q <= valid_1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_1_q) begin
      special_2_q <= special_1_q;
      sign_2_q <= sign_1_q;
      subtract_2_q <= subtract_1_q;
      exponent_2_q <= exponent_1_q;
      sum_2_q <= sum;
      leading_zeros_2_q <= leading_zeros;
    end
  end

  // stage 3: normalize, round to nearest even, pack
  logic [ExpWidth:0] normal_exponent;
  logic [ExtWidth-1:0] normalized;
  logic [ShiftWidth-1:0] left_shift;
  logic round_up;
  logic [SigWidth:0] rounded;
  logic [ExpWidth:0] result_exponent;
  logic [SigWidth-1:0] result_significand;
  logic [31:0] result;

  always_comb begin
    if (sum_2_q[SumWidth-1]) begin
      left_shift = '0;
      normal_exponent = {1'b0, exponent_2_q} + 1'b1;
      normalized = {sum_2_q[SumWidth-1:2], sum_2_q[1] || sum_2_q[0]};
    end else begin
      // stop at the subnormal scale
      if ({3'b000, leading_zeros_2_q} < exponent_2_q) begin
        left_shift = leading_zeros_2_q;
      end else begin
        left_shift = ShiftWidth'(exponent_2_q - 1'b1);
      end
      normal_exponent = {1'b0, exponent_2_q} - {4'b0000, left_shift};
      normalized = sum_2_q[ExtWidth-1:0] << left_shift;
    end
  end

  assign round_up = normalized[2] && (normalized[1] || normalized[0] || normalized[3]);
  assign rounded  = {1'b0, normalized[ExtWidth-1:3]} + (SigWidth + 1)'(round_up);

  always_comb begin
    if (rounded[SigWidth]) begin
      result_exponent = normal_exponent + 1'b1;
      result_significand = rounded[SigWidth:1];
    end else begin
      result_exponent = normal_exponent;
      result_significand = rounded[SigWidth-1:0];
    end
  end

  always_comb begin
    if (special_2_q.valid) begin
      result = special_2_q.value;
    end else if (sum_2_q == '0) begin
      // exact zero: -0 only from two negative zeros
      result = {sign_2_q && !subtract_2_q, 31'b0};
    end else if (result_exponent >= (ExpWidth + 1)'(255)) begin
      result = {sign_2_q, 8'hff, 23'b0};
    end else if (!result_significand[SigWidth-1]) begin
      result = {sign_2_q, 8'h00, result_significand[FracWidth-1:0]};
    end else begin
      result = {sign_2_q, result_exponent[ExpWidth-1:0], result_significand[FracWidth-1:0]};
    end
  end

  logic valid_3_q;
  logic [31:0] sum_3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_3_q <= 1'b0;
    end else begin
      valid_3_q <= valid_2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_2_q) begin
      sum_3_q <= result;
    end
  end

  assign out_valid = valid_3_q;
  assign out_sum   = sum_3_q;

endmodule
