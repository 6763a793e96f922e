module ntw_bank_issue_sva #(
    parameter int unsigned MshrCountWidth   = 5,
    parameter int unsigned ReplayCountWidth = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [MshrCountWidth-1:0] mshr_free_count,
    input logic [MshrCountWidth-1:0] mshr_free_q,
    input logic [ReplayCountWidth-1:0] replay_free_count,
    input logic [ReplayCountWidth-1:0] replay_free_q,
    input logic issue_enable,
    input logic segment_hold,
    input logic take_snoop,
    input logic fill_blocked,
    input logic mshr_issue_fill_valid,
    input logic mshr_issue_fill_has_data,
    input logic take_fill,
    input logic fadd_slot_reserved
);

  // the registered counts may lag but never promise more than is free
  assert property (@(posedge clk) disable iff (!rst_n) mshr_free_q <= mshr_free_count);
  assert property (@(posedge clk) disable iff (!rst_n) replay_free_q <= replay_free_count);

  // a fill with data never waits for a response lane, so no port's ready holds it or a snoop
  // behind it
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_enable && !segment_hold && !take_snoop && !fill_blocked && mshr_issue_fill_valid
        && mshr_issue_fill_has_data |-> take_fill);

  // no later segment of a group takes the slot in which an fp32 sum writes the array
  assert property (@(posedge clk) disable iff (!rst_n) !(segment_hold && fadd_slot_reserved));

  cover property (@(posedge clk) disable iff (!rst_n) mshr_free_q < mshr_free_count);
  cover property (@(posedge clk) disable iff (!rst_n) mshr_free_q == '0);

endmodule

bind ntw_bank_issue ntw_bank_issue_sva #(
    .MshrCountWidth  (MshrCountWidth),
    .ReplayCountWidth(ReplayCountWidth)
) u_bank_issue_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mshr_free_count(mshr_free_count),
    .mshr_free_q(mshr_free_q),
    .replay_free_count(replay_free_count),
    .replay_free_q(replay_free_q),
    .issue_enable(issue_enable),
    .segment_hold(segment_hold),
    .take_snoop(take_snoop),
    .fill_blocked(fill_blocked),
    .mshr_issue_fill_valid(mshr_issue_fill_valid),
    .mshr_issue_fill_has_data(mshr_issue_fill_has_data),
    .take_fill(take_fill),
    .fadd_slot_reserved(fadd_slot_reserved)
);
