module ntw_bias_walker_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Banks = Cfg.num_banks,
    localparam int unsigned PendingCountWidth = $clog2(2 ** SnoopIdWidth + 1),
    localparam int unsigned LossDelay = 4,
    localparam int unsigned Slots = acquire_slots(Cfg.num_banks, Cfg.num_mshrs),
    localparam int unsigned SlotCountWidth = $clog2(Slots + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [Banks-1:0] bank_bias_op_done_valid,
    input logic [Banks-1:0] bank_bias_op_done_acquire,
    input logic [SlotCountWidth-1:0] acquire_open_q[Banks],
    input logic [Banks-1:0] op_load_acquire,
    input logic [Banks-1:0] op_tag_pending,
    input logic [Banks-1:0] bank_bias_lost,
    input logic walker_command_flipping,
    input logic walker_command_to_device,
    input logic walker_command_device,
    input logic walker_command_protect,
    input logic walker_command_frozen,
    input logic walker_table_command_req,
    input logic walker_table_command_update,
    input logic walker_table_snoop_req,
    input logic table_walker_command_done,
    input logic table_walker_read_failed,
    input logic table_walker_held,
    input logic tracker_walker_snoop_checked,
    input logic tracker_walker_record_valid,
    input logic [PendingCountWidth-1:0] walker_tracker_pending_free,
    input logic host_walker_page_busy,
    input logic command_commit,
    input logic command_aborted_q,
    input logic command_op_taken,
    input logic command_line_lost,
    input logic [$clog2(Banks * (4 + Slots) + 1)-1:0] command_done_count,
    input logic [$clog2(Banks * (4 + Slots) + 1)-1:0] command_outstanding_q,
    input logic bias_ctrl_done,
    input logic bias_ctrl_aborted
);

  // the commit follows a freeze of the loss-report delay with no loss, no snoop of the page
  // checked and no snoop of it open
  logic [LossDelay-1:0] quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else begin
      quiet_q <= {quiet_q[LossDelay-2:0], (bank_bias_lost == '0) && !tracker_walker_snoop_checked
                  && !host_walker_page_busy && !command_line_lost};
    end
  end

  // the banks have held the freeze for the loss-report delay when the commit is taken; they
  // see it one cycle after the walker
  logic [LossDelay+1:0] frozen_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_cycles_q <= '0;
    end else if (!walker_command_frozen) begin
      frozen_cycles_q <= '0;
    end else if (frozen_cycles_q != '1) begin
      frozen_cycles_q <= frozen_cycles_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      command_commit |-> (quiet_q == '1) && (bank_bias_lost == '0)
                         && !tracker_walker_snoop_checked && !host_walker_page_busy
                         && walker_command_frozen
                         && (frozen_cycles_q >= (LossDelay + 2)'(LossDelay + 1)));

  // an aborted flip sends no more line operations, never answers device bias for its page and
  // ends aborted
  assert property (@(posedge clk) disable iff (!rst_n)
      command_aborted_q |-> !command_op_taken && !command_commit);
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_command_to_device && walker_command_device |-> !command_aborted_q);
  assert property (@(posedge clk) disable iff (!rst_n) bias_ctrl_aborted |-> bias_ctrl_done);

  // A flip to host bias never aborts. A failed read ends a flip to device bias aborted in the
  // next cycle, a failed probe starts the walk of a flip to host bias, and a failed update
  // read completes it with the page owed host bias, or walks the page again when the table unit
  // has no owed entry for it. The flag is clear during the update, so the page's bias checks
  // then are unchanged.
  logic command_read_failed;

  assign command_read_failed = table_walker_command_done && table_walker_read_failed;

  assert property (@(posedge clk) disable iff (!rst_n)
      bias_ctrl_aborted |-> walker_command_to_device);
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_table_command_update |-> !command_aborted_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      command_read_failed && walker_command_to_device |=> bias_ctrl_aborted);
  assert property (@(posedge clk) disable iff (!rst_n)
      command_read_failed && !walker_command_to_device && !walker_table_command_update
      |=> !bias_ctrl_done && walker_command_device);
  assert property (@(posedge clk) disable iff (!rst_n)
      command_read_failed && !walker_command_to_device && walker_table_command_update
      && !table_walker_held |=> bias_ctrl_done && !bias_ctrl_aborted);
  assert property (@(posedge clk) disable iff (!rst_n)
      table_walker_command_done && table_walker_held
      |-> !walker_command_to_device && walker_table_command_update);
  assert property (@(posedge clk) disable iff (!rst_n)
      table_walker_command_done && table_walker_held |=> !bias_ctrl_done && walker_command_device);

  cover property (@(posedge clk) disable iff (!rst_n)
      command_read_failed && !walker_command_to_device && !walker_table_command_update);
  cover property (@(posedge clk) disable iff (!rst_n) table_walker_command_done && table_walker_held);

  // the page stays out of victim choice from before its commit until its tags are converted
  assert property (@(posedge clk) disable iff (!rst_n)
      command_commit |=> walker_command_protect && walker_command_device);
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_command_frozen |-> walker_command_protect);

  // every completion belongs to an operation in flight, and a bank has at most one acquisition
  // per slot
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_bias_op_done_valid[bank] && !bank_bias_op_done_acquire[bank]
        |-> op_tag_pending[bank]);
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_bias_op_done_valid[bank] && bank_bias_op_done_acquire[bank]
        |-> (acquire_open_q[bank] != '0));
    assert property (@(posedge clk) disable iff (!rst_n)
        op_load_acquire[bank] |-> (acquire_open_q[bank] < SlotCountWidth'(Slots)));
  end

  // a context never completes more operations than it has in flight
  assert property (@(posedge clk) disable iff (!rst_n)
      command_done_count <= command_outstanding_q);

  // pages are recorded only into room, and table requests come only from a flipping context
  assert property (@(posedge clk) disable iff (!rst_n)
      tracker_walker_record_valid |-> (walker_tracker_pending_free != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_table_command_req |-> walker_command_flipping);
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_table_snoop_req |-> (walker_tracker_pending_free != PendingCountWidth'(2 ** SnoopIdWidth)));

  cover property (@(posedge clk) disable iff (!rst_n) command_commit);
  cover property (@(posedge clk) disable iff (!rst_n) bias_ctrl_aborted);
  cover property (@(posedge clk) disable iff (!rst_n) op_tag_pending == '1);

endmodule

bind ntw_bias_walker ntw_bias_walker_sva #(.Cfg(Cfg)) u_bias_walker_sva (.*);
