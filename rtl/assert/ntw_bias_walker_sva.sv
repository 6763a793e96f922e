module ntw_bias_walker_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Banks = Cfg.num_banks
) (
    input logic clk,
    input logic rst_n,
    input logic [Banks-1:0] bank_bias_op_done_valid,
    input logic [Banks-1:0] op_tag_pending,
    input logic walker_command_flipping,
    input logic walker_snoop_flipping,
    input logic walker_table_command_req,
    input logic walker_table_snoop_req,
    input logic walker_command_hold,
    input logic walker_command_updating,
    input logic command_completing_q,
    input logic host_walker_page_busy,
    input logic [LinesPerPage-1:0] command_owned_next
);

  // the completion step starts only with every line owned and no snoop of the page open
  assert property (@(posedge clk) disable iff (!rst_n)
      !command_completing_q ##1 command_completing_q
      |-> $past(!host_walker_page_busy && (command_owned_next == '1)));

  // snoop lookups stay held until every line is in a device state
  assert property (@(posedge clk) disable iff (!rst_n)
      command_completing_q |-> walker_command_hold);
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_command_updating |-> !walker_command_hold);

  // every completion belongs to an operation in flight
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_bias_op_done_valid[bank] |-> op_tag_pending[bank]);
  end

  // table requests come only from a context that is flipping
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_table_command_req |-> walker_command_flipping);
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_table_snoop_req |-> walker_snoop_flipping);

  cover property (@(posedge clk) disable iff (!rst_n) op_tag_pending == '1);

endmodule

bind ntw_bias_walker ntw_bias_walker_sva #(.Cfg(Cfg)) u_bias_walker_sva (.*);
