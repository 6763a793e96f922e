module ntw_atomic_alu_sva
  import ntw_pkg::*;
#(
    parameter int unsigned Width = 64,
    parameter int unsigned Inputs = 8,
    parameter int unsigned KeyWidth = 15
) (
    input logic clk,
    input logic rst_n,
    input logic s5_valid,
    input logic s5_continue,
    input alu_kind_e s5_kind,
    input logic [KeyWidth-1:0] s5_word_key,
    input logic s6_valid,
    input logic s6_write,
    input logic s6_poison,
    input logic s6_result_poison,
    input logic [Inputs-1:0] s7_reply_valid,
    input logic [FaddLatency-1:0] fadd_busy,
    input logic [FaddLatency-1:0][KeyWidth-1:0] fadd_busy_key,
    input logic fadd_done_valid
);

  // control outputs are never unknown
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s6_valid, s7_reply_valid, fadd_busy, fadd_done_valid}
  ));

  // the stage valids follow the issue
  assert property (@(posedge clk) disable iff (!rst_n) s5_valid |=> s6_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !s5_valid |=> !s6_valid);
  assert property (@(posedge clk) disable iff (!rst_n) s6_write |-> s6_valid);
  assert property (@(posedge clk) disable iff (!rst_n) (s7_reply_valid != '0) |-> $past(s6_valid));

  // poison is cleared by a constant map, never created
  assert property (@(posedge clk) disable iff (!rst_n) (s6_valid && s6_result_poison) |-> s6_poison);

  // fp32 adds leave after the fixed latency
  assert property (@(posedge clk) disable iff (!rst_n)
    (s5_valid && (s5_kind == ALU_FADD)) |-> ##FaddLatency fadd_done_valid);
  assert property (@(posedge clk) disable iff (!rst_n) fadd_done_valid == fadd_busy[FaddLatency-1]);

  // the bank holds a word while its fp32 add is in flight
  for (genvar slot_idx = 0; slot_idx + 1 < FaddLatency; slot_idx++) begin : g_hold
    assert property (@(posedge clk) disable iff (!rst_n)
      !(s5_valid && fadd_busy[slot_idx] && (fadd_busy_key[slot_idx] == s5_word_key)));
  end

  // the completing slot may meet a new operation on its word
  logic unused_done_key;

  assign unused_done_key = ^fadd_busy_key[FaddLatency-1];

  // a later segment follows its group's previous segment in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n)
    s5_continue |-> s5_valid && (s5_kind == ALU_MAP));
  assert property (@(posedge clk) disable iff (!rst_n)
    s5_continue |-> $past(s5_valid && (s5_kind == ALU_MAP)));
  cover property (@(posedge clk) disable iff (!rst_n) s5_continue);

  // operation kinds
  assert property (@(posedge clk) disable iff (!rst_n)
    s5_valid |-> (s5_kind inside {ALU_MAP, ALU_CAS, ALU_FADD}));

endmodule

bind ntw_atomic_alu ntw_atomic_alu_sva #(
    .Width(Width),
    .Inputs(Inputs),
    .KeyWidth(KeyWidth)
) u_atomic_alu_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s5_valid(s5_valid),
    .s5_continue(s5_continue),
    .s5_kind(s5_kind),
    .s5_word_key(s5_word_key),
    .s6_valid(s6_valid),
    .s6_write(s6_write),
    .s6_poison(s6_poison),
    .s6_result_poison(s6_result_poison),
    .s7_reply_valid(s7_reply_valid),
    .fadd_busy(fadd_busy),
    .fadd_busy_key(fadd_busy_key),
    .fadd_done_valid(fadd_done_valid)
);
