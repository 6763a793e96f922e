module ntw_data_array_sva
  import ntw_pkg::*;
#(
    parameter int unsigned WbDepth = 8,
    parameter int unsigned WbHoldMargin = 6,
    parameter int unsigned SetWidth = 8,
    parameter int unsigned WayWidth = 4,
    parameter int unsigned SubArrays = 4
) (
    input logic clk,
    input logic rst_n,
    input logic s2_op_valid,
    input logic s2_rd_valid,
    input logic s4_rd_valid,
    input logic staged_valid_q,
    input logic wr_merge,
    input logic wr_through,
    input logic [WbDepth-1:0] entry_free,
    input logic [WbDepth-1:0] wb_valid_q,
    input logic [WbDepth-1:0][SetWidth-1:0] wb_set_q,
    input logic [WbDepth-1:0][WayWidth-1:0] wb_way_q,
    input logic [WbDepth-1:0] wr_match,
    input logic [SubArrays-1:0] sub_slot,
    input logic [SubArrays-1:0] drain_valid,
    input logic [SubArrays-1:0] through_valid,
    input logic wb_almost_full
);

  // reads come back two cycles later
  assert property (@(posedge clk) disable iff (!rst_n) s2_rd_valid |-> ##2 s4_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !s2_rd_valid |-> ##2 !s4_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s4_rd_valid, wb_valid_q}));

  // no write is lost: the staged write merges, writes through or finds an entry
  assert property (@(posedge clk) disable iff (!rst_n)
    staged_valid_q |-> (wr_merge || wr_through || (entry_free != '0)));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_match));

  // a read comes with its operation, and the sub-array it takes gets no write
  assert property (@(posedge clk) disable iff (!rst_n) s2_rd_valid |-> s2_op_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
    (sub_slot & (drain_valid | through_valid)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sub_slot));

  // one entry per line
  for (genvar first = 0; first < WbDepth; first++) begin : g_unique
    for (genvar second = first + 1; second < WbDepth; second++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
        !(wb_valid_q[first] && wb_valid_q[second] && (wb_set_q[first] == wb_set_q[second])
          && (wb_way_q[first] == wb_way_q[second])));
    end
  end

  // a full buffer has raised the hold, and without the hold the next count is within the margin
  assert property (@(posedge clk) disable iff (!rst_n) (wb_valid_q == '1) |-> wb_almost_full);
  assert property (@(posedge clk) disable iff (!rst_n)
    !wb_almost_full |=> ($countones(wb_valid_q) < (WbDepth - WbHoldMargin)));

endmodule

bind ntw_data_array ntw_data_array_sva #(
    .WbDepth(WbDepth),
    .WbHoldMargin(WbHoldMargin),
    .SetWidth(SetWidth),
    .WayWidth(WayWidth),
    .SubArrays(SubArrays)
) u_data_array_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s2_op_valid(s2_op_valid),
    .s2_rd_valid(s2_rd_valid),
    .s4_rd_valid(s4_rd_valid),
    .staged_valid_q(staged_valid_q),
    .wr_merge(wr_merge),
    .wr_through(wr_through),
    .entry_free(entry_free),
    .wb_valid_q(wb_valid_q),
    .wb_set_q(wb_set_q),
    .wb_way_q(wb_way_q),
    .wr_match(wr_match),
    .sub_slot(sub_slot),
    .drain_valid(drain_valid),
    .through_valid(through_valid),
    .wb_almost_full(wb_almost_full)
);
