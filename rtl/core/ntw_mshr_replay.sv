module ntw_mshr_replay
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Entries = Cfg.replay_entries,
    localparam int unsigned Lists = Cfg.num_mshrs,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned ListWidth = (Lists > 1) ? $clog2(Lists) : 1,
    localparam int unsigned CountWidth = $clog2(Entries + 1)
) (
    input logic clk,
    input logic rst_n,

    // park at s2
    input logic decide_replay_append_s2,
    input logic [ListWidth-1:0] decide_replay_append_list_s2,
    input bank_entry_t decide_replay_append_entry_s2,
    input logic [Ports-1:0] decide_replay_append_ports_s2,
    input logic decide_replay_append_fadd_s2,
    output logic [CountWidth-1:0] replay_free_count,

    // head leaves at s2
    input logic decide_replay_pop_s2,
    input logic [ListWidth-1:0] decide_replay_pop_list_s2,

    // head read at s0, entry at s1
    input logic issue_replay_read_s0,
    input logic [ListWidth-1:0] issue_replay_read_list_s0,
    output bank_entry_t replay_pipe_entry_s1,

    // per-list status
    output logic [Lists-1:0] replay_list_nonempty,
    output logic [Lists-1:0][Ports-1:0] replay_list_head_ports,
    output logic [Lists-1:0] replay_list_head_fadd,
    output logic [Lists-1:0][CountWidth-1:0] replay_list_count
);

  localparam int unsigned BodyWidth = $bits(bank_entry_t);

  logic [Entries-1:0] used_q;
  logic [Entries-1:0][EntryWidth-1:0] next_q;
  logic [Entries-1:0][Ports-1:0] ports_q;
  logic [Entries-1:0] fadd_q;
  logic [Lists-1:0][EntryWidth-1:0] head_q;
  logic [Lists-1:0][EntryWidth-1:0] tail_q;
  logic [Lists-1:0][CountWidth-1:0] count_q;

  // free entry
  logic [Entries-1:0] free_mask;
  logic [EntryWidth-1:0] free_index;

  assign free_mask = ~used_q;

  always_comb begin
    free_index = '0;
    for (int entry = int'(Entries) - 1; entry >= 0; entry--) begin
      if (free_mask[entry]) begin
        free_index = EntryWidth'(entry);
      end
    end
  end

  assign replay_free_count = CountWidth'($countones(free_mask));

  // list pointers
  logic [EntryWidth-1:0] pop_entry;

  assign pop_entry = head_q[decide_replay_pop_list_s2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      for (int list = 0; list < int'(Lists); list++) begin
        count_q[list] <= '0;
      end
    end else begin
      if (decide_replay_append_s2) begin
        used_q[free_index] <= 1'b1;
        count_q[decide_replay_append_list_s2] <= count_q[decide_replay_append_list_s2] + 1'b1;
      end
      if (decide_replay_pop_s2) begin
        used_q[pop_entry] <= 1'b0;
        count_q[decide_replay_pop_list_s2] <= count_q[decide_replay_pop_list_s2] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide_replay_append_s2) begin
      ports_q[free_index] <= decide_replay_append_ports_s2;
      fadd_q[free_index] <= decide_replay_append_fadd_s2;
      tail_q[decide_replay_append_list_s2] <= free_index;
      if (count_q[decide_replay_append_list_s2] == '0) begin
        head_q[decide_replay_append_list_s2] <= free_index;
      end else begin
        next_q[tail_q[decide_replay_append_list_s2]] <= free_index;
      end
    end
    if (decide_replay_pop_s2) begin
      head_q[decide_replay_pop_list_s2] <= next_q[pop_entry];
    end
  end

  for (genvar list = 0; list < Lists; list++) begin : g_status
    assign replay_list_nonempty[list] = (count_q[list] != '0);
    assign replay_list_head_ports[list] = ports_q[head_q[list]];
    assign replay_list_head_fadd[list] = fadd_q[head_q[list]];
    assign replay_list_count[list] = count_q[list];
  end

  // entry bodies
  logic [BodyWidth-1:0] body_read_data;

  ntw_ram_1r1w #(
      .Width(BodyWidth),
      .Depth(Entries)
  ) u_body (
      .clk(clk),
      .read_enable(issue_replay_read_s0),
      .read_addr(head_q[issue_replay_read_list_s0]),
      .read_data(body_read_data),
      .write_enable(decide_replay_append_s2),
      .write_addr(free_index),
      .write_mask(1'b1),
      .write_data(decide_replay_append_entry_s2)
  );

  assign replay_pipe_entry_s1 = bank_entry_t'(body_read_data);

endmodule
