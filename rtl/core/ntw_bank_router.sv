module ntw_bank_router
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned GroupSizeWidth = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [Cfg.num_ports-1:0] port_router_valid,
    output logic [Cfg.num_ports-1:0] router_port_ready,
    input req_t [Cfg.num_ports-1:0] port_router_req,
    input logic [Cfg.num_ports-1:0][BankIdWidth-1:0] port_router_bank,

    // queue heads; a pop returns the entry's credit
    output logic [Cfg.num_banks-1:0] router_bank_valid,
    output bank_entry_t [Cfg.num_banks-1:0] router_bank_entry,
    input logic [Cfg.num_banks-1:0] bank_router_pop,

    // accepted requests by class, and the size of each entry's group at its head port
    output logic [Cfg.num_ports-1:0] router_ctrl_read,
    output logic [Cfg.num_ports-1:0] router_ctrl_write,
    output logic [Cfg.num_ports-1:0] router_ctrl_atomic,
    output logic [Cfg.num_ports-1:0][GroupSizeWidth-1:0] router_ctrl_group_size
);

  localparam int unsigned Ports = Cfg.num_ports;
  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned Depth = Cfg.queue_depth;
  localparam int unsigned PortWidth = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned CreditWidth = $clog2(Depth + 1);
  localparam int unsigned Slots = 2;

  // rotation by pointer subtraction needs a power-of-two port count
  if ((Ports & (Ports - 1)) != 0) begin : g_ports_check
    $error("port count must be a power of two");
  end

  // rank of a port behind a rotating pointer
  function automatic logic [PortWidth-1:0] rank_of(input logic [PortWidth-1:0] port,
                                                   input logic [PortWidth-1:0] pointer);
    return port - pointer;
  endfunction

  function automatic logic [PortWidth-1:0] port_after(input int unsigned port);
    return (port == Ports - 1) ? '0 : PortWidth'(port + 1);
  endfunction

  logic [Banks-1:0][PortWidth-1:0] pointer_q;
  logic [Banks-1:0][CreditWidth-1:0] credit_q;
  logic [Banks-1:0][1:0] allowed;
  logic [Banks-1:0][Ports-1:0][Ports-1:0] bank_ahead;

  // credits allow up to two new entries per bank, as a thermometer code
  //
  // The order of the ports behind every bank's pointer is taken from the flops
  // and selected by a port's bank id afterwards, to keep the pointer off the
  // ready path.
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      allowed[bank][0] = (credit_q[bank] != '0);
      allowed[bank][1] = (credit_q[bank] >= CreditWidth'(Slots));
      for (int unsigned port = 0; port < Ports; port++) begin
        for (int unsigned other = 0; other < Ports; other++) begin
          bank_ahead[bank][port][other] = (rank_of(PortWidth'(other), pointer_q[bank]) <
                                           rank_of(PortWidth'(port), pointer_q[bank]));
        end
      end
    end
  end

  // grouping: combinable atomics to one word form one entry
  logic [Ports-1:0] in_combinable;
  logic [Ports-1:0][Ports-1:0] word_equal;
  logic [Ports-1:0][Ports-1:0] same_word;
  logic [Ports-1:0][Ports-1:0] same_bank;
  logic [Ports-1:0][Ports-1:0] ahead;
  logic [Ports-1:0][1:0] in_allowed;
  logic [Ports-1:0] in_head;
  logic [Ports-1:0][Ports-1:0] head_ahead;
  logic [Ports-1:0] none_ahead;
  logic [Ports-1:0] one_ahead;
  logic [Ports-1:0] at_most_one_ahead;
  logic [Ports-1:0] in_select;
  logic [Ports-1:0] in_last;
  logic [Ports-1:0] in_grant;

  // word compares, once per pair of ports
  always_comb begin
    word_equal = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned other = port + 1; other < Ports; other++) begin
        word_equal[port][other] = (port_router_req[port].addr[AddrWidth-1:3] ==
                                   port_router_req[other].addr[AddrWidth-1:3]);
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      in_combinable[port] = port_router_valid[port] && is_combinable(port_router_req[port].op);
      ahead[port] = bank_ahead[port_router_bank[port]][port];
      in_allowed[port] = allowed[port_router_bank[port]];
    end

    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned other = 0; other < Ports; other++) begin
        same_bank[port][other] = port_router_valid[port] && port_router_valid[other] &&
                                 (port_router_bank[port] == port_router_bank[other]);
        if (other == port) begin
          same_word[port][other] = in_combinable[port];
        end else begin
          same_word[port][other] = in_combinable[port] && in_combinable[other] &&
                                   ((other > port) ? word_equal[port][other] :
                                                     word_equal[other][port]);
        end
      end
    end

    // the member nearest the pointer heads its group
    for (int unsigned port = 0; port < Ports; port++) begin
      in_head[port] = port_router_valid[port] && !(|(same_word[port] & ahead[port]));
    end

    // The first two heads of each bank are taken, as far as credits go. Whether
    // none or at most one head is ahead is an OR over ports and pairs of ports,
    // not a running count, to keep the ready path short.
    for (int unsigned port = 0; port < Ports; port++) begin
      head_ahead[port] = in_head & same_bank[port] & ahead[port];
      none_ahead[port] = !(|head_ahead[port]);
      at_most_one_ahead[port] = 1'b1;
      for (int unsigned first = 0; first < Ports; first++) begin
        for (int unsigned second = first + 1; second < Ports; second++) begin
          if (head_ahead[port][first] && head_ahead[port][second]) begin
            at_most_one_ahead[port] = 1'b0;
          end
        end
      end
      one_ahead[port] = !none_ahead[port] && at_most_one_ahead[port];
      in_select[port] = in_head[port] && ((in_allowed[port][0] && none_ahead[port]) ||
                                          (in_allowed[port][1] && at_most_one_ahead[port]));
    end

    for (int unsigned port = 0; port < Ports; port++) begin
      in_grant[port] = |(same_word[port] & in_select) || in_select[port];
      in_last[port]  = in_select[port];
      for (int unsigned other = 0; other < Ports; other++) begin
        if (in_select[other] && same_bank[port][other] && ahead[other][port]) begin
          in_last[port] = 1'b0;
        end
      end
    end
  end

  assign router_port_ready = in_grant;

  // rotation and credits
  logic [Banks-1:0] pop_fire;
  logic [Banks-1:0] pop_q;
  logic [Banks-1:0][1:0] taken;
  logic [Banks-1:0][PortWidth-1:0] pointer_next;
  logic [Banks-1:0] pointer_move;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      taken[bank] = 2'd0;
      pointer_move[bank] = 1'b0;
      pointer_next[bank] = pointer_q[bank];
      for (int unsigned port = 0; port < Ports; port++) begin
        if (in_select[port] && (port_router_bank[port] == BankIdWidth'(bank))) begin
          taken[bank] = taken[bank] + 2'd1;
        end
        if (in_last[port] && (port_router_bank[port] == BankIdWidth'(bank))) begin
          pointer_move[bank] = 1'b1;
          pointer_next[bank] = port_after(port);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
      credit_q <= {Banks{CreditWidth'(Depth)}};
      pop_q <= '0;
    end else begin
      pop_q <= pop_fire;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (pointer_move[bank]) begin
          pointer_q[bank] <= pointer_next[bank];
        end
        if ((taken[bank] != 2'd0) || pop_q[bank]) begin
          credit_q[bank] <= credit_q[bank] - CreditWidth'(taken[bank]) + CreditWidth'(pop_q[bank]);
        end
      end
    end
  end

  // grouping register
  req_t [Ports-1:0] group_req_q;
  logic [Banks-1:0][Slots-1:0] slot_valid_q;
  logic [Banks-1:0][Slots-1:0] slot_group_q;
  logic [Banks-1:0][Slots-1:0][PortWidth-1:0] slot_head_q;
  logic [Banks-1:0][Slots-1:0][Ports-1:0] slot_members_q;
  logic [Banks-1:0][Slots-1:0] slot_valid;
  logic [Banks-1:0][Slots-1:0] slot_group;
  logic [Banks-1:0][Slots-1:0][PortWidth-1:0] slot_head;
  logic [Banks-1:0][Slots-1:0][Ports-1:0] slot_members;

  always_comb begin
    slot_valid = '0;
    slot_group = '0;
    slot_head = '0;
    slot_members = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          if (in_select[port] && (port_router_bank[port] == BankIdWidth'(bank)) &&
              ((slot == 0) ? none_ahead[port] : one_ahead[port])) begin
            slot_valid[bank][slot] = 1'b1;
            slot_group[bank][slot] = in_combinable[port];
            slot_head[bank][slot]  = PortWidth'(port);
            for (int unsigned other = 0; other < Ports; other++) begin
              slot_members[bank][slot][other] = (other == port) || same_word[port][other];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < Ports; port++) begin
      if (in_grant[port]) begin
        group_req_q[port] <= port_router_req[port];
      end
    end
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (slot_valid[bank][slot]) begin
          slot_group_q[bank][slot] <= slot_group[bank][slot];
          slot_head_q[bank][slot] <= slot_head[bank][slot];
          slot_members_q[bank][slot] <= slot_members[bank][slot];
        end
      end
    end
  end

  // word of each registered request
  //
  // Members of a group share one word address, so each port's word is selected
  // once by its own address instead of again in every bank slot.
  logic [Ports-1:0][WordIdxWidth-1:0] group_word_idx;
  logic [Ports-1:0][WordWidth-1:0] group_word;
  logic [Ports-1:0][WordWidth/8-1:0] group_word_be;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      group_word_idx[port] = group_req_q[port].addr[LineOffsetWidth-1:3];
      group_word[port] = group_req_q[port].data[group_word_idx[port]*WordWidth+:WordWidth];
      group_word_be[port] = group_req_q[port].be[group_word_idx[port]*(WordWidth/8)+:(WordWidth/8)];
    end
  end

  // crossbar into the queues
  bank_entry_t [Banks-1:0][Slots-1:0] slot_entry;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        slot_entry[bank][slot] = build_entry(slot_group_q[bank][slot], slot_head_q[bank][slot],
                                             slot_members_q[bank][slot]);
      end
    end
  end

  function automatic bank_entry_t build_entry(
      input logic is_group, input logic [PortWidth-1:0] head, input logic [Ports-1:0] members);
    bank_entry_t entry;
    entry = '0;
    entry.is_group = is_group;
    entry.line_addr = group_req_q[head].addr[AddrWidth-1:LineOffsetWidth];
    entry.word_idx = group_req_q[head].addr[LineOffsetWidth-1:3];
    entry.port = PortIdWidth'(head);
    for (int unsigned port = 0; port < Ports; port++) begin
      if (members[port]) begin
        entry.member[port].valid = 1'b1;
        entry.member[port].op = group_req_q[port].op;
        entry.member[port].size64 = group_req_q[port].size64;
        entry.member[port].half = group_req_q[port].addr[2];
        entry.member[port].tag = group_req_q[port].tag;
      end
    end
    if (is_group) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (members[port]) begin
          entry.data[port*WordWidth+:WordWidth] = group_word[port];
          entry.be[port*(WordWidth/8)+:(WordWidth/8)] = group_word_be[port];
        end
      end
    end else begin
      entry.data = group_req_q[head].data;
      entry.be   = group_req_q[head].be;
    end
    return entry;
  endfunction

  // bank input queues
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  // occupancy is read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Banks-1:0][CountWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar bank = 0; bank < Banks; bank++) begin : g_queue
    ntw_bank_queue #(
        .Depth(Depth)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(slot_valid_q[bank]),
        .push_entry(slot_entry[bank]),
        .head_valid(router_bank_valid[bank]),
        .head_entry(router_bank_entry[bank]),
        .pop(bank_router_pop[bank]),
        .count(queue_count[bank])
    );
  end

  assign pop_fire = router_bank_valid & bank_router_pop;

  // counter events
  logic [Ports-1:0] event_read_q;
  logic [Ports-1:0] event_write_q;
  logic [Ports-1:0] event_atomic_q;
  logic [Ports-1:0][GroupSizeWidth-1:0] event_group_size_q;
  logic [Ports-1:0][GroupSizeWidth-1:0] event_group_size;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      event_group_size[port] = '0;
      if (in_select[port] && in_combinable[port]) begin
        for (int unsigned other = 0; other < Ports; other++) begin
          if (same_word[port][other] || (other == port)) begin
            event_group_size[port] = event_group_size[port] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_read_q <= '0;
      event_write_q <= '0;
      event_atomic_q <= '0;
      event_group_size_q <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        event_read_q[port]   <= in_grant[port] && (port_router_req[port].op == OP_READ);
        event_write_q[port]  <= in_grant[port] && (port_router_req[port].op == OP_WRITE);
        event_atomic_q[port] <= in_grant[port] && is_atomic(port_router_req[port].op);
      end
      event_group_size_q <= event_group_size;
    end
  end

  assign router_ctrl_read = event_read_q;
  assign router_ctrl_write = event_write_q;
  assign router_ctrl_atomic = event_atomic_q;
  assign router_ctrl_group_size = event_group_size_q;

endmodule
