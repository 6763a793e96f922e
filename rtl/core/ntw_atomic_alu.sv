module ntw_atomic_alu
  import ntw_pkg::*;
#(
    parameter int unsigned Width = 64,
    parameter int unsigned Inputs = 8,
    parameter int unsigned KeyWidth = SetIdxWidth + WayIdxWidth + WordIdxWidth,
    localparam int unsigned MapBits = 2 * Width + 6
) (
    input logic clk,
    input logic rst_n,

    // s5 apply
    input logic s5_valid,
    // a later segment of the group that the alu applied in the previous cycle
    input logic s5_continue,
    input alu_kind_e s5_kind,
    input logic [KeyWidth-1:0] s5_word_key,
    input logic [Width-1:0] s5_word,
    input logic s5_poison,
    input logic [MapBits-1:0] s5_map,
    input logic [Width-1:0] s5_cas_compare,
    input logic [Width-1:0] s5_cas_swap,
    input logic s5_size64,
    input logic s5_half,
    input logic [31:0] s5_fadd_operand,

    // s6 word result
    output logic s6_valid,
    output logic [Width-1:0] s6_start_value,
    output logic [Width-1:0] s6_result,
    output logic s6_poison,
    output logic s6_result_poison,
    output logic s6_write,

    // s6 reply appliers, registered into s7
    input logic [Inputs-1:0] s6_member_valid,
    input logic [Inputs-1:0][MapBits-1:0] s6_prefix_map,
    output logic [Inputs-1:0] s7_reply_valid,
    output logic [Inputs-1:0][Width-1:0] s7_reply,
    output logic s7_poison,

    // fp32 add in flight and its result
    output logic [FaddLatency-1:0] fadd_busy,
    output logic [FaddLatency-1:0][KeyWidth-1:0] fadd_busy_key,
    output logic fadd_done_valid,
    output logic [KeyWidth-1:0] fadd_done_key,
    output logic [Width-1:0] fadd_done_word,
    output logic fadd_done_poison
);

  localparam int unsigned Half = Width / 2;
  localparam int unsigned LaneWidth = 32;

  // forwarding sources: the two previous results and the fp32 adder's two newest
  typedef struct packed {
    logic [KeyWidth-1:0] key;
    logic [Width-1:0] value;
    logic poison;
  } forward_t;

  logic s6_forward_valid;
  logic s7_forward_valid_q;
  logic fadd_forward_valid;
  logic fadd_forward_valid_q;
  forward_t s6_forward;
  forward_t s7_forward_q;
  forward_t fadd_forward;
  forward_t fadd_forward_q;
  logic [Width-1:0] s6_result_q;
  logic s6_result_poison_q;

  // s5 start value, newest source first
  logic [Width-1:0] s5_start;
  logic s5_start_poison;

  always_comb begin
    s5_start = s5_word;
    s5_start_poison = s5_poison;
    if (s5_continue) begin
      s5_start = s6_result_q;
      s5_start_poison = s6_result_poison_q;
    end else if (s6_forward_valid && (s6_forward.key == s5_word_key)) begin
      s5_start = s6_forward.value;
      s5_start_poison = s6_forward.poison;
    end else if (fadd_forward_valid && (fadd_forward.key == s5_word_key)) begin
      s5_start = fadd_forward.value;
      s5_start_poison = fadd_forward.poison;
    end else if (fadd_forward_valid_q && (fadd_forward_q.key == s5_word_key)) begin
      s5_start = fadd_forward_q.value;
      s5_start_poison = fadd_forward_q.poison;
    end else if (s7_forward_valid_q && (s7_forward_q.key == s5_word_key)) begin
      s5_start = s7_forward_q.value;
      s5_start_poison = s7_forward_q.poison;
    end
  end

  // s5 segment map
  logic [Width-1:0] s5_map_result;
  logic s5_map_constant;

  ntw_map_apply #(
      .Width(Width)
  ) u_segment_apply (
      .map(s5_map),
      .value(s5_start),
      .result(s5_map_result)
  );

  // maps that ignore the old value may clear poison
  ntw_map_constant #(
      .Width(Width)
  ) u_segment_constant (
      .map(s5_map),
      .constant(s5_map_constant)
  );

  // s5 compare and swap
  logic s5_cas_equal;
  logic [Width-1:0] s5_cas_lane_mask;
  logic [Width-1:0] s5_cas_result;

  assign s5_cas_lane_mask = s5_size64 ? '1 : s5_half ? {{(Width - Half) {1'b1}}, {Half{1'b0}}}
                                                     : {{(Width - Half) {1'b0}}, {Half{1'b1}}};
  assign s5_cas_equal = ((s5_start ^ s5_cas_compare) & s5_cas_lane_mask) == '0;
  assign s5_cas_result = s5_cas_equal ? ((s5_start & ~s5_cas_lane_mask)
                                       | (s5_cas_swap & s5_cas_lane_mask)) : s5_start;

  // s5 result; a poisoned word changes only under a constant map
  logic [Width-1:0] s5_result;
  logic s5_result_poison;

  always_comb begin
    s5_result = s5_start;
    s5_result_poison = s5_start_poison;
    unique case (s5_kind)
      ALU_MAP: begin
        if (!s5_start_poison || s5_map_constant) begin
          s5_result = s5_map_result;
          s5_result_poison = 1'b0;
        end
      end
      ALU_CAS: begin
        if (!s5_start_poison) begin
          s5_result = s5_cas_result;
        end
      end
      default: begin
      end
    endcase
  end

  // s6 stage
  logic s6_valid_q;
  logic [KeyWidth-1:0] s6_key_q;
  logic [Width-1:0] s6_start_q;
  logic s6_start_poison_q;
  logic s6_fadd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      s6_key_q <= s5_word_key;
      s6_start_q <= s5_start;
      s6_result_q <= s5_result;
      s6_start_poison_q <= s5_start_poison;
      s6_result_poison_q <= s5_result_poison;
      s6_fadd_q <= (s5_kind == ALU_FADD);
    end
  end

  // an fp32 add forwards nothing from s6, the bank holds its word until fadd_done
  assign s6_forward_valid = s6_valid_q && !s6_fadd_q;
  assign s6_forward = '{key: s6_key_q, value: s6_result_q, poison: s6_result_poison_q};

  assign s6_valid = s6_valid_q;
  assign s6_start_value = s6_start_q;
  assign s6_result = s6_result_q;
  assign s6_poison = s6_start_poison_q;
  assign s6_result_poison = s6_result_poison_q;
  assign s6_write = s6_valid_q && ((s6_result_q != s6_start_q)
                               || (s6_start_poison_q && !s6_result_poison_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_forward_valid_q <= 1'b0;
    end else begin
      s7_forward_valid_q <= s6_forward_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s6_forward_valid) begin
      s7_forward_q <= s6_forward;
    end
  end

  // s6 reply appliers
  logic [Inputs-1:0][Width-1:0] s6_reply;
  logic [Inputs-1:0] s7_reply_valid_q;
  logic [Inputs-1:0][Width-1:0] s7_reply_q;
  logic s7_poison_q;

  for (genvar member_idx = 0; member_idx < Inputs; member_idx++) begin : g_reply
    ntw_map_apply #(
        .Width(Width)
    ) u_reply_apply (
        .map(s6_prefix_map[member_idx]),
        .value(s6_start_q),
        .result(s6_reply[member_idx])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_reply_valid_q <= '0;
    end else begin
      s7_reply_valid_q <= s6_valid_q ? s6_member_valid : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s6_valid_q) begin
      s7_reply_q  <= s6_reply;
      s7_poison_q <= s6_start_poison_q;
    end
  end

  assign s7_reply_valid = s7_reply_valid_q;
  assign s7_reply = s7_reply_q;
  assign s7_poison = s7_poison_q;

  // fp32 add, with the word, key and lane carried alongside
  typedef struct packed {
    logic [KeyWidth-1:0] key;
    logic [Width-1:0] start;
    logic poison;
    logic half;
  } fadd_slot_t;

  logic s5_fadd;
  logic [FaddLatency-1:0] fadd_valid_q;
  fadd_slot_t [FaddLatency-1:0] fadd_slot_q;
  fadd_slot_t fadd_done_slot;

  assign s5_fadd = s5_valid && (s5_kind == ALU_FADD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fadd_valid_q <= '0;
    end else begin
      fadd_valid_q <= {fadd_valid_q[FaddLatency-2:0], s5_fadd};
    end
  end

  always_ff @(posedge clk) begin
    if (s5_fadd) begin
      fadd_slot_q[0] <= '{
          key: s5_word_key,
          start: s5_start,
          poison: s5_start_poison,
          half: s5_half
      };
    end
    for (int unsigned slot_idx = 1; slot_idx < FaddLatency; slot_idx++) begin
      if (fadd_valid_q[slot_idx-1]) begin
        fadd_slot_q[slot_idx] <= fadd_slot_q[slot_idx-1];
      end
    end
  end

  assign fadd_done_slot = fadd_slot_q[FaddLatency-1];

  for (genvar slot_idx = 0; slot_idx < FaddLatency; slot_idx++) begin : g_busy
    assign fadd_busy[slot_idx] = fadd_valid_q[slot_idx];
    assign fadd_busy_key[slot_idx] = fadd_slot_q[slot_idx].key;
  end

  if (Width >= 2 * LaneWidth) begin : g_fadd
    logic [LaneWidth-1:0] s5_fadd_lane;
    logic sum_valid;
    logic [LaneWidth-1:0] sum;
    logic [Width-1:0] done_word;

    assign s5_fadd_lane = s5_half ? s5_start[Width-1-:LaneWidth] : s5_start[LaneWidth-1:0];

    ntw_fp32_add u_fp32_add (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(s5_fadd),
        .in_a(s5_fadd_lane),
        .in_b(s5_fadd_operand),
        .out_valid(sum_valid),
        .out_sum(sum)
    );

    always_comb begin
      done_word = fadd_done_slot.start;
      if (!fadd_done_slot.poison) begin
        if (fadd_done_slot.half) begin
          done_word[Width-1-:LaneWidth] = sum;
        end else begin
          done_word[LaneWidth-1:0] = sum;
        end
      end
    end

    assign fadd_done_valid = sum_valid;
    assign fadd_done_word  = done_word;
  end else begin : g_no_fadd
    // words narrower than an fp32 lane carry no fp32 add; the result is the old word
    logic unused_operand;

    assign unused_operand  = ^{s5_fadd_operand, fadd_done_slot.half};
    assign fadd_done_valid = fadd_valid_q[FaddLatency-1];
    assign fadd_done_word  = fadd_done_slot.start;
  end

  assign fadd_done_key = fadd_done_slot.key;
  assign fadd_done_poison = fadd_done_slot.poison;

  assign fadd_forward_valid = fadd_done_valid;
  assign fadd_forward = '{key: fadd_done_key, value: fadd_done_word, poison: fadd_done_poison};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fadd_forward_valid_q <= 1'b0;
    end else begin
      fadd_forward_valid_q <= fadd_forward_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fadd_forward_valid) begin
      fadd_forward_q <= fadd_forward;
    end
  end

endmodule
