module ntw_bias_cover (
    input logic clk,
    input logic rst_n,
    input logic ctrl_bias_cmd_valid,
    input logic bias_ctrl_cmd_ready,
    input logic ctrl_bias_cmd_to_device,
    input logic record_valid,
    input logic bias_ctrl_aborted
);

  // flips in each direction, the snoop-started one and an aborted one
  flip_to_device :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_bias_cmd_valid && bias_ctrl_cmd_ready && ctrl_bias_cmd_to_device);
  flip_to_host :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_bias_cmd_valid && bias_ctrl_cmd_ready && !ctrl_bias_cmd_to_device);
  flip_by_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) record_valid);
  flip_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) bias_ctrl_aborted);

endmodule

bind ntw_bias_tracker ntw_bias_cover u_bias_cover (.*);
