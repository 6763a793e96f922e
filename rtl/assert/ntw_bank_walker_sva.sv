module ntw_bank_walker_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Slots = acquire_slots(Cfg.num_banks, Cfg.num_mshrs)
) (
    input logic clk,
    input logic rst_n,
    input logic bias_bank_op_valid,
    input logic bank_bias_op_ready,
    input line_op_t bias_bank_op,
    input logic bank_bias_op_done_valid,
    input logic bank_bias_op_done_acquire,
    input logic line_op_valid_q,
    // only the operation field is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input line_op_t line_op_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Slots-1:0] acquire_valid_q,
    input logic [Slots-1:0] acquire_report_q,
    input logic [Slots-1:0][LineAddrWidth-1:0] acquire_line_q,
    input logic [Slots-1:0] acquire_busy_q,
    input logic [$clog2(Slots > 1 ? Slots : 2)-1:0] acquire_slot_s2_q,
    input logic walk_acquire_s2,
    input logic bias_bank_flip_abort,
    input logic walk_mark_s2,
    input logic walk_alloc_s2,
    input logic walk_valid_s2,
    input logic walk_range_s2,
    input line_op_e walk_op_s2,
    input logic hit_s2,
    input line_state_e hit_state_s2,
    input logic mshr_live_s2,
    input logic mshr_bias_wait_s2,
    input logic mshr_device_bias_s2,
    input logic evict_live_s2,
    input logic walk_retry_s2
);

  // An acquisition can wait for a host grant, so it never sits in the line operation slot,
  // where it would hold up the walks of snoop-started flips.
  assert property (@(posedge clk) disable iff (!rst_n)
      line_op_valid_q |-> (line_op_q.op != LOP_ACQUIRE));

  // operation handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_bank_op_valid && !bank_bias_op_ready |=> bias_bank_op_valid && $stable(
      bias_bank_op
  ));

  // an acquisition completes once, and a result waits at most a cycle to be reported
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_bias_op_done_valid && bank_bias_op_done_acquire
      |-> ((acquire_valid_q & acquire_report_q) != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      (acquire_report_q != '0) |-> ##[0:1] (bank_bias_op_done_valid && bank_bias_op_done_acquire));

  // a line is acquired in one slot at a time, and a slot has one pass in flight
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    for (genvar other = slot + 1; other < Slots; other++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n)
          acquire_valid_q[slot] && acquire_valid_q[other]
          |-> (acquire_line_q[slot] != acquire_line_q[other]));
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_acquire_s2 |-> acquire_busy_q[acquire_slot_s2_q]);

  // an aborted flip's acquisition passes take no mshr and mark none
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_bank_flip_abort && walk_acquire_s2 |-> !walk_mark_s2 && !walk_alloc_s2);

  // An mshr in its bias lookup holds no copy of its line, and no line operation but an
  // acquisition waits for it, because a flip walked after the operation can hold the lookup.
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_s2 && !walk_range_s2 && mshr_live_s2 && mshr_bias_wait_s2 |-> !hit_s2);
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_s2 && !walk_range_s2 && (walk_op_s2 != LOP_ACQUIRE) && mshr_live_s2
      && mshr_bias_wait_s2 && !evict_live_s2 |-> !walk_retry_s2);

  // An mshr whose lookup answered device bias fills its line in DC and writes make it DD, so a
  // conversion that passes over it leaves no E or M line behind.
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_s2 && !walk_range_s2 && mshr_live_s2 && mshr_device_bias_s2 && hit_s2
      |-> !(hit_state_s2 inside {LS_E, LS_M}));
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_s2 && !walk_range_s2 && (walk_op_s2 == LOP_TO_DEVICE) && mshr_live_s2
      && mshr_device_bias_s2 && !evict_live_s2 |-> !walk_retry_s2);

  cover property (@(posedge clk) disable iff (!rst_n) (acquire_valid_q != '0) && line_op_valid_q);
  cover property (@(posedge clk) disable iff (!rst_n)
      $countones(acquire_valid_q & ~acquire_report_q) > 1);
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_valid_s2 && !walk_range_s2 && (walk_op_s2 == LOP_TO_DEVICE) && mshr_live_s2
      && mshr_bias_wait_s2);
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_valid_s2 && !walk_range_s2 && (walk_op_s2 == LOP_TO_DEVICE) && mshr_live_s2
      && mshr_device_bias_s2);

endmodule

bind ntw_bank_walker ntw_bank_walker_sva #(.Cfg(Cfg)) u_bank_walker_sva (.*);
