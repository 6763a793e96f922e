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
    input logic reads_table_rsp,
    input mem_rd_rsp_t mem_bias_rd,
    input logic bias_mem_wr_valid,
    input logic table_walker_command_done,
    input logic table_walker_snoop_done,
    input logic table_walker_read_failed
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

  // a walker read that returned an error or poison is answered failed, and an update with such
  // a read writes nothing
  logic rsp_bad;
  logic read_bad_q;

  assign rsp_bad = reads_table_rsp && (mem_bias_rd.poison || mem_bias_rd.error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bad_q <= 1'b0;
    end else if (table_take_snoop || table_take_command || table_take_fill) begin
      read_bad_q <= 1'b0;
    end else if (rsp_bad) begin
      read_bad_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      read_bad_q && table_update_q |-> !bias_mem_wr_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      read_bad_q && (table_walker_command_done || table_walker_snoop_done)
      |-> table_walker_read_failed);
  assert property (@(posedge clk) disable iff (!rst_n)
      table_walker_read_failed |-> read_bad_q
                                   && (table_walker_command_done || table_walker_snoop_done));

  cover property (@(posedge clk) disable iff (!rst_n)
      table_walker_read_failed && table_walker_command_done && table_update_q);
  cover property (@(posedge clk) disable iff (!rst_n)
      table_walker_read_failed && table_walker_command_done && !table_update_q);
  cover property (@(posedge clk) disable iff (!rst_n)
      table_walker_read_failed && table_walker_snoop_done);

  logic unused_rsp_fields;

  assign unused_rsp_fields = ^{mem_bias_rd.index, mem_bias_rd.data};

endmodule

bind ntw_bias_table ntw_bias_table_sva #(.Cfg(Cfg)) u_bias_table_sva (.*);
