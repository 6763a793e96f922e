module ntw_bias_table_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Copies = Cfg.bias_copies
) (
    input logic clk,
    input logic rst_n,
    input logic [Copies-1:0] lookup_table_miss_valid,
    input logic [Copies-1:0] table_lookup_miss_pop,
    input logic table_take_snoop,
    input logic table_take_command,
    input logic table_take_fill,
    input logic reads_table_empty,
    input logic walker_table_command_update,
    input logic table_update_q,
    input logic bias_mem_wr_valid
);

  // one request taken at a time, and a read-modify-write only with no snoop read in flight
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {table_take_snoop, table_take_command, table_take_fill}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      table_take_snoop || (table_take_command && walker_table_command_update)
      |-> reads_table_empty);

  // a fill answers the miss at the head of its own copy
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      table_lookup_miss_pop
  ) && ((table_lookup_miss_pop & ~lookup_table_miss_valid) == '0));

  // only an update writes the table
  assert property (@(posedge clk) disable iff (!rst_n) bias_mem_wr_valid |-> table_update_q);

endmodule

bind ntw_bias_table ntw_bias_table_sva #(.Cfg(Cfg)) u_bias_table_sva (.*);
