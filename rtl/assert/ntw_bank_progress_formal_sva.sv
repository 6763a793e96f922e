module ntw_bank_progress_formal_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned MshrCountWidth = $clog2(Mshrs + 1)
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
    input logic [Mshrs-1:0] chain_mshr_busy,
    input logic [Ports-1:0] chain_reply_valid,
    input logic [Ports-1:0] chain_reply_ready,
    input logic [MshrCountWidth-1:0] mshr_free_count,
    // the proof's full-bank cover reads it
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [$clog2(Cfg.replay_entries + 1)-1:0] replay_free_count,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic window_hold_q,
    // the proof's full-bank cover reads it
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [$clog2(Cfg.cbuf_entries + 1)-1:0] chain_free_count,
    /* verilator lint_on UNUSEDSIGNAL */
    // the bank's requests to its environment and their answers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic bank_host_req_valid,
    input logic host_bank_req_ready,
    input host_req_t bank_host_req,
    input logic bank_host_wb_valid,
    input logic host_bank_wb_ready,
    input host_wb_t bank_host_wb,
    input logic host_bank_rsp_valid,
    input host_rsp_t host_bank_rsp,
    input logic host_bank_ack_valid,
    input logic [EvictIdWidth-1:0] host_bank_ack_entry,
    input logic bank_mem_rd_valid,
    input logic mem_bank_rd_ready,
    input mem_rd_req_t bank_mem_rd,
    input logic mem_bank_rd_valid,
    input mem_rd_rsp_t mem_bank_rd,
    input logic bank_mem_wr_valid,
    input logic mem_bank_wr_ready,
    input mem_wr_req_t bank_mem_wr,
    input logic mem_bank_wr_rsp_valid,
    input mem_wr_rsp_t mem_bank_wr_rsp,
    input logic bank_bias_req_valid,
    input logic bias_bank_req_ready,
    input bias_req_t bank_bias_req,
    input logic bias_bank_rsp_valid,
    input bias_rsp_t bias_bank_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Ports-1:0] bank_port_rsp_valid,
    input logic [Ports-1:0] port_bank_rsp_ready
);

  // Every bound counts only the cycles in which the bank waits on nothing outside it: no
  // request, writeback, device memory access or bias lookup is unanswered and no channel of the
  // bank is held by its receiver. The environment's latencies therefore add to a wait but never
  // enter a bound, and the bounds hold for any latency, in simulation too.
`ifdef FORMAL
  // bounds at the proof's configuration, as sums of the work each wait can meet (see the bank
  // progress section of the formal proofs document)
  localparam int unsigned SnoopIds = 2;
  // issue window of ntw_bank
  localparam int unsigned WindowDepth = 4;
  localparam int unsigned Replays = Cfg.replay_entries;
  localparam int unsigned Sweep = Cfg.num_sets + 1;
  localparam int unsigned ToDecide = 3;
  localparam int unsigned ToAnswer = 8;
  localparam int unsigned SnoopIssues = 2 * SnoopIds;
  localparam int unsigned FillPass = SnoopIssues + (Mshrs - 1) + ToDecide;
  localparam int unsigned Present = 2 * Mshrs;
  localparam int unsigned Upgrade = Present + FillPass;
  localparam int unsigned ReplyBound = ToAnswer + Replays + Mshrs;
  localparam int unsigned QueueBound = Sweep + 2 + SnoopIssues + Mshrs + Replays + WindowDepth + 2;
  localparam int unsigned SnoopTakeBound = Sweep + 2 * (SnoopIds - 1);
  localparam int unsigned SnoopBound = ToDecide + 2 * (SnoopIds - 1) + Mshrs + 2
      + Replays * ToDecide + ToAnswer + (SnoopIds - 1);
  localparam int unsigned MshrBound = Present + FillPass + Replays * ToDecide + 1 + Upgrade;
  // a chain is busy until the fill pass that applies it bases its entries at s5
  localparam int unsigned ToBase = 3;
  localparam int unsigned ChainBound = Present + FillPass + Upgrade + ToBase;
  // an age saturates, so six bits hold every bound above
  localparam int unsigned AgeWidth = 6;
`else
  // Both snoop waits are parts of the wait from the snoop's transfer to its response, so they
  // take the build's snoop bound from the interface specification (3,118 cycles large, 3,126
  // small). A counted cycle is a cycle of that wait, so the bound holds under the
  // specification's conditions and the cycles they leave out are not counted.
  localparam int unsigned SnoopBound = (Cfg == CfgSmall) ? 3126 : 3118;
  localparam int unsigned SnoopTakeBound = SnoopBound;

  // The specification gives no figure for the other waits. A queue head waits behind every
  // snoop that the host sends, and an MSHR or its chain behind every snoop that takes the line
  // again, so none of them has a fixed bound. They keep a stall bound that only a wait that
  // never ends reaches.
  localparam int unsigned QueueBound = 5000;
  localparam int unsigned MshrBound = 5000;
  localparam int unsigned ChainBound = 5000;
  localparam int unsigned ReplyBound = 5000;
  localparam int unsigned SnoopIds = 1 << SnoopIdWidth;
  localparam int unsigned AgeWidth = 16;

  if ((Cfg != CfgSmall) && (Cfg != CfgLarge)) begin : g_no_bound
    $error("ntw_bank_progress_formal_sva: no snoop bound for this configuration");
  end
`endif
  localparam int unsigned SnoopSlotWidth = (SnoopIds > 1) ? $clog2(SnoopIds) : 1;
  localparam int unsigned Indices = 1 << MshrIdWidth;
  localparam int unsigned Entries = 1 << EvictIdWidth;

  typedef logic [AgeWidth-1:0] age_t;

  // a wait restarts when it ends and gains a cycle only while the bank waits on nothing outside
  function automatic age_t step(input age_t age, input logic waiting, input logic counted);
    if (!waiting) begin
      return '0;
    end
    return (counted && (age != '1)) ? age + 1'b1 : age;
  endfunction

  // answers the bank waits for
  logic [Indices-1:0] host_open_q;
  logic [Entries-1:0] writeback_open_q;
  logic [Indices-1:0] read_open_q;
  logic [Indices-1:0] write_open_q;
  logic [Indices-1:0] lookup_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open_q <= '0;
      writeback_open_q <= '0;
      read_open_q <= '0;
      write_open_q <= '0;
      lookup_open_q <= '0;
    end else begin
      if (host_bank_rsp_valid && (host_bank_rsp.id.kind == HID_MSHR)) begin
        host_open_q[host_bank_rsp.id.index] <= 1'b0;
      end
      if (bank_host_req_valid && host_bank_req_ready && (bank_host_req.id.kind == HID_MSHR)) begin
        host_open_q[bank_host_req.id.index] <= 1'b1;
      end
      if (host_bank_ack_valid) begin
        writeback_open_q[host_bank_ack_entry] <= 1'b0;
      end
      if (bank_host_wb_valid && host_bank_wb_ready) begin
        writeback_open_q[EvictIdWidth'(bank_host_wb.id.index)] <= 1'b1;
      end
      if (mem_bank_rd_valid) begin
        read_open_q[mem_bank_rd.index] <= 1'b0;
      end
      if (bank_mem_rd_valid && mem_bank_rd_ready) begin
        read_open_q[bank_mem_rd.index] <= 1'b1;
      end
      if (mem_bank_wr_rsp_valid) begin
        write_open_q[mem_bank_wr_rsp.index] <= 1'b0;
      end
      if (bank_mem_wr_valid && mem_bank_wr_ready) begin
        write_open_q[bank_mem_wr.index] <= 1'b1;
      end
      if (bias_bank_rsp_valid) begin
        lookup_open_q[bias_bank_rsp.index] <= 1'b0;
      end
      if (bank_bias_req_valid && bias_bank_req_ready) begin
        lookup_open_q[bank_bias_req.index] <= 1'b1;
      end
    end
  end

  logic outside_wait;
  logic counted;

  assign outside_wait = (host_open_q != '0) || (writeback_open_q != '0) || (read_open_q != '0)
      || (write_open_q != '0) || (lookup_open_q != '0)
      || (bank_host_req_valid && !host_bank_req_ready)
      || (bank_host_wb_valid && !host_bank_wb_ready)
      || (bank_mem_rd_valid && !mem_bank_rd_ready)
      || (bank_mem_wr_valid && !mem_bank_wr_ready)
      || (bank_bias_req_valid && !bias_bank_req_ready)
      || (bank_host_snp_rsp_valid && !host_bank_snp_rsp_ready)
      || ((bank_port_rsp_valid & ~port_bank_rsp_ready) != '0);
  assign counted = !outside_wait;

  // queue head, counted while an mshr is free and the issue window is not held; the waits for
  // an mshr are bounded by the mshr bound
  age_t head_age_q;
  age_t snoop_take_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_age_q <= '0;
      snoop_take_age_q <= '0;
    end else begin
      head_age_q <= step(head_age_q, router_bank_valid && !bank_router_pop,
                         counted && (mshr_free_count != '0) && !window_hold_q);
      snoop_take_age_q <= step(snoop_take_age_q, host_bank_snp_valid && !bank_host_snp_ready,
                               counted);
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
        snoop_age_q[slot] <= step(snoop_age_q[slot], snoop_open_q[slot], counted);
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

  // mshrs from allocation to free, chains from their first member to their base, chain replies
  // while held. An mshr waits for its own chain without a count, because the chain bound covers
  // that wait.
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
        mshr_age_q[mshr] <= step(mshr_age_q[mshr], mshr_valid[mshr],
                                 counted && !chain_mshr_busy[mshr]);
        chain_age_q[mshr] <= step(chain_age_q[mshr], chain_mshr_busy[mshr], counted);
      end
      for (int unsigned port = 0; port < Ports; port++) begin
        reply_age_q[port] <= step(reply_age_q[port], chain_reply_valid[port]
                                  && !chain_reply_ready[port], counted);
      end
    end
  end

`ifdef FORMAL
  // every entry of the bank in use: a queue head waits, every mshr is valid, every replay entry
  // and combining buffer entry is taken and every snoop id is open. A witness task states it as an
  // assertion that abc bmc3 breaks at the first step it is reached.
  logic bank_full;

  assign bank_full = router_bank_valid && (&mshr_valid) && (replay_free_count == '0)
      && (chain_free_count == '0) && (&snoop_open_q);

`ifdef BANK_PROGRESS_WITNESS
  always_comb begin
    if (rst_n) begin
      assert (!bank_full);
    end
  end
`endif

  // snoops answered since reset; a witness shows a run that answers this many, which keeps the
  // bank working deep into the run under the environment's assumptions
`ifdef BANK_PROGRESS_LATE_WITNESS
  localparam int unsigned LateAnswers = `BANK_PROGRESS_LATE_WITNESS;
  age_t answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else if (bank_host_snp_rsp_valid && host_bank_snp_rsp_ready && (answered_q != '1)) begin
      answered_q <= answered_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (answered_q < AgeWidth'(LateAnswers));
    end
  end
`endif

  // a proof task may check a subset (queue head, snoop intake, snoop answer, mshr, chain, chain
  // reply, from bit 0), each to the depth its bound needs
`ifndef BANK_PROGRESS_CHECKS
`define BANK_PROGRESS_CHECKS 63
`endif
  localparam logic [5:0] Checks = 6'(`BANK_PROGRESS_CHECKS);

  always_comb begin
    if (rst_n) begin
      if (Checks[0]) begin
        assert (head_age_q < AgeWidth'(QueueBound));
      end
      if (Checks[1]) begin
        assert (snoop_take_age_q < AgeWidth'(SnoopTakeBound));
      end
      for (int unsigned slot = 0; slot < SnoopIds; slot++) begin
        if (Checks[2]) begin
          assert (snoop_age_q[slot] < AgeWidth'(SnoopBound));
        end
      end
      for (int unsigned mshr = 0; mshr < Mshrs; mshr++) begin
        if (Checks[3]) begin
          assert (mshr_age_q[mshr] < AgeWidth'(MshrBound));
        end
        if (Checks[4]) begin
          assert (chain_age_q[mshr] < AgeWidth'(ChainBound));
        end
      end
      for (int unsigned port = 0; port < Ports; port++) begin
        if (Checks[5]) begin
          assert (reply_age_q[port] < AgeWidth'(ReplyBound));
        end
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

  assert property (@(posedge clk) disable iff (!checking)
      router_bank_valid |-> head_age_q < AgeWidth'(QueueBound));
  assert property (@(posedge clk) disable iff (!checking)
      host_bank_snp_valid |-> snoop_take_age_q < AgeWidth'(SnoopTakeBound));
  assert property (@(posedge clk) disable iff (!checking) snoop_late == '0);
  assert property (@(posedge clk) disable iff (!checking) mshr_late == '0);
  assert property (@(posedge clk) disable iff (!checking) chain_late == '0);
  assert property (@(posedge clk) disable iff (!checking) reply_late == '0);
`endif

endmodule

bind ntw_bank ntw_bank_progress_formal_sva #(.Cfg(Cfg)) u_bank_progress_formal_sva (.*);
