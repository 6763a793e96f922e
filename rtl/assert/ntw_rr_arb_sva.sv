module ntw_rr_arb_sva #(
  parameter int unsigned Width = 4
) (
  input logic clk,
  input logic rst_n,
  input logic [Width-1:0] request,
  input logic [Width-1:0] grant
);

  // one grant, only to a requester, whenever anyone asks
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) |-> (grant != '0));

endmodule

bind ntw_rr_arb ntw_rr_arb_sva #(
  .Width(Width)
) u_rr_arb_sva (
  .clk(clk),
  .rst_n(rst_n),
  .request(request),
  .grant(grant)
);
