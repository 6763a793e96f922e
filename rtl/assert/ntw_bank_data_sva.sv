module ntw_bank_data_sva #(
    parameter int unsigned SegmentCountWidth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic late_s2_valid,
    input logic follow_start_s2,
    input logic [SegmentCountWidth-1:0] follow_left_q,
    input logic alu_valid_s5,
    input logic alu_continue_s5,
    input logic chain_write_s6,
    input logic late_valid_s6,
    input logic late_atomic_s6,
    input logic late_snoop_s6,
    input logic fadd_done_valid,
    input logic op_write_valid_s6,
    input logic displaced_valid_q
);

  // a later segment takes a slot that the issue stage left empty
  assert property (@(posedge clk) disable iff (!rst_n) (follow_left_q != '0) |-> !late_s2_valid);
  assert property (@(posedge clk) disable iff (!rst_n) follow_start_s2 |-> (follow_left_q == '0));

  // the slots after a later segment start carry the group to the alu
  assert property (@(posedge clk) disable iff (!rst_n)
    follow_start_s2 |-> ##3 alu_valid_s5 && !alu_continue_s5 ##1 alu_continue_s5);

  cover property (@(posedge clk) disable iff (!rst_n) follow_start_s2);

  // the chain's registered fill words belong to the fill pass now at s6, which has no alu word
  assert property (@(posedge clk) disable iff (!rst_n)
    chain_write_s6 |-> (late_valid_s6 && !late_atomic_s6));
  cover property (@(posedge clk) disable iff (!rst_n) chain_write_s6);

  // a sum displaces only a snoop's scrub, and never while an earlier displaced write waits
  assert property (@(posedge clk) disable iff (!rst_n)
    fadd_done_valid && op_write_valid_s6 |-> late_valid_s6 && late_snoop_s6 && !late_atomic_s6);
  assert property (@(posedge clk) disable iff (!rst_n)
    fadd_done_valid && op_write_valid_s6 |-> !displaced_valid_q);
  cover property (@(posedge clk) disable iff (!rst_n) fadd_done_valid && op_write_valid_s6);

endmodule

bind ntw_bank_data ntw_bank_data_sva #(
    .SegmentCountWidth(SegmentCountWidth)
) u_bank_data_sva (
    .clk(clk),
    .rst_n(rst_n),
    .late_s2_valid(late_s2.valid),
    .follow_start_s2(follow_start_s2),
    .follow_left_q(follow_left_q),
    .alu_valid_s5(alu_valid_s5),
    .alu_continue_s5(alu_continue_s5),
    .chain_write_s6(chain_data_write_mask_s6 != '0),
    .late_valid_s6(late_s6_q.valid),
    .late_atomic_s6(late_s6_q.atomic),
    .late_snoop_s6(late_s6_q.snoop),
    .fadd_done_valid(alu_fadd_done_valid),
    .op_write_valid_s6(op_write_s6.valid),
    .displaced_valid_q(displaced_valid_q)
);
