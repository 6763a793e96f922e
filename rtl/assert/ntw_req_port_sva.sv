module ntw_req_port_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_port_enable,
    input logic port_req_ready,
    input logic port_rsp_valid,
    input logic port_rsp_ready,
    input rsp_t port_rsp,
    input logic port_router_valid,
    input logic router_port_ready,
    input req_t port_router_req,
    input logic [BankIdWidth-1:0] port_router_bank,
    input logic [Cfg.num_banks-1:0] bank_port_rsp_valid,
    input logic [Cfg.num_banks-1:0] port_bank_rsp_ready
);

  localparam int unsigned BankBits = $clog2(Cfg.num_banks);

  function automatic logic request_error(input opcode_e op, input logic size64,
                                         input logic [2:0] offset);
    logic misaligned;
    misaligned = is_atomic(op) && (size64 ? (offset != 3'd0) : (offset[1:0] != 2'd0));
    return misaligned || (op == OP_RSVD) || ((op == OP_FADD) && size64);
  endfunction

  // nothing is taken while the port is disabled
  assert property (@(posedge clk) disable iff (!rst_n) port_req_ready |-> ctrl_port_enable);

  // the router sees only legal requests, hashed to their bank
  assert property (@(posedge clk) disable iff (!rst_n) port_router_valid |-> !request_error(
      port_router_req.op, port_router_req.size64, port_router_req.addr[2:0]
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    port_router_valid |->
      port_router_bank == bank_of(
      port_router_req.addr[AddrWidth-1:LineOffsetWidth], BankBits
  ));

  // router handshake holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    (port_router_valid && !router_port_ready) |=>
      (port_router_valid && $stable(
      port_router_req
  ) && $stable(
      port_router_bank
  )));

  // response handshake holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    (port_rsp_valid && !port_rsp_ready) |=> (port_rsp_valid && $stable(
      port_rsp
  )));
  assert property (@(posedge clk) disable iff (!rst_n) port_rsp_valid |-> port_rsp.status != ST_RSVD);

  // one lane at a time, and only a lane that offers
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_bank_rsp_ready));
  assert property (@(posedge clk) disable iff (!rst_n) (port_bank_rsp_ready & ~bank_port_rsp_valid) == '0);

  cover property (@(posedge clk) disable iff (!rst_n) port_router_valid && !router_port_ready);
  cover property (@(posedge clk) disable iff (!rst_n) port_rsp_valid && !port_rsp_ready);
  cover property (@(posedge clk) disable iff (!rst_n) port_rsp_valid && port_rsp.status == ST_ERROR);

endmodule

bind ntw_req_port ntw_req_port_sva #(
    .Cfg(Cfg)
) u_req_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_port_enable(ctrl_port_enable),
    .port_req_ready(port_req_ready),
    .port_rsp_valid(port_rsp_valid),
    .port_rsp_ready(port_rsp_ready),
    .port_rsp(port_rsp),
    .port_router_valid(port_router_valid),
    .router_port_ready(router_port_ready),
    .port_router_req(port_router_req),
    .port_router_bank(port_router_bank),
    .bank_port_rsp_valid(bank_port_rsp_valid),
    .port_bank_rsp_ready(port_bank_rsp_ready)
);
