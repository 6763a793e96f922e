module ntw_rr_arb_hold_sva #(
    parameter int unsigned Width = 4,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [Width-1:0] request,
    input logic valid,
    input logic ready,
    input logic [IndexWidth-1:0] index
);

  // the grant holds while the channel stalls
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(index));

  // the presented index is a requester
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> request[index]);

  cover property (@(posedge clk) disable iff (!rst_n) valid && !ready);
  cover property (@(posedge clk) disable iff (!rst_n) valid && ready ##1 valid);

endmodule

bind ntw_rr_arb_hold ntw_rr_arb_hold_sva #(
    .Width(Width)
) u_rr_arb_hold_sva (
    .clk(clk),
    .rst_n(rst_n),
    .request(request),
    .valid(valid),
    .ready(ready),
    .index(index)
);
