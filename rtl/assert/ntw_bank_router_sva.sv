module ntw_bank_router_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned CreditWidth = $clog2(Cfg.queue_depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [Cfg.num_ports-1:0] port_router_valid,
    input logic [Cfg.num_ports-1:0] router_port_ready,
    input req_t [Cfg.num_ports-1:0] port_router_req,
    input logic [Cfg.num_banks-1:0] router_bank_valid,
    input bank_entry_t [Cfg.num_banks-1:0] router_bank_entry,
    input logic [Cfg.num_banks-1:0][CreditWidth-1:0] credit_q,
    input logic [Cfg.num_banks-1:0][CreditWidth-1:0] queue_count,
    input logic [Cfg.num_banks-1:0][1:0] slot_valid_q,
    input logic [Cfg.num_banks-1:0] pop_q
);

  for (genvar bank = 0; bank < Cfg.num_banks; bank++) begin : g_bank
    // every credit is in exactly one place of the loop
    assert property (@(posedge clk) disable iff (!rst_n)
      (32'(credit_q[bank]) + 32'(queue_count[bank]) + 32'(slot_valid_q[bank][0]) +
       32'(slot_valid_q[bank][1]) + 32'(pop_q[bank])) == Cfg.queue_depth);

    // a single has one member at its port; a group holds only combinable atomics on one word
    assert property (@(posedge clk) disable iff (!rst_n)
      (router_bank_valid[bank] && !router_bank_entry[bank].is_group) |->
        router_bank_entry[bank].member[router_bank_entry[bank].port].valid);
    for (genvar port = 0; port < Cfg.num_ports; port++) begin : g_port
      assert property (@(posedge clk) disable iff (!rst_n)
        (router_bank_valid[bank] && !router_bank_entry[bank].is_group &&
         (PortIdWidth'(port) != router_bank_entry[bank].port)) |->
          !router_bank_entry[bank].member[port].valid);
      assert property (@(posedge clk) disable iff (!rst_n)
        (router_bank_valid[bank] && router_bank_entry[bank].is_group &&
         router_bank_entry[bank].member[port].valid) |->
          is_combinable(
          router_bank_entry[bank].member[port].op
      ));
    end

    cover property (@(posedge clk) disable iff (!rst_n) credit_q[bank] == '0);
  end

  // a port request holds until taken
  for (genvar port = 0; port < Cfg.num_ports; port++) begin : g_in
    assert property (@(posedge clk) disable iff (!rst_n)
      (port_router_valid[port] && !router_port_ready[port]) |=>
        (port_router_valid[port] && $stable(
        port_router_req[port]
    )));
  end

endmodule

bind ntw_bank_router ntw_bank_router_sva #(
    .Cfg(Cfg)
) u_bank_router_sva (
    .clk(clk),
    .rst_n(rst_n),
    .port_router_valid(port_router_valid),
    .router_port_ready(router_port_ready),
    .port_router_req(port_router_req),
    .router_bank_valid(router_bank_valid),
    .router_bank_entry(router_bank_entry),
    .credit_q(credit_q),
    .queue_count(queue_count),
    .slot_valid_q(slot_valid_q),
    .pop_q(pop_q)
);
