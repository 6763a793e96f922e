module ntw_mshr_replay_formal
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgFormal,
    // free line and tag bits of a parked entry; the rest are zero
    parameter int unsigned LineBits = 1,
    parameter int unsigned TagBits = 2,
    localparam int unsigned KeyBits = LineBits + TagBits,
    localparam int unsigned Lists = Cfg.num_mshrs,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned ListWidth = (Lists > 1) ? $clog2(Lists) : 1,
    localparam int unsigned CountWidth = $clog2(Cfg.replay_entries + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic decide_replay_append_s2,
    input logic [ListWidth-1:0] decide_replay_append_list_s2,
    input logic [LineBits-1:0] append_line,
    input logic [TagBits-1:0] append_tag,
    input logic [Ports-1:0] decide_replay_append_ports_s2,
    input logic decide_replay_append_fadd_s2,
    input logic decide_replay_pop_s2,
    input logic [ListWidth-1:0] decide_replay_pop_list_s2,
    input logic issue_replay_read_s0,
    input logic [ListWidth-1:0] issue_replay_read_list_s0
);

  bank_entry_t decide_replay_append_entry_s2;
  logic [CountWidth-1:0] replay_free_count;
  bank_entry_t replay_pipe_entry_s1;
  logic [Lists-1:0] replay_list_nonempty;
  logic [Lists-1:0][Ports-1:0] replay_list_head_ports;
  logic [Lists-1:0] replay_list_head_fadd;
  logic [Lists-1:0][CountWidth-1:0] replay_list_count;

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

  always_comb begin
    decide_replay_append_entry_s2 = '0;
    decide_replay_append_entry_s2.line_addr = LineAddrWidth'(append_line);
    decide_replay_append_entry_s2.member[0].tag = ReqTagWidth'(append_tag);
    decide_replay_append_entry_s2.member[0].valid = 1'b1;
  end

  ntw_mshr_replay #(
      .Cfg(Cfg)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .decide_replay_append_s2(decide_replay_append_s2),
      .decide_replay_append_list_s2(decide_replay_append_list_s2),
      .decide_replay_append_entry_s2(decide_replay_append_entry_s2),
      .decide_replay_append_ports_s2(decide_replay_append_ports_s2),
      .decide_replay_append_fadd_s2(decide_replay_append_fadd_s2),
      .replay_free_count(replay_free_count),
      .decide_replay_pop_s2(decide_replay_pop_s2),
      .decide_replay_pop_list_s2(decide_replay_pop_list_s2),
      .issue_replay_read_s0(issue_replay_read_s0),
      .issue_replay_read_list_s0(issue_replay_read_list_s0),
      .replay_pipe_entry_s1(replay_pipe_entry_s1),
      .replay_list_nonempty(replay_list_nonempty),
      .replay_list_head_ports(replay_list_head_ports),
      .replay_list_head_fadd(replay_list_head_fadd),
      .replay_list_count(replay_list_count),
      .decide_replay_pop_late_s2('0),
      .decide_store_fill_s2(1'b0),
      .decide_store_fill_list_s2('0),
      .decide_store_fill_late_s2('0),
      .decide_store_fill_extra_s2('0),
      .store_slot_s2(),
      .store_fill_busy(),
      .decide_store_read_s2(1'b0),
      .decide_store_read_list_s2('0),
      .decide_store_read_ports_s2('0),
      .decide_store_read_place_s2('0),
      .decide_store_read_tag_s2('0),
      .pipe_store_ports_s7('0),
      .pipe_store_slot_s7('0),
      .pipe_store_line_s7(1'b0),
      .pipe_store_word_s7('0),
      .pipe_store_rsp_s7('0),
      .store_reply_valid(),
      .reply_store_ready('0),
      .store_reply_rsp(),
      .store_reply_line(),
      .store_reply_pending()
  );

  ntw_mshr_replay_formal_sva #(
      .Cfg(Cfg),
      .KeyBits(KeyBits)
  ) u_checker (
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
      .replay_list_count(replay_list_count)
  );

endmodule
