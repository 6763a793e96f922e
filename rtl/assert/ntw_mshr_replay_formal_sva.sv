module ntw_mshr_replay_formal_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    // low bits of an entry's key that the reference lists keep
    parameter int unsigned KeyBits = LineAddrWidth + ReqTagWidth,
    localparam int unsigned Lists = Cfg.num_mshrs,
    localparam int unsigned Entries = Cfg.replay_entries,
    localparam int unsigned ListWidth = (Lists > 1) ? $clog2(Lists) : 1,
    localparam int unsigned CountWidth = $clog2(Entries + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic decide_replay_append_s2,
    input logic [ListWidth-1:0] decide_replay_append_list_s2,
    input bank_entry_t decide_replay_append_entry_s2,
    input logic [CountWidth-1:0] replay_free_count,
    input logic decide_replay_pop_s2,
    input logic [ListWidth-1:0] decide_replay_pop_list_s2,
    input logic issue_replay_read_s0,
    input logic [ListWidth-1:0] issue_replay_read_list_s0,
    input bank_entry_t replay_pipe_entry_s1,
    input logic [Lists-1:0][CountWidth-1:0] replay_list_count,
    // entries popped from their lists that still keep replies for full lanes
    input logic [Entries-1:0] replay_store_held = '0
);

  // an entry is known by its line and the tag of its head port
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KeyBits-1:0] key_of(input bank_entry_t entry);
    return KeyBits'({entry.line_addr, entry.member[entry.port].tag});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // reference lists in parking order
  logic [Lists-1:0][Entries-1:0][KeyBits-1:0] model_key_q;
  logic [Lists-1:0][CountWidth-1:0] model_count_q;
  logic expect_s1_q;
  logic [KeyBits-1:0] expect_key_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
      expect_s1_q   <= 1'b0;
    end else begin
      for (int unsigned list = 0; list < Lists; list++) begin
        if (decide_replay_append_s2 && (decide_replay_append_list_s2 == ListWidth'(list))) begin
          model_count_q[list] <= model_count_q[list] + 1'b1;
        end else if (decide_replay_pop_s2 && (decide_replay_pop_list_s2 == ListWidth'(list))) begin
          model_count_q[list] <= model_count_q[list] - 1'b1;
        end
      end
      expect_s1_q <= issue_replay_read_s0;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned list = 0; list < Lists; list++) begin
      if (decide_replay_append_s2 && (decide_replay_append_list_s2 == ListWidth'(list))) begin
        for (int unsigned slot = 0; slot < Entries; slot++) begin
          if (CountWidth'(slot) == model_count_q[list]) begin
            model_key_q[list][slot] <= key_of(decide_replay_append_entry_s2);
          end
        end
      end else if (decide_replay_pop_s2 && (decide_replay_pop_list_s2 == ListWidth'(list))) begin
        for (int unsigned slot = 0; slot + 1 < Entries; slot++) begin
          model_key_q[list][slot] <= model_key_q[list][slot+1];
        end
      end
    end
    if (issue_replay_read_s0) begin
      expect_key_s1_q <= model_key_q[issue_replay_read_list_s0][0];
    end
  end

  logic [CountWidth+Lists-1:0] model_used;

  always_comb begin
    model_used = '0;
    for (int unsigned list = 0; list < Lists; list++) begin
      model_used = model_used + (CountWidth + Lists)'(model_count_q[list]);
    end
  end

  logic append_ok;
  logic pop_ok;
  logic read_ok;
  logic count_ok;
  logic free_ok;
  logic head_ok;

  // the bank parks only into a reserved entry and pops only a list it replays. s2 holds one
  // operation, so a park and a replay pop never meet, and the list counts rely on it.
  assign append_ok = !decide_replay_append_s2 ||
      ((replay_free_count != '0) && !decide_replay_pop_s2);
  assign pop_ok = !decide_replay_pop_s2 || (model_count_q[decide_replay_pop_list_s2] != '0);

  // only a nonempty list is read, and it has one replay in flight, so its head is never read
  // in the cycle it leaves
  assign read_ok = !issue_replay_read_s0 ||
      ((model_count_q[issue_replay_read_list_s0] != '0) &&
       !(decide_replay_pop_s2 && (issue_replay_read_list_s0 == decide_replay_pop_list_s2)));

  assign count_ok = (model_count_q == replay_list_count);
  assign free_ok = (32'(replay_free_count) + 32'(model_used) + $countones(replay_store_held))
      == Entries;
  assign head_ok = !expect_s1_q || (key_of(replay_pipe_entry_s1) == expect_key_s1_q);

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assume (append_ok);
      assume (pop_ok);
      assume (read_ok);
      assert (count_ok);
      assert (free_ok);
      assert (head_ok);
    end
  end
`else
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

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checking);

  // bank rules, which the proof assumes and simulation checks on the bank
  assert_append_reserved :
  assert property (append_ok);
  assert_pop_nonempty :
  assert property (pop_ok);
  assert_one_replay :
  assert property (read_ok);

  // nothing lost or leaked: every list holds what was parked on it and not yet replayed
  assert_list_count :
  assert property (count_ok);
  assert_free_count :
  assert property (free_ok);

  // replays leave in parking order, each exactly once
  assert_replay_in_order :
  assert property (head_ok);
`endif

endmodule

`ifndef FORMAL
bind ntw_mshr_replay ntw_mshr_replay_formal_sva #(
    .Cfg(Cfg)
) u_mshr_replay_formal_sva (
    .clk(clk),
    .rst_n(rst_n),
    .decide_replay_append_s2(decide_replay_append_s2),
    .decide_replay_append_list_s2(decide_replay_append_list_s2),
    .decide_replay_append_entry_s2(decide_replay_append_entry_s2),
    .replay_free_count(replay_free_count),
    .decide_replay_pop_s2(decide_replay_pop_s2),
    .decide_replay_pop_list_s2(decide_replay_pop_list_s2),
    .issue_replay_read_s0(issue_replay_read_s0),
    .issue_replay_read_list_s0(issue_replay_read_list_s0),
    .replay_pipe_entry_s1(replay_pipe_entry_s1),
    .replay_list_count(replay_list_count),
    .replay_store_held(slot_busy[Entries-1:0])
);
`endif
