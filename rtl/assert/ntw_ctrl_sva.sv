module ntw_ctrl_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge
) (
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic [31:0] apb_prdata,
    input logic [Cfg.num_banks-1:0] ctrl_bank_range_valid,
    input logic [Cfg.num_banks-1:0] bank_ctrl_range_ready,
    input range_op_t ctrl_bank_range,
    input logic ctrl_bias_cmd_valid,
    input logic bias_ctrl_cmd_ready,
    input logic [PageAddrWidth-1:0] ctrl_bias_cmd_page,
    input logic ctrl_bias_cmd_to_device,
    input logic [4:0] log_count
);

  // no wait states, and error or data only in the access phase
  assert property (@(posedge clk) disable iff (!rst_n) (apb_psel && apb_penable) |-> apb_pready);
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> (apb_psel && apb_penable));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(apb_psel && apb_penable) |-> (apb_prdata == '0));

  // range and flip commands hold until taken
  for (genvar bank = 0; bank < Cfg.num_banks; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
      (ctrl_bank_range_valid[bank] && !bank_ctrl_range_ready[bank]) |=>
        (ctrl_bank_range_valid[bank] && $stable(
        ctrl_bank_range
    )));
  end
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctrl_bias_cmd_valid && !bias_ctrl_cmd_ready) |=>
      (ctrl_bias_cmd_valid && $stable(
      ctrl_bias_cmd_page
  ) && $stable(
      ctrl_bias_cmd_to_device
  )));

  // error log occupancy
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= 5'd16);

  cover property (@(posedge clk) disable iff (!rst_n) apb_pslverr);
  cover property (@(posedge clk) disable iff (!rst_n) log_count == 5'd16);
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_bank_range_valid != '0);

endmodule

bind ntw_ctrl ntw_ctrl_sva #(
    .Cfg(Cfg)
) u_ctrl_sva (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .apb_prdata(apb_prdata),
    .ctrl_bank_range_valid(ctrl_bank_range_valid),
    .bank_ctrl_range_ready(bank_ctrl_range_ready),
    .ctrl_bank_range(ctrl_bank_range),
    .ctrl_bias_cmd_valid(ctrl_bias_cmd_valid),
    .bias_ctrl_cmd_ready(bias_ctrl_cmd_ready),
    .ctrl_bias_cmd_page(ctrl_bias_cmd_page),
    .ctrl_bias_cmd_to_device(ctrl_bias_cmd_to_device),
    .log_count(log_count)
);
