module ntw_combine_formal
  import ntw_pkg::*;
#(
    parameter int unsigned Width = 4,
    parameter int unsigned Inputs = 2,
    localparam int unsigned MapBits = 2 * Width + 6,
    localparam int unsigned SegmentWidth = (Inputs > 1) ? $clog2(Inputs) : 1,
    localparam int unsigned CountWidth = $clog2(Inputs + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [Width-1:0] start_value,
    input logic s1_group_valid,
    input logic [Inputs-1:0] s1_member_valid,
    input opcode_e [Inputs-1:0] s1_op,
    input logic [Inputs-1:0] s1_size64,
    input logic [Inputs-1:0] s1_half,
    input logic [Inputs-1:0][Width-1:0] s1_operand,
    input logic [MapBits-1:0] s4_carry_in_map
);

  logic [CountWidth-1:0] s1_segment_count;
  family_e s1_lead_family;
  logic s1_lead_two_lane;
  logic s1_lead_flexible;
  logic s1_lead_narrow;
  logic s5_valid;
  logic [Inputs-1:0] s5_member_valid;
  logic [Inputs-1:0][MapBits-1:0] s5_prefix_map;
  logic [Inputs-1:0][SegmentWidth-1:0] s5_member_segment;
  logic [Inputs-1:0] s5_segment_valid;
  logic [Inputs-1:0][MapBits-1:0] s5_segment_map;
  family_e [Inputs-1:0] s5_segment_family;
  logic [Inputs-1:0] s5_segment_two_lane;
  logic [Inputs-1:0] s5_segment_flexible;
  logic [CountWidth-1:0] s5_segment_count;

  // the run starts in reset; later resets are free
  logic first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @* begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  ntw_combine #(
      .Width (Width),
      .Inputs(Inputs)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s1_group_valid(s1_group_valid),
      .s1_member_valid(s1_member_valid),
      .s1_op(s1_op),
      .s1_size64(s1_size64),
      .s1_half(s1_half),
      .s1_operand(s1_operand),
      .s1_segment_count(s1_segment_count),
      .s1_lead_family(s1_lead_family),
      .s1_lead_two_lane(s1_lead_two_lane),
      .s1_lead_flexible(s1_lead_flexible),
      .s1_lead_narrow(s1_lead_narrow),
      .s4_carry_in_map(s4_carry_in_map),
      .s5_valid(s5_valid),
      .s5_member_valid(s5_member_valid),
      .s5_prefix_map(s5_prefix_map),
      .s5_member_segment(s5_member_segment),
      .s5_segment_valid(s5_segment_valid),
      .s5_segment_map(s5_segment_map),
      .s5_segment_family(s5_segment_family),
      .s5_segment_two_lane(s5_segment_two_lane),
      .s5_segment_flexible(s5_segment_flexible),
      .s5_segment_count(s5_segment_count)
  );

  // the start word is free in every cycle
  ntw_combine_sva #(
      .Width(Width),
      .Inputs(Inputs),
      .FreeStart(1'b1)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .start_value(start_value),
      .s1_group_valid(s1_group_valid),
      .s1_member_valid(s1_member_valid),
      .s1_op(s1_op),
      .s1_size64(s1_size64),
      .s1_half(s1_half),
      .s1_operand(s1_operand),
      .s1_segment_count(s1_segment_count),
      .s1_lead_family(s1_lead_family),
      .s1_lead_two_lane(s1_lead_two_lane),
      .s1_lead_flexible(s1_lead_flexible),
      .s1_lead_narrow(s1_lead_narrow),
      .s4_carry_in_map(s4_carry_in_map),
      .s5_valid(s5_valid),
      .s5_member_valid(s5_member_valid),
      .s5_prefix_map(s5_prefix_map),
      .s5_member_segment(s5_member_segment),
      .s5_segment_valid(s5_segment_valid),
      .s5_segment_map(s5_segment_map),
      .s5_segment_family(s5_segment_family),
      .s5_segment_two_lane(s5_segment_two_lane),
      .s5_segment_flexible(s5_segment_flexible),
      .s5_segment_count(s5_segment_count)
  );

endmodule
