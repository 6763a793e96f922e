module ntw_fifo_sva #(
  parameter int unsigned Depth = 4,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input logic clk,
  input logic rst_n,
  input logic push_valid,
  input logic push_ready,
  input logic pop_valid,
  input logic pop_ready,
  input logic [CountWidth-1:0] count
);

  // occupancy bounds
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

  // count follows the handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
    (push_valid && push_ready && !(pop_valid && pop_ready)) |=> count == $past(count) + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop_valid && pop_ready && !(push_valid && push_ready)) |=> count == $past(count) - 1'b1);

  // a full fifo refuses pushes
  assert property (@(posedge clk) disable iff (!rst_n) (count == CountWidth'(Depth)) |-> !push_ready);

endmodule

bind ntw_fifo ntw_fifo_sva #(
  .Depth(Depth)
) u_fifo_sva (
  .clk(clk),
  .rst_n(rst_n),
  .push_valid(push_valid),
  .push_ready(push_ready),
  .pop_valid(pop_valid),
  .pop_ready(pop_ready),
  .count(count)
);
