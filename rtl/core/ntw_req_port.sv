module ntw_req_port
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter int unsigned PortId = 0
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_port_enable,

    // cluster side
    input  logic port_req_valid,
    output logic port_req_ready,
    input  req_t port_req,
    output logic port_rsp_valid,
    input  logic port_rsp_ready,
    output rsp_t port_rsp,

    // router side, registered
    output logic port_router_valid,
    input logic router_port_ready,
    output req_t port_router_req,
    output logic [BankIdWidth-1:0] port_router_bank,

    // response lanes from every bank
    input logic [Cfg.num_banks-1:0] bank_port_rsp_valid,
    output logic [Cfg.num_banks-1:0] port_bank_rsp_ready,
    input lane_rsp_t [Cfg.num_banks-1:0] bank_port_rsp
);

  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned ErrorDepth = 2;
  localparam int unsigned ErrorCountWidth = $clog2(ErrorDepth + 1);
  localparam int unsigned Sources = Cfg.num_banks + 1;
  localparam int unsigned ErrorSource = Cfg.num_banks;

  typedef struct packed {
    logic error;
    logic [BankIdWidth-1:0] bank;
    req_t req;
  } held_t;

  // request checks
  logic  in_misaligned;
  logic  in_error;
  held_t in_held;

  always_comb begin
    in_misaligned = 1'b0;
    if (is_atomic(port_req.op)) begin
      in_misaligned = port_req.size64 ? (port_req.addr[2:0] != 3'd0) : (port_req.addr[1:0] != 2'd0);
    end
    in_error = in_misaligned ||
               (port_req.op == OP_RSVD) ||
               ((port_req.op == OP_FADD) && port_req.size64);
    in_held.error = in_error;
    in_held.bank = bank_of(port_req.addr[AddrWidth-1:LineOffsetWidth], BankBits);
    in_held.req = port_req;
  end

  // input register with skid
  logic  main_valid_q;
  held_t main_q;
  logic  skid_valid_q;
  held_t skid_q;
  logic  in_fire;
  logic  error_push_ready;
  logic  main_consume;
  logic  main_load;

  assign port_req_ready = ctrl_port_enable && !skid_valid_q;
  assign in_fire = port_req_valid && port_req_ready;
  assign main_consume = main_valid_q && (main_q.error ? error_push_ready : router_port_ready);
  assign main_load = !main_valid_q || main_consume;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (main_load) begin
        main_valid_q <= skid_valid_q || in_fire;
      end
      if (skid_valid_q && main_load) begin
        skid_valid_q <= 1'b0;
      end else if (in_fire && !main_load) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (main_load && skid_valid_q) begin
      main_q <= skid_q;
    end else if (main_load && in_fire) begin
      main_q <= in_held;
    end
    if (in_fire && !main_load) begin
      skid_q <= in_held;
    end
  end

  assign port_router_valid = main_valid_q && !main_q.error;
  assign port_router_req   = main_q.req;
  assign port_router_bank  = main_q.bank;

  // local error responses
  logic error_push_valid;
  rsp_t error_push_rsp;
  logic error_pop_valid;
  logic error_pop_ready;
  rsp_t error_pop_rsp;
  // the occupancy is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ErrorCountWidth-1:0] error_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign error_push_valid = main_valid_q && main_q.error;

  always_comb begin
    error_push_rsp.tag = main_q.req.tag;
    error_push_rsp.status = ST_ERROR;
    error_push_rsp.data = '0;
  end

  ntw_fifo #(
      .T(rsp_t),
      .Depth(ErrorDepth)
  ) u_error_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(error_push_valid),
      .push_ready(error_push_ready),
      .push_data(error_push_rsp),
      .pop_valid(error_pop_valid),
      .pop_ready(error_pop_ready),
      .pop_data(error_pop_rsp),
      .count(error_count)
  );

  // response return
  logic [Sources-1:0] rsp_request;
  logic [Sources-1:0] rsp_ready;
  rsp_t [Sources-1:0] rsp_source;
  logic unused_rsp_load;
  rsp_t unused_rsp_next;

  assign rsp_request = {error_pop_valid, bank_port_rsp_valid};

  always_comb begin
    for (int unsigned bank = 0; bank < Cfg.num_banks; bank++) begin
      rsp_source[bank] = rsp_t'(bank_port_rsp[bank]);
    end
    rsp_source[ErrorSource] = error_pop_rsp;
  end

  ntw_rr_arb_reg #(
      .T(rsp_t),
      .Width(Sources)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .enable(1'b1),
      .in_valid(rsp_request),
      .in_ready(rsp_ready),
      .in_data(rsp_source),
      .load(unused_rsp_load),
      .load_data(unused_rsp_next),
      .out_valid(port_rsp_valid),
      .out_ready(port_rsp_ready),
      .out_data(port_rsp)
  );

  assign port_bank_rsp_ready = rsp_ready[Cfg.num_banks-1:0];
  assign error_pop_ready = rsp_ready[ErrorSource];

endmodule
