module ntw_bias_lookup_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned GroupBanks = Cfg.num_banks / Cfg.bias_copies
) (
    input logic clk,
    input logic rst_n,
    input logic [GroupBanks-1:0] bank_lookup_req_valid,
    input logic [GroupBanks-1:0] lookup_bank_req_ready,
    input logic host_lookup_req_valid,
    input logic lookup_host_req_ready,
    input logic table_lookup_finish,
    input logic miss_push,
    input logic unused_miss_room
);

  // one lookup enters at a time, only while presented, and never in the install cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lookup_bank_req_ready, lookup_host_req_ready}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      ((lookup_bank_req_ready & ~bank_lookup_req_valid) == '0)
      && (!lookup_host_req_ready || host_lookup_req_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
      table_lookup_finish |-> (lookup_bank_req_ready == '0) && !lookup_host_req_ready);

  // the bank room check keeps a place in the miss queue for every bank lookup taken
  assert property (@(posedge clk) disable iff (!rst_n) miss_push |-> unused_miss_room);

endmodule

bind ntw_bias_lookup ntw_bias_lookup_sva #(.Cfg(Cfg)) u_bias_lookup_sva (.*);
