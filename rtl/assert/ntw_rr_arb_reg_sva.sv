module ntw_rr_arb_reg_sva #(
    parameter type T = logic,
    parameter int unsigned Width = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [Width-1:0] in_valid,
    input logic [Width-1:0] in_ready,
    input T [Width-1:0] in_data,
    input logic load,
    input T load_data,
    input logic out_valid,
    input logic out_ready,
    input T out_data
);

  // one winner, taken only while it asks
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      in_ready
  ) && ((in_ready & ~in_valid) == '0));
  assert property (@(posedge clk) disable iff (!rst_n) (in_ready != '0) == load);

  // the winner's payload is what the register takes
  assert property (@(posedge clk) disable iff (!rst_n) load |=> out_valid && (out_data == $past(
      load_data
  )));
  for (genvar source = 0; source < Width; source++) begin : g_source
    assert property (@(posedge clk) disable iff (!rst_n)
        in_ready[source] |-> (load_data == in_data[source]));
  end

  // a presented payload holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready && load);

endmodule

bind ntw_rr_arb_reg ntw_rr_arb_reg_sva #(
    .T(T),
    .Width(Width)
) u_rr_arb_reg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .load(load),
    .load_data(load_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data)
);
