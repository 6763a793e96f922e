module ntw_bank_progress_formal_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned MshrIndexWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic router_bank_valid,
    input logic bank_router_pop,
    input logic host_bank_snp_valid,
    input logic bank_host_snp_ready,
    // the checker reads the snoop ids only
    /* verilator lint_off UNUSEDSIGNAL */
    input host_snp_t host_bank_snp,
    input logic bank_host_snp_rsp_valid,
    input logic host_bank_snp_rsp_ready,
    input host_snp_rsp_t bank_host_snp_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Mshrs-1:0] mshr_valid,
    input logic do_alloc_s2,
    input logic [MshrIndexWidth-1:0] mshr_alloc_index_s2,
    input logic [Mshrs-1:0] chain_mshr_busy,
    input logic [Ports-1:0] chain_reply_valid,
    input logic [Ports-1:0] chain_reply_ready
);

  // bounds in cycles. The proof wrapper answers every request within the latencies given in
  // doc/formal.rst; the unit testbench has random latencies without a bound, so there the
  // same counters only catch a stall.
`ifdef FORMAL
  localparam int unsigned QueueBound = 12;
  localparam int unsigned SnoopTakeBound = 8;
  localparam int unsigned SnoopBound = 12;
  localparam int unsigned MshrBound = 16;
  localparam int unsigned ChainBound = 16;
  localparam int unsigned ReplyBound = 4;
  localparam int unsigned SnoopIds = 2;
`else
  localparam int unsigned QueueBound = 5000;
  localparam int unsigned SnoopTakeBound = 5000;
  localparam int unsigned SnoopBound = 5000;
  localparam int unsigned MshrBound = 5000;
  localparam int unsigned ChainBound = 5000;
  localparam int unsigned ReplyBound = 5000;
  localparam int unsigned SnoopIds = 1 << SnoopIdWidth;
`endif
  localparam int unsigned AgeWidth = 16;
  localparam int unsigned SnoopSlotWidth = (SnoopIds > 1) ? $clog2(SnoopIds) : 1;

  typedef logic [AgeWidth-1:0] age_t;

  function automatic age_t step(input age_t age, input logic waiting);
    return waiting ? ((age == '1) ? age : age + 1'b1) : '0;
  endfunction

  // queue head and snoop intake
  age_t head_age_q;
  age_t snoop_take_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_age_q <= '0;
      snoop_take_age_q <= '0;
    end else begin
      head_age_q <= step(head_age_q, router_bank_valid && !bank_router_pop);
      snoop_take_age_q <= step(snoop_take_age_q, host_bank_snp_valid && !bank_host_snp_ready);
    end
  end

  // snoops from intake to answer, by id
  logic [SnoopIds-1:0] snoop_open_q;
  age_t [SnoopIds-1:0] snoop_age_q;
  logic [SnoopSlotWidth-1:0] snoop_in_slot;
  logic [SnoopSlotWidth-1:0] snoop_out_slot;

  assign snoop_in_slot = SnoopSlotWidth'(host_bank_snp.id);
  assign snoop_out_slot = SnoopSlotWidth'(bank_host_snp_rsp.id);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_open_q <= '0;
      snoop_age_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SnoopIds; slot++) begin
        snoop_age_q[slot] <= step(snoop_age_q[slot], snoop_open_q[slot]);
      end
      if (bank_host_snp_rsp_valid && host_bank_snp_rsp_ready) begin
        snoop_open_q[snoop_out_slot] <= 1'b0;
        snoop_age_q[snoop_out_slot] <= '0;
      end
      if (host_bank_snp_valid && bank_host_snp_ready) begin
        snoop_open_q[snoop_in_slot] <= 1'b1;
        snoop_age_q[snoop_in_slot] <= '0;
      end
    end
  end

  // mshrs from allocation to free, chains while busy, chain replies while held
  age_t [Mshrs-1:0] mshr_age_q;
  age_t [Mshrs-1:0] chain_age_q;
  age_t [Ports-1:0] reply_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_age_q  <= '0;
      chain_age_q <= '0;
      reply_age_q <= '0;
    end else begin
      for (int unsigned mshr = 0; mshr < Mshrs; mshr++) begin
        mshr_age_q[mshr] <= step(mshr_age_q[mshr], mshr_valid[mshr]);
        if (do_alloc_s2 && (mshr_alloc_index_s2 == MshrIndexWidth'(mshr))) begin
          mshr_age_q[mshr] <= '0;
        end
        chain_age_q[mshr] <= step(chain_age_q[mshr], chain_mshr_busy[mshr]);
      end
      for (int unsigned port = 0; port < Ports; port++) begin
        reply_age_q[port] <= step(reply_age_q[port], chain_reply_valid[port]
                                  && !chain_reply_ready[port]);
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (head_age_q < AgeWidth'(QueueBound));
      assert (snoop_take_age_q < AgeWidth'(SnoopTakeBound));
      for (int unsigned slot = 0; slot < SnoopIds; slot++) begin
        assert (snoop_age_q[slot] < AgeWidth'(SnoopBound));
      end
      for (int unsigned mshr = 0; mshr < Mshrs; mshr++) begin
        assert (mshr_age_q[mshr] < AgeWidth'(MshrBound));
        assert (chain_age_q[mshr] < AgeWidth'(ChainBound));
      end
      for (int unsigned port = 0; port < Ports; port++) begin
        assert (reply_age_q[port] < AgeWidth'(ReplyBound));
      end
    end
  end
`else
  logic [SnoopIds-1:0] snoop_late;
  logic [Mshrs-1:0] mshr_late;
  logic [Mshrs-1:0] chain_late;
  logic [Ports-1:0] reply_late;

  always_comb begin
    for (int unsigned slot = 0; slot < SnoopIds; slot++) begin
      snoop_late[slot] = snoop_age_q[slot] >= AgeWidth'(SnoopBound);
    end
    for (int unsigned mshr = 0; mshr < Mshrs; mshr++) begin
      mshr_late[mshr]  = mshr_age_q[mshr] >= AgeWidth'(MshrBound);
      chain_late[mshr] = chain_age_q[mshr] >= AgeWidth'(ChainBound);
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      reply_late[port] = reply_age_q[port] >= AgeWidth'(ReplyBound);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      router_bank_valid |-> head_age_q < AgeWidth'(QueueBound));
  assert property (@(posedge clk) disable iff (!rst_n)
      host_bank_snp_valid |-> snoop_take_age_q < AgeWidth'(SnoopTakeBound));
  assert property (@(posedge clk) disable iff (!rst_n) snoop_late == '0);
  assert property (@(posedge clk) disable iff (!rst_n) mshr_late == '0);
  assert property (@(posedge clk) disable iff (!rst_n) chain_late == '0);
  assert property (@(posedge clk) disable iff (!rst_n) reply_late == '0);
`endif

endmodule

bind ntw_bank ntw_bank_progress_formal_sva #(.Cfg(Cfg)) u_bank_progress_formal_sva (.*);
