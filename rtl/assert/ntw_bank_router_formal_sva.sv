module ntw_bank_router_formal_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    // low tag bits that tell requests in flight apart
    parameter int unsigned TagBits = ReqTagWidth,
    localparam int unsigned CreditWidth = $clog2(Cfg.queue_depth + 1),
    // widths of the proof's ports
    /* verilator lint_off UNUSEDPARAM */
    localparam int unsigned QueuePtrWidth = (Cfg.queue_depth > 1) ? $clog2(Cfg.queue_depth) : 1,
    localparam int unsigned RotationWidth = (Cfg.num_ports > 1) ? $clog2(Cfg.num_ports) : 1
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    // an accepted request becomes a watched token when its port's bit is set
    input logic [Cfg.num_ports-1:0] watch_pick,
    input logic [Cfg.num_ports-1:0] port_router_valid,
    input logic [Cfg.num_ports-1:0] router_port_ready,
    input req_t [Cfg.num_ports-1:0] port_router_req,
    input logic [Cfg.num_ports-1:0][BankIdWidth-1:0] port_router_bank,
    input logic [Cfg.num_banks-1:0] router_bank_valid,
    input bank_entry_t [Cfg.num_banks-1:0] router_bank_entry,
    input logic [Cfg.num_banks-1:0] bank_router_pop,
    input logic [Cfg.num_banks-1:0][CreditWidth-1:0] credit_q,
    input logic [Cfg.num_banks-1:0][CreditWidth-1:0] queue_count,
    input logic [Cfg.num_banks-1:0][1:0] slot_valid_q,
    input logic [Cfg.num_banks-1:0] pop_q
`ifdef FORMAL
    ,
    // queue storage and pointers, the entries the slots push next, the rotation pointers and the
    // requests held from the cycle before
    input bank_entry_t [Cfg.num_banks-1:0][Cfg.queue_depth-1:0] queue_storage,
    input logic [Cfg.num_banks-1:0][QueuePtrWidth-1:0] queue_head,
    input logic [Cfg.num_banks-1:0][QueuePtrWidth-1:0] queue_tail,
    input bank_entry_t [Cfg.num_banks-1:0][1:0] slot_entry,
    input logic [Cfg.num_banks-1:0][RotationWidth-1:0] rotation_pointer,
    input logic [Cfg.num_ports-1:0] port_held
`endif
);

  localparam int unsigned Ports = Cfg.num_ports;
  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned Depth = Cfg.queue_depth;
  localparam int unsigned PopWidth = $clog2(Depth + 1);
  localparam int unsigned WaitWidth = $clog2(Ports + 1);
  localparam int unsigned BankSelect = (Banks > 1) ? $clog2(Banks) : 1;

  typedef struct packed {
    logic [BankIdWidth-1:0] bank;
    logic [LineAddrWidth-1:0] line_addr;
    logic [WordIdxWidth-1:0] word_idx;
    opcode_e op;
    logic size64;
    logic half;
    logic [ReqTagWidth-1:0] tag;
  } token_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic token_t token_of(input req_t req, input logic [BankIdWidth-1:0] bank);
    token_t token;
    token.bank = bank;
    token.line_addr = req.addr[AddrWidth-1:LineOffsetWidth];
    token.word_idx = req.addr[LineOffsetWidth-1:3];
    token.op = req.op;
    token.size64 = req.size64;
    token.half = req.addr[2];
    token.tag = req.tag;
    return token;
  endfunction

  function automatic logic carries(input bank_entry_t entry, input int unsigned port,
                                   input logic [ReqTagWidth-1:0] tag);
    return entry.member[port].valid && (entry.member[port].tag == tag);
  endfunction

  function automatic logic intact(input bank_entry_t entry, input int unsigned port,
                                  input token_t token);
    return (entry.line_addr == token.line_addr) && (entry.word_idx == token.word_idx) &&
        (entry.member[port].op == token.op) && (entry.member[port].size64 == token.size64) &&
        (entry.member[port].half == token.half) &&
        (entry.is_group || (entry.port == PortIdWidth'(port)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef FORMAL
  // The first clock edge can come before the reset synchronizer has cleared, with every flop at
  // its random start value, so the checks wait until reset has been seen at an edge.
  logic reset_seen_q;
  logic checking;

  initial begin
    reset_seen_q = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen_q;
`endif

  logic [Banks-1:0] bank_pop;

  assign bank_pop = router_bank_valid & bank_router_pop;

  // queue occupancy against credits. Every queue place is a credit, an entry pushed or queued,
  // or a pop whose credit returns next cycle.
  logic [Banks-1:0] count_ok;
  logic [Banks-1:0] push_ok;
  logic [Banks-1:0] credit_sum_ok;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      count_ok[bank] = (32'(queue_count[bank]) <= Depth) && (32'(credit_q[bank]) <= Depth);
      push_ok[bank] = (32'(queue_count[bank]) + 32'(slot_valid_q[bank][0]) +
                       32'(slot_valid_q[bank][1])) <= (Depth + 32'(bank_pop[bank]));
      credit_sum_ok[bank] = (32'(credit_q[bank]) + 32'(queue_count[bank])
                             + 32'(slot_valid_q[bank][0]) + 32'(slot_valid_q[bank][1])
                             + 32'(pop_q[bank])) == Depth;
    end
  end

  // tags in flight per port, for the requester's rule that a tag is not reused before its reply
  logic [Ports-1:0][(1<<TagBits)-1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          if (bank_pop[bank] && router_bank_entry[bank].member[port].valid) begin
            flight_q[port][TagBits'(router_bank_entry[bank].member[port].tag)] <= 1'b0;
          end
        end
        if (port_router_valid[port] && router_port_ready[port]) begin
          flight_q[port][TagBits'(port_router_req[port].tag)] <= 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  // Every entry of a bank has a place: queue index i from the head, or slot s, which is pushed
  // behind the queue's count entries. The rank of a place is the number of entries ahead of it.
  localparam int unsigned Places = Depth + 2;
  localparam int unsigned RankWidth = $clog2(Depth + 2);

  if ((Depth & (Depth - 1)) != 0) begin : g_depth_check
    $error("the induction invariants need a power-of-two queue depth");
  end

  bank_entry_t [Banks-1:0][Places-1:0] place_entry;
  logic [Banks-1:0][Places-1:0] place_valid;
  logic [Banks-1:0][Places-1:0][RankWidth-1:0] place_rank;
  logic [Banks-1:0] pointer_ok;
  logic [Banks-1:0] slot_order_ok;
  logic [Banks-1:0][Places-1:0] single_ok;
  logic [Ports-1:0] unique_ok;
  logic [Ports-1:0] flight_ok;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        place_entry[bank][index] =
            queue_storage[bank][QueuePtrWidth'(32'(queue_head[bank]) + index)];
        place_valid[bank][index] = 32'(queue_count[bank]) > index;
        place_rank[bank][index] = RankWidth'(index);
      end
      for (int unsigned slot = 0; slot < 2; slot++) begin
        place_entry[bank][Depth+slot] = slot_entry[bank][slot];
        place_valid[bank][Depth+slot] = slot_valid_q[bank][slot];
        place_rank[bank][Depth+slot] = RankWidth'(32'(queue_count[bank]) + slot);
      end
      pointer_ok[bank] = queue_tail[bank] ==
          QueuePtrWidth'(32'(queue_head[bank]) + 32'(queue_count[bank]));
      slot_order_ok[bank] = !slot_valid_q[bank][1] || slot_valid_q[bank][0];

      // an entry that is not a group carries its head port alone
      for (int unsigned place = 0; place < Places; place++) begin
        single_ok[bank][place] = 1'b1;
        if (place_valid[bank][place] && !place_entry[bank][place].is_group) begin
          for (int unsigned other = 0; other < Ports; other++) begin
            if (place_entry[bank][place].member[other].valid !=
                (place_entry[bank][place].port == PortIdWidth'(other))) begin
              single_ok[bank][place] = 1'b0;
            end
          end
        end
      end
    end

    // a tag of a port is carried by at most one entry, and only while it is in flight
    for (int unsigned port = 0; port < Ports; port++) begin
      unique_ok[port] = 1'b1;
      flight_ok[port] = 1'b1;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned place = 0; place < Places; place++) begin
          if (place_valid[bank][place] && place_entry[bank][place].member[port].valid) begin
            if (!flight_q[port][TagBits'(place_entry[bank][place].member[port].tag)]) begin
              flight_ok[port] = 1'b0;
            end
            for (int unsigned other_bank = 0; other_bank < Banks; other_bank++) begin
              for (int unsigned other = 0; other < Places; other++) begin
                if (((other_bank != bank) || (other != place)) &&
                    place_valid[other_bank][other] &&
                    place_entry[other_bank][other].member[port].valid &&
                    (TagBits'(place_entry[other_bank][other].member[port].tag) ==
                     TagBits'(place_entry[bank][place].member[port].tag))) begin
                  unique_ok[port] = 1'b0;
                end
              end
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (&pointer_ok);
      assert (&slot_order_ok);
      assert (&single_ok);
      assert (&unique_ok);
      assert (&flight_ok);
    end
  end
`endif

  for (genvar port = 0; port < Ports; port++) begin : g_port
    logic accept;
    logic [Banks-1:0] bank_tagged;
    logic first_valid_q;
    logic first_stale_q;
    token_t first_q;
    logic first_aged_q;
    logic [PopWidth-1:0] first_pops_q;
    logic second_valid_q;
    logic [BankSelect-1:0] second_bank_q;
    logic [ReqTagWidth-1:0] second_tag_q;
    logic first_leaves;
    logic first_other_pop;
    logic second_leaves;
    logic [WaitWidth-1:0] wait_q;
    logic first_arm;
    logic second_arm;

    assign accept = port_router_valid[port] && router_port_ready[port];

    always_comb begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        bank_tagged[bank] = bank_pop[bank] && carries(router_bank_entry[bank], port, first_q.tag);
      end
    end

    assign first_leaves = first_valid_q && bank_tagged[BankSelect'(first_q.bank)];
    assign first_other_pop = first_valid_q && bank_pop[BankSelect'(first_q.bank)] && !first_leaves;
    assign second_leaves = second_valid_q && bank_pop[second_bank_q] && carries(
        router_bank_entry[second_bank_q], port, second_tag_q
    );
    assign first_arm = accept && watch_pick[port] && !first_valid_q && !second_valid_q;
    assign second_arm = accept && watch_pick[port] && first_valid_q && !second_valid_q &&
        (port_router_req[port].addr[AddrWidth-1:LineOffsetWidth] == first_q.line_addr);

    // watched tokens
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_valid_q  <= 1'b0;
        first_stale_q  <= 1'b0;
        first_aged_q   <= 1'b0;
        first_pops_q   <= '0;
        second_valid_q <= 1'b0;
      end else begin
        if (first_arm) begin
          first_valid_q <= 1'b1;
          first_stale_q <= 1'b0;
          first_aged_q  <= 1'b0;
          first_pops_q  <= '0;
        end else if (first_leaves) begin
          first_valid_q <= 1'b0;
          first_stale_q <= 1'b1;
        end else if (first_valid_q) begin
          first_aged_q <= 1'b1;
          if (first_other_pop && (first_pops_q != PopWidth'(Depth))) begin
            first_pops_q <= first_pops_q + 1'b1;
          end
        end else if (accept && (port_router_req[port].tag == first_q.tag)) begin
          first_stale_q <= 1'b0;
        end
        if (second_arm) begin
          second_valid_q <= 1'b1;
        end else if (second_leaves) begin
          second_valid_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (first_arm) begin
        first_q <= token_of(port_router_req[port], port_router_bank[port]);
      end
      if (second_arm) begin
        second_bank_q <= BankSelect'(port_router_bank[port]);
        second_tag_q  <= port_router_req[port].tag;
      end
    end

    // cycles a request waits while its bank has credit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!port_router_valid[port] || router_port_ready[port]) begin
        wait_q <= '0;
      end else if ((credit_q[BankSelect'(port_router_bank[port])] != '0) && (wait_q != WaitWidth'(Ports))) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    logic tag_fresh;
    logic present_ok;
    logic pop_bound_ok;
    logic intact_ok;
    logic no_duplicate;
    logic order_ok;
    logic wait_ok;

    assign tag_fresh = !accept || !flight_q[port][TagBits'(port_router_req[port].tag)];
    assign present_ok = !(first_valid_q && first_aged_q) || router_bank_valid[BankSelect'(first_q.bank)];
    assign pop_bound_ok = (32'(first_pops_q) < Depth);
    assign intact_ok = !first_leaves || intact(
        router_bank_entry[BankSelect'(first_q.bank)], port, first_q
    );
    assign no_duplicate = !(first_stale_q && !first_valid_q && (|bank_tagged));
    assign order_ok = !(second_leaves && first_valid_q);
    assign wait_ok = (32'(wait_q) < Ports);

`ifdef FORMAL
    // token places
    logic [Banks-1:0][Places-1:0] first_place;
    logic [Banks-1:0][Places-1:0] second_place;
    logic first_ok;
    logic second_ok;
    logic stale_ok;
    logic wait_place_ok;

    always_comb begin
      first_ok  = !first_valid_q || (!first_stale_q && (32'(first_q.bank) < Banks) &&
                                     flight_q[port][TagBits'(first_q.tag)]);
      second_ok = !second_valid_q || (32'(second_bank_q) < Banks);
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned place = 0; place < Places; place++) begin
          first_place[bank][place] = place_valid[bank][place] &&
              carries(place_entry[bank][place], port, first_q.tag);
          second_place[bank][place] = place_valid[bank][place] &&
              carries(place_entry[bank][place], port, second_tag_q);
        end
      end

      // the first token sits intact in its bank, in the queue once aged, and its rank and
      // the pops counted so far stay within the queue depth
      if (first_valid_q) begin
        if (first_place == '0) begin
          first_ok = 1'b0;
        end
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          for (int unsigned place = 0; place < Places; place++) begin
            if (first_place[bank][place] && (
                (BankIdWidth'(bank) != first_q.bank) ||
                !intact(place_entry[bank][place], port, first_q) ||
                ((place < Depth) != first_aged_q) ||
                ((32'(place_rank[bank][place]) + 32'(first_pops_q)) >= Depth))) begin
              first_ok = 1'b0;
            end
          end
        end
      end

      // the second token sits in its bank behind the first
      if (second_valid_q) begin
        if (second_place == '0) begin
          second_ok = 1'b0;
        end
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          for (int unsigned place = 0; place < Places; place++) begin
            if (second_place[bank][place] && (BankSelect'(bank) != second_bank_q)) begin
              second_ok = 1'b0;
            end
            if (second_place[bank][place] && first_valid_q) begin
              for (int unsigned ahead = 0; ahead < Places; ahead++) begin
                if (first_place[bank][ahead] &&
                    (place_rank[bank][ahead] >= place_rank[bank][place])) begin
                  second_ok = 1'b0;
                end
              end
            end
          end
        end
      end

      stale_ok = !first_stale_q || (!first_valid_q && !flight_q[port][TagBits'(first_q.tag)]);

      // a refused request has moved up behind the pointer by one rank per refusal
      wait_place_ok = (wait_q == '0) || (port_held[port] &&
          ((32'(RotationWidth'(RotationWidth'(port) -
                rotation_pointer[BankSelect'(port_router_bank[port])])) + 32'(wait_q))
           < Ports));
    end

    always_comb begin
      if (rst_n) begin
        assert (first_ok);
        assert (second_ok);
        assert (stale_ok);
        assert (wait_place_ok);
      end
    end

    always_comb begin
      if (rst_n) begin
        assume (tag_fresh);
        assert (present_ok);
        assert (pop_bound_ok);
        assert (intact_ok);
        assert (no_duplicate);
        assert (order_ok);
        assert (wait_ok);
      end
    end

    // the longest wait in pops and refusals, and an ordered pair leaving
    always_comb begin
      if (rst_n) begin
        cover (first_leaves && (32'(first_pops_q) == Depth - 1));
        cover (32'(wait_q) == Ports - 1);
        cover (second_leaves);
      end
    end
`else
    // requester rule, which the proof assumes and simulation checks on the request port
    assert_tag_fresh :
    assert property (@(posedge clk) disable iff (!checking) tag_fresh);

    // nothing lost: a token reaches the head and leaves within the queue depth in pops
    assert_token_present :
    assert property (@(posedge clk) disable iff (!checking) present_ok);
    assert_token_pop_bound :
    assert property (@(posedge clk) disable iff (!checking) pop_bound_ok);
    assert_token_intact :
    assert property (@(posedge clk) disable iff (!checking) intact_ok);

    // nothing duplicated: a tag leaves once per acceptance
    assert_token_once :
    assert property (@(posedge clk) disable iff (!checking) no_duplicate);

    // same-line requests of one port leave in acceptance order
    assert_line_order :
    assert property (@(posedge clk) disable iff (!checking) order_ok);

    // no starvation while the bank has credit
    assert_wait_bound :
    assert property (@(posedge clk) disable iff (!checking) wait_ok);

    cover_ordered_pair :
    cover property (@(posedge clk) disable iff (!checking) second_leaves);
`endif
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (&count_ok);
      assert (&push_ok);
      assert (&credit_sum_ok);
    end
  end
`else
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    // credits never overrun the queue
    assert_count_bound :
    assert property (@(posedge clk) disable iff (!checking) count_ok[bank]);
    assert_push_room :
    assert property (@(posedge clk) disable iff (!checking) push_ok[bank]);
    assert_credit_sum :
    assert property (@(posedge clk) disable iff (!checking) credit_sum_ok[bank]);
  end
`endif

endmodule

`ifndef FORMAL
bind ntw_bank_router ntw_bank_router_formal_sva #(
    .Cfg(Cfg)
) u_bank_router_formal_sva (
    .clk(clk),
    .rst_n(rst_n),
    .watch_pick('1),
    .port_router_valid(port_router_valid),
    .router_port_ready(router_port_ready),
    .port_router_req(port_router_req),
    .port_router_bank(port_router_bank),
    .router_bank_valid(router_bank_valid),
    .router_bank_entry(router_bank_entry),
    .bank_router_pop(bank_router_pop),
    .credit_q(credit_q),
    .queue_count(queue_count),
    .slot_valid_q(slot_valid_q),
    .pop_q(pop_q)
);
`endif
