module ntw_bank_router_formal
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgFormal,
    // free address and tag bits; the rest are zero
    parameter int unsigned AddrBits = 7,
    parameter int unsigned TagBits = 2,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned Banks = Cfg.num_banks,
    localparam int unsigned BankBits = (Banks > 1) ? $clog2(Banks) : 0
) (
    input logic clk,
    input logic rst_n,
    input logic [Ports-1:0] port_router_valid,
    input opcode_e [Ports-1:0] port_op,
    input logic [Ports-1:0] port_size64,
    input logic [Ports-1:0][AddrBits-1:0] port_addr,
    input logic [Ports-1:0][TagBits-1:0] port_tag,
    input logic [Banks-1:0] bank_router_pop,
    input logic [Ports-1:0] watch_pick
);

  logic [Ports-1:0] router_port_ready;
  req_t [Ports-1:0] port_router_req;
  logic [Ports-1:0][BankIdWidth-1:0] port_router_bank;
  logic [Banks-1:0] router_bank_valid;
  bank_entry_t [Banks-1:0] router_bank_entry;
  logic [Ports-1:0] router_ctrl_read;
  logic [Ports-1:0] router_ctrl_write;
  logic [Ports-1:0] router_ctrl_atomic;
  logic [Ports-1:0][3:0] router_ctrl_group_size;

  // the run starts in reset; later resets are free
  logic first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @* begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // payload is not followed, so it is held at zero
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      port_router_req[port] = '0;
      port_router_req[port].op = port_op[port];
      port_router_req[port].size64 = port_size64[port];
      port_router_req[port].addr = AddrWidth'(port_addr[port]);
      port_router_req[port].tag = ReqTagWidth'(port_tag[port]);
      port_router_bank[port] =
          bank_of(port_router_req[port].addr[AddrWidth-1:LineOffsetWidth], BankBits);
    end
  end

  // a request holds until it is taken
  logic [Ports-1:0] held_q;
  req_t [Ports-1:0] held_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= port_router_valid & ~router_port_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_req_q <= port_router_req;
  end

  always @* begin
    if (rst_n) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (held_q[port]) begin
          assume (port_router_valid[port]);
          assume (port_router_req[port] == held_req_q[port]);
        end
      end
    end
  end

  ntw_bank_router #(
      .Cfg(Cfg)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .port_router_valid(port_router_valid),
      .router_port_ready(router_port_ready),
      .port_router_req(port_router_req),
      .port_router_bank(port_router_bank),
      .router_bank_valid(router_bank_valid),
      .router_bank_entry(router_bank_entry),
      .bank_router_pop(bank_router_pop),
      .router_ctrl_read(router_ctrl_read),
      .router_ctrl_write(router_ctrl_write),
      .router_ctrl_atomic(router_ctrl_atomic),
      .router_ctrl_group_size(router_ctrl_group_size)
  );

  // queue state for the induction invariants; the formal queue keeps its entries in flops
  localparam int unsigned QueuePtrWidth = (Cfg.queue_depth > 1) ? $clog2(Cfg.queue_depth) : 1;

  bank_entry_t [Banks-1:0][Cfg.queue_depth-1:0] queue_storage;
  logic [Banks-1:0][QueuePtrWidth-1:0] queue_head;
  logic [Banks-1:0][QueuePtrWidth-1:0] queue_tail;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_queue_view
    assign queue_storage[bank] = u_dut.g_queue[bank].u_queue.g_flops.storage_q;
    assign queue_head[bank] = u_dut.g_queue[bank].u_queue.head_q;
    assign queue_tail[bank] = u_dut.g_queue[bank].u_queue.tail_q;
  end

  ntw_bank_router_formal_sva #(
      .Cfg(Cfg),
      .TagBits(TagBits)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .watch_pick(watch_pick),
      .port_router_valid(port_router_valid),
      .router_port_ready(router_port_ready),
      .port_router_req(port_router_req),
      .port_router_bank(port_router_bank),
      .router_bank_valid(router_bank_valid),
      .router_bank_entry(router_bank_entry),
      .bank_router_pop(bank_router_pop),
      .credit_q(u_dut.credit_q),
      .queue_count(u_dut.queue_count),
      .slot_valid_q(u_dut.slot_valid_q),
      .pop_q(u_dut.pop_q),
      .queue_storage(queue_storage),
      .queue_head(queue_head),
      .queue_tail(queue_tail),
      .slot_entry(u_dut.slot_entry),
      .rotation_pointer(u_dut.pointer_q),
      .port_held(held_q)
  );

endmodule
