module ntw_bias_table_sva
  import ntw_pkg::*;
  import ntw_bias_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Copies = Cfg.bias_copies,
    localparam int unsigned Entries = Cfg.bias_entries,
    localparam int unsigned EntryIdxWidth = $clog2(Cfg.bias_entries)
) (
    input logic clk,
    input logic rst_n,
    input logic [Copies-1:0] lookup_table_miss_valid,
    input logic [Copies-1:0] table_lookup_miss_pop,
    input logic table_take_snoop,
    input logic table_take_command,
    input logic table_take_fill,
    input logic table_take_owed,
    input logic owed_gate_q,
    input logic reads_table_waiting,
    input logic table_write_bit_q,
    input logic table_new_bit_q,
    input mem_wr_req_t bias_mem_wr,
    input logic [LineWords-1:0][TableWordBits-1:0] owed_line_mask,
    input logic [OwedLines-1:0] owed_valid_q,
    input logic [OwedLines-1:0] owed_match,
    input logic table_promise,
    input logic table_room,
    input logic table_walker_held,
    input logic table_tracker_record_valid,
    input logic [Cfg.num_banks-1:0] table_bank_fill_valid,
    input logic [LinePageBits-1:0] table_page_pos,
    input logic fill_unknown,
    input logic table_owed_q,
    input logic table_bad_q,
    input logic reads_table_empty,
    input logic walker_table_command_update,
    input logic table_update_q,
    input logic reads_table_rsp,
    input logic reads_table_present,
    input logic table_reads_reading,
    input logic [LineAddrWidth-1:0] table_reads_line_addr,
    input logic mem_bias_rd_ready,
    input mem_rd_rsp_t mem_bias_rd,
    input logic bias_mem_wr_valid,
    input logic table_walker_command_done,
    input logic table_walker_snoop_done,
    input logic table_walker_read_failed,
    input logic [EntryIdxWidth-1:0] table_lookup_entry_idx,
    input logic [Entries-1:0] table_lookup_entry_valid
);

  // one request taken at a time, and a read-modify-write only with no snoop read in flight
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {table_take_snoop, table_take_command, table_take_fill, table_take_owed}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      table_take_snoop || (table_take_command && walker_table_command_update) || table_take_owed
      |-> reads_table_empty);

  // a write of owed bits starts with no snoop check waiting, and the walkers' writes after it
  // wait for a snoop read load
  assert property (@(posedge clk) disable iff (!rst_n) table_take_owed |-> !reads_table_waiting);
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_gate_q |-> !table_take_snoop && !(table_take_command && walker_table_command_update));

  // every write clears the owed bits of its line, and a flip's write sets its page's bit
  logic [LinePages-1:0] set_bit;

  assign set_bit = (table_write_bit_q && table_new_bit_q) ? (LinePages'(1) << table_page_pos) : '0;

  assert property (@(posedge clk) disable iff (!rst_n)
      bias_mem_wr_valid |-> ((bias_mem_wr.data & owed_line_mask & ~set_bit) == '0));

  // a flip to host bias that cannot keep its page owed is held, and only then
  assert property (@(posedge clk) disable iff (!rst_n)
      table_promise |-> table_write_bit_q && !table_new_bit_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      table_promise && !table_room |=> table_walker_held);
  assert property (@(posedge clk) disable iff (!rst_n)
      table_promise && table_room |=> !table_walker_held);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(owed_match));

  // a bank miss whose read failed is answered host bias when its page is owed, and otherwise
  // records its page and is not answered
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_unknown |-> table_bank_fill_valid == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      table_tracker_record_valid |-> fill_unknown);
  assert property (@(posedge clk) disable iff (!rst_n)
      (table_bank_fill_valid != '0) && table_bad_q |-> table_owed_q);

  cover property (@(posedge clk) disable iff (!rst_n) table_take_owed);
  cover property (@(posedge clk) disable iff (!rst_n) table_promise && (owed_match == '0));
  cover property (@(posedge clk) disable iff (!rst_n) table_promise && (owed_match != '0));
  cover property (@(posedge clk) disable iff (!rst_n) table_tracker_record_valid);
  cover property (@(posedge clk) disable iff (!rst_n) (table_bank_fill_valid != '0) && table_bad_q);
  cover property (@(posedge clk) disable iff (!rst_n) owed_valid_q == '1);

  // a fill answers the miss at the head of its own copy
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      table_lookup_miss_pop
  ) && ((table_lookup_miss_pop & ~lookup_table_miss_valid) == '0));

  // only an update writes the table
  assert property (@(posedge clk) disable iff (!rst_n) bias_mem_wr_valid |-> table_update_q);

  // a walker read that returned an error is made once more, of the same line, before any
  // answer, write or new request; a walker request makes at most two reads
  logic walker_request_q;
  logic rsp_retry;
  logic rsp_second_error;
  logic retry_wait_q;
  logic table_read_taken;
  logic [1:0] walker_reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_request_q <= 1'b0;
    end else if (table_take_snoop || table_take_command) begin
      walker_request_q <= 1'b1;
    end else if (table_take_fill || table_take_owed) begin
      walker_request_q <= 1'b0;
    end
  end

  assign table_read_taken = table_reads_reading && reads_table_present && mem_bias_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_reads_q <= '0;
    end else if (table_take_snoop || table_take_command || table_take_fill || table_take_owed) begin
      walker_reads_q <= '0;
    end else if (table_read_taken && (walker_reads_q != 2'd3)) begin
      walker_reads_q <= walker_reads_q + 1'b1;
    end
  end

  assign rsp_retry = reads_table_rsp && walker_request_q && mem_bias_rd.error
      && (walker_reads_q == 2'd1);
  assign rsp_second_error = reads_table_rsp && walker_request_q && mem_bias_rd.error
      && (walker_reads_q == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_wait_q <= 1'b0;
    end else if (rsp_retry) begin
      retry_wait_q <= 1'b1;
    end else if (table_read_taken) begin
      retry_wait_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_retry |=> table_reads_reading && $stable(table_reads_line_addr));
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_wait_q |-> !bias_mem_wr_valid && !table_walker_command_done && !table_walker_snoop_done
                       && !table_take_snoop && !table_take_command && !table_take_fill
                       && !table_take_owed);
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_request_q |-> walker_reads_q <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_request_q && (walker_reads_q == 2'd2) |-> !table_reads_reading);

  // no write follows a read that returned an error or poison, so no write carries its data
  logic rsp_bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_bad_q <= 1'b0;
    end else if (reads_table_rsp) begin
      rsp_bad_q <= mem_bias_rd.poison || mem_bias_rd.error;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) bias_mem_wr_valid |-> !rsp_bad_q);

  // a walker answer is failed exactly when its last read returned user = 1 or an error, and the
  // cached word is gone by then
  logic read_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_failed_q <= 1'b0;
    end else if (table_take_snoop || table_take_command || table_take_fill || table_take_owed) begin
      read_failed_q <= 1'b0;
    end else if (reads_table_rsp) begin
      read_failed_q <= mem_bias_rd.poison || mem_bias_rd.error;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      read_failed_q && table_update_q |-> !bias_mem_wr_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      read_failed_q && (table_walker_command_done || table_walker_snoop_done)
      |-> table_walker_read_failed && !table_lookup_entry_valid[table_lookup_entry_idx]);
  assert property (@(posedge clk) disable iff (!rst_n)
      table_walker_read_failed |-> read_failed_q
                                   && (table_walker_command_done || table_walker_snoop_done));

  // a walker request that ends after a second error
  cover property (@(posedge clk) disable iff (!rst_n) rsp_second_error && table_update_q);
  cover property (@(posedge clk) disable iff (!rst_n) rsp_second_error && !table_update_q);
  cover property (@(posedge clk) disable iff (!rst_n) rsp_retry && table_update_q);
  cover property (@(posedge clk) disable iff (!rst_n) rsp_retry && !table_update_q);
  cover property (@(posedge clk) disable iff (!rst_n)
      table_walker_read_failed && table_walker_command_done && table_update_q);
  cover property (@(posedge clk) disable iff (!rst_n)
      table_walker_read_failed && table_walker_command_done && !table_update_q);
  cover property (@(posedge clk) disable iff (!rst_n)
      table_walker_read_failed && table_walker_snoop_done);

  logic unused_rsp_fields;

  assign unused_rsp_fields = ^{mem_bias_rd.index, mem_bias_rd.data, bias_mem_wr.index,
      bias_mem_wr.line_addr, bias_mem_wr.poison};

endmodule

bind ntw_bias_table ntw_bias_table_sva #(.Cfg(Cfg)) u_bias_table_sva (.*);
