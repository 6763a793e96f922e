module ntw_bias_snoop_reads_sva
  import ntw_pkg::*;
#(
    localparam int unsigned SnoopReads = 16,
    localparam int unsigned SnoopReadIdxWidth = $clog2(SnoopReads)
) (
    input logic clk,
    input logic rst_n,
    input logic walker_table_snoop_req,
    input logic walker_table_command_req,
    input logic walker_table_command_update,
    input logic table_reads_take_snoop,
    input logic table_reads_take_command,
    input logic issue_load,
    input logic issue_valid_q,
    input logic bias_mem_rd_valid,
    input mem_rd_req_t bias_mem_rd,
    input logic lookup_reads_miss_valid,
    input logic unused_host_room,
    input logic read_rsp,
    input logic unused_answer_room,
    input logic [SnoopReads-1:0] read_busy_q,
    input logic [SnoopReadIdxWidth-1:0] read_rsp_slot,
    input logic table_reads_reading,
    input logic table_reads_repeat,
    input logic table_reads_updating,
    input logic engine_present,
    input logic engine_hold_q
);

  // a walker's table update waits for at most 48 snoop read loads
  localparam int unsigned UpdateLimit = 48;
  localparam int unsigned UpdateWidth = $clog2(UpdateLimit + 2);
  logic update_requested;
  logic [UpdateWidth-1:0] update_loads_q;

  assign update_requested = walker_table_snoop_req
      || (walker_table_command_req && walker_table_command_update);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_loads_q <= '0;
    end else if (!update_requested || table_reads_take_snoop || table_reads_take_command) begin
      update_loads_q <= '0;
    end else if (issue_load && (update_loads_q <= UpdateWidth'(UpdateLimit))) begin
      update_loads_q <= update_loads_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) update_loads_q <= UpdateWidth'(UpdateLimit));
  cover property (@(posedge clk) disable iff (!rst_n) update_loads_q == UpdateWidth'(UpdateLimit));

  // the miss and answer queues are sized so that neither refuses an entry
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_reads_miss_valid |-> unused_host_room);
  assert property (@(posedge clk) disable iff (!rst_n) read_rsp |-> unused_answer_room);

  // the repeat of a walker read after an error goes to the port ahead of every snoop read but
  // one already presented, and no snoop read is loaded from an update's start to its answer
  assert property (@(posedge clk) disable iff (!rst_n)
      table_reads_reading && table_reads_repeat |-> !engine_present || engine_hold_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_hold_q |-> engine_present && bias_mem_rd_valid && $stable(bias_mem_rd));
  assert property (@(posedge clk) disable iff (!rst_n) table_reads_updating |-> !issue_load);
  cover property (@(posedge clk) disable iff (!rst_n)
      table_reads_reading && table_reads_repeat && issue_valid_q);

  // every read answer returns to a slot in flight
  assert property (@(posedge clk) disable iff (!rst_n) read_rsp |-> read_busy_q[read_rsp_slot]);

endmodule

bind ntw_bias_snoop_reads ntw_bias_snoop_reads_sva u_bias_snoop_reads_sva (.*);
