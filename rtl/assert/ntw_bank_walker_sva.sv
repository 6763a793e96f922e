module ntw_bank_walker_sva
  import ntw_pkg::*;
(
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
    input logic acquire_valid_q,
    input logic acquire_report_q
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

  // an acquisition completes once, within a cycle of its result
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_bias_op_done_valid && bank_bias_op_done_acquire |-> acquire_valid_q && acquire_report_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      acquire_report_q |-> ##[0:1] (bank_bias_op_done_valid && bank_bias_op_done_acquire));

  cover property (@(posedge clk) disable iff (!rst_n) acquire_valid_q && line_op_valid_q);

endmodule

bind ntw_bank_walker ntw_bank_walker_sva u_bank_walker_sva (.*);
