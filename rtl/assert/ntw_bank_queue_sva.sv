module ntw_bank_queue_sva
  import ntw_pkg::*;
#(
    parameter int unsigned Depth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] push_valid,
    input logic head_valid,
    input bank_entry_t head_entry,
    input logic pop,
    input logic [CountWidth-1:0] count
);

  // slots fill in order, and credits keep the queue from overflowing
  assert property (@(posedge clk) disable iff (!rst_n) push_valid[1] |-> push_valid[0]);
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(count) + 32'(push_valid[0]) + 32'(push_valid[1])) <= (Depth + 32'(head_valid && pop)));

  // the head holds until popped
  assert property (@(posedge clk) disable iff (!rst_n)
    (head_valid && !pop) |=> (head_valid && $stable(
      head_entry
  )));

  cover property (@(posedge clk) disable iff (!rst_n) count == CountWidth'(Depth));
  cover property (@(posedge clk) disable iff (!rst_n) push_valid == 2'b11);

endmodule

bind ntw_bank_queue ntw_bank_queue_sva #(
    .Depth(Depth)
) u_bank_queue_sva (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .head_valid(head_valid),
    .head_entry(head_entry),
    .pop(pop),
    .count(count)
);
