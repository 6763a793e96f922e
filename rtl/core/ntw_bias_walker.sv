module ntw_bias_walker
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned PendingPages = 2 ** SnoopIdWidth
) (
    input logic clk,
    input logic rst_n,

    // per-line flip operations, answered in order by each bank
    output logic [Cfg.num_banks-1:0] bias_bank_op_valid,
    input logic [Cfg.num_banks-1:0] bank_bias_op_ready,
    output line_op_t [Cfg.num_banks-1:0] bias_bank_op,
    input logic [Cfg.num_banks-1:0] bank_bias_op_done_valid,
    input logic [Cfg.num_banks-1:0] bank_bias_op_done_owned,

    // snooped lines, flushed ahead of every line operation
    output logic [Cfg.num_banks-1:0] bias_bank_snoop_valid,
    input logic [Cfg.num_banks-1:0] bank_bias_snoop_ready,
    output snoop_flush_t [Cfg.num_banks-1:0] bias_bank_snoop,
    input logic [Cfg.num_banks-1:0] bank_bias_snoop_done_valid,
    input logic [Cfg.num_banks-1:0][SnoopIdWidth-1:0] bank_bias_snoop_done_id,
    input logic [Cfg.num_banks-1:0] bank_bias_snoop_written_valid,
    input logic [Cfg.num_banks-1:0][SnoopIdWidth-1:0] bank_bias_snoop_written_id,

    // snoop-started flips
    input logic host_bias_flip_valid,
    output logic bias_host_flip_ready,
    input logic [PageAddrWidth-1:0] host_bias_flip_page,
    input logic [LineAddrWidth-1:0] host_bias_flip_line,
    input logic [SnoopIdWidth-1:0] host_bias_flip_id,
    output logic [2**SnoopIdWidth-1:0] bias_host_flush_done,
    output logic [PageAddrWidth-1:0] bias_host_walk_page,
    input logic host_bias_walk_busy,

    // flip commands from control
    input logic ctrl_bias_cmd_valid,
    output logic bias_ctrl_cmd_ready,
    input logic [PageAddrWidth-1:0] ctrl_bias_cmd_page,
    input logic ctrl_bias_cmd_to_device,
    output logic bias_ctrl_busy,
    output logic bias_ctrl_done,

    // pages in flight and table word requests
    output logic walker_command_flipping,
    output logic [PageAddrWidth-1:0] walker_command_page,
    output logic walker_command_to_device,
    output logic walker_command_probing,
    output logic walker_snoop_flipping,
    output logic [PageAddrWidth-1:0] walker_snoop_page,
    output logic [PendingPages-1:0] walker_pending_valid,
    output logic [PendingPages-1:0][PageAddrWidth-1:0] walker_pending_page,
    output logic walker_table_command_req,
    output logic walker_table_command_update,
    output logic walker_table_snoop_req,
    input logic table_walker_command_done,
    input logic table_walker_snoop_done,
    input logic table_walker_result_bit,

    // host-bias snoops of device memory, for the host-to-device completion
    output logic walker_command_hold,
    output logic walker_command_updating,
    output logic walker_command_lookup_hold,
    input logic host_walker_page_busy,
    input logic host_walker_snoop_done_valid,
    input logic [LineAddrWidth-1:0] host_walker_snoop_done_line
);

  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned LineIdxWidth = $clog2(LinesPerPage);
  localparam int unsigned OpDepth = 4;
  localparam int unsigned OpCountWidth = $clog2(OpDepth + 1);
  localparam int unsigned OutstandingWidth = $clog2(Banks * OpDepth + 1);
  localparam int unsigned BackoffWidth = 6;

  typedef enum logic {
    CTX_COMMAND = 1'b0,
    CTX_SNOOP   = 1'b1
  } context_e;

  typedef struct packed {
    context_e owner;
    logic [LineIdxWidth-1:0] line;
  } op_tag_t;

  function automatic logic [LineAddrWidth-1:0] line_of_page(input logic [PageAddrWidth-1:0] page,
                                                            input logic [LineIdxWidth-1:0] line);
    return {page, line};
  endfunction

  // flip context state
  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_PROBE,
    CMD_INVALIDATE,
    CMD_ACQUIRE,
    CMD_TO_DEVICE,
    CMD_DRAIN,
    CMD_BACKOFF,
    CMD_HOLD,
    CMD_UPDATE,
    CMD_DONE
  } command_state_e;

  typedef enum logic [2:0] {
    SNP_IDLE,
    SNP_WALK,
    SNP_DRAIN,
    SNP_UPDATE,
    SNP_FOLLOW,
    SNP_RETIRE
  } snoop_state_e;

  command_state_e command_state_q;
  logic [PageAddrWidth-1:0] command_page_q;
  logic [PendingPages-1:0] pending_valid_q;
  logic [PendingPages-1:0] pending_follow_q;
  logic [PendingPages-1:0][PageAddrWidth-1:0] pending_page_q;
  logic command_to_device_q;
  snoop_state_e snoop_state_q;
  logic [PageAddrWidth-1:0] snoop_page_q;

  // pages under snoop-started flips
  function automatic logic page_pending(input logic [PageAddrWidth-1:0] page);
    logic hit;
    hit = 1'b0;
    for (int unsigned slot = 0; slot < PendingPages; slot++) begin
      hit |= pending_valid_q[slot] && (pending_page_q[slot] == page);
    end
    return hit;
  endfunction

  logic command_flipping;
  logic snoop_flipping;
  logic rst_n_active_q;
  line_op_e command_phase_done_q;
  logic [BackoffWidth-1:0] command_backoff_q;
  logic command_completing_q;
  logic command_hold;

  assign command_flipping = (command_state_q != CMD_IDLE);
  assign snoop_flipping   = (snoop_state_q != SNP_IDLE);
  logic command_table_req;
  logic command_table_update;
  logic snoop_table_req;
  logic table_done_command;
  logic table_done_snoop;
  logic table_result_bit;

  assign table_done_command = table_walker_command_done;
  assign table_done_snoop   = table_walker_snoop_done;
  assign table_result_bit   = table_walker_result_bit;

  // ports open one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_active_q <= 1'b0;
    end else begin
      rst_n_active_q <= 1'b1;
    end
  end

  // per-bank operation registers and the tags of operations in flight
  logic [Banks-1:0] op_valid_q;
  line_op_t op_q[Banks];
  logic [Banks-1:0] op_fire;
  logic [Banks-1:0] op_room;
  logic [Banks-1:0] op_load_snoop;
  logic [Banks-1:0] op_load_command;
  op_tag_t op_tag_in[Banks];
  op_tag_t op_tag_out[Banks];
  logic [Banks-1:0] op_tag_push_ready;
  logic [Banks-1:0] op_tag_pending;
  logic [OpCountWidth-1:0] op_tag_count[Banks];

  logic snoop_op_want;
  line_op_t snoop_op;
  logic [BankIdWidth-1:0] snoop_op_bank;
  op_tag_t snoop_op_tag;
  logic snoop_op_taken;
  logic command_op_want;
  line_op_t command_op;
  logic [BankIdWidth-1:0] command_op_bank;
  op_tag_t command_op_tag;
  logic command_op_taken;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      op_fire[bank] = op_valid_q[bank] && bank_bias_op_ready[bank];
      op_room[bank] = (!op_valid_q[bank] || op_fire[bank]) && op_tag_push_ready[bank];
      op_load_snoop[bank] = snoop_op_want && (snoop_op_bank == BankIdWidth'(bank)) && op_room[bank];
      // the last tag slot of each bank is kept for the snoop context
      op_load_command[bank] = command_op_want && (command_op_bank == BankIdWidth'(bank))
          && op_room[bank] && !op_load_snoop[bank]
          && (op_tag_count[bank] < OpCountWidth'(OpDepth - 1));
      op_tag_in[bank] = op_load_snoop[bank] ? snoop_op_tag : command_op_tag;
    end
    snoop_op_taken   = (op_load_snoop != '0);
    command_op_taken = (op_load_command != '0);
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_op
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        op_valid_q[bank] <= 1'b0;
      end else begin
        if (op_load_snoop[bank] || op_load_command[bank]) begin
          op_valid_q[bank] <= 1'b1;
        end else if (op_fire[bank]) begin
          op_valid_q[bank] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (op_load_snoop[bank]) begin
        op_q[bank] <= snoop_op;
      end else if (op_load_command[bank]) begin
        op_q[bank] <= command_op;
      end
    end

    ntw_fifo #(
        .T(op_tag_t),
        .Depth(OpDepth)
    ) u_op_tags (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(op_load_snoop[bank] || op_load_command[bank]),
        .push_ready(op_tag_push_ready[bank]),
        .push_data(op_tag_in[bank]),
        .pop_valid(op_tag_pending[bank]),
        .pop_ready(bank_bias_op_done_valid[bank]),
        .pop_data(op_tag_out[bank]),
        .count(op_tag_count[bank])
    );

    assign bias_bank_op_valid[bank] = op_valid_q[bank];
    assign bias_bank_op[bank] = op_q[bank];
  end

  // operations completed this cycle, per context
  logic [OutstandingWidth-1:0] command_done_count;
  logic [OutstandingWidth-1:0] snoop_done_count;
  logic [LinesPerPage-1:0] command_owned_set;
  logic [LinesPerPage-1:0] command_owned_clear;
  logic [LinesPerPage-1:0] command_owned_q;
  logic [LinesPerPage-1:0] command_owned_next;

  always_comb begin
    command_done_count = '0;
    snoop_done_count = '0;
    command_owned_set = '0;
    command_owned_clear = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (bank_bias_op_done_valid[bank] && op_tag_pending[bank]) begin
        if (op_tag_out[bank].owner == CTX_SNOOP) begin
          snoop_done_count = snoop_done_count + 1'b1;
        end else begin
          command_done_count = command_done_count + 1'b1;
          if (bank_bias_op_done_owned[bank]) begin
            command_owned_set[op_tag_out[bank].line] = 1'b1;
          end else begin
            command_owned_clear[op_tag_out[bank].line] = 1'b1;
          end
        end
      end
    end

    // a line answered to a host-bias snoop may have left the device
    if (host_walker_snoop_done_valid
        && (host_walker_snoop_done_line[LineAddrWidth-1:LineIdxWidth] == command_page_q)) begin
      command_owned_clear[host_walker_snoop_done_line[LineIdxWidth-1:0]] = 1'b1;
    end
    command_owned_next = (command_owned_q | command_owned_set) & ~command_owned_clear;
  end

  // command context, one page at a time in either direction
  logic [LineIdxWidth:0] command_line_q;
  logic [OutstandingWidth-1:0] command_outstanding_q;
  logic command_line_skip;
  logic command_walk_end;
  logic command_issue;
  line_op_e command_phase_op;

  always_comb begin
    case (command_state_q)
      CMD_ACQUIRE: command_phase_op = LOP_ACQUIRE;
      CMD_TO_DEVICE: command_phase_op = LOP_TO_DEVICE;
      default: command_phase_op = LOP_INVALIDATE;
    endcase
  end

  // owned lines are not acquired again
  assign command_line_skip = (command_state_q == CMD_ACQUIRE)
      && command_owned_q[command_line_q[LineIdxWidth-1:0]];
  assign command_walk_end = command_line_q[LineIdxWidth];
  assign command_issue = (command_state_q inside {CMD_INVALIDATE, CMD_ACQUIRE, CMD_TO_DEVICE})
      && !command_walk_end;
  assign command_op_want = command_issue && !command_line_skip;
  assign command_op.op = command_phase_op;
  assign command_op.line_addr = line_of_page(command_page_q, command_line_q[LineIdxWidth-1:0]);
  assign command_op_bank = bank_of(command_op.line_addr, BankBits);
  assign command_op_tag = '{owner: CTX_COMMAND, line: command_line_q[LineIdxWidth-1:0]};

  // a command waits for a snoop-started flip of its page, so flips of one page keep their order
  logic command_page_pending;

  assign command_page_pending = page_pending(command_page_q);

  assign command_table_req = ((command_state_q == CMD_PROBE) && !command_page_pending)
      || (command_state_q == CMD_UPDATE);
  assign command_table_update = (command_state_q == CMD_UPDATE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_state_q <= CMD_IDLE;
      command_page_q <= '0;
      command_to_device_q <= 1'b0;
      command_line_q <= '0;
      command_owned_q <= '0;
      command_outstanding_q <= '0;
      command_completing_q <= 1'b0;
    end else begin
      command_outstanding_q <= command_outstanding_q + OutstandingWidth'(command_op_taken)
          - command_done_count;
      command_owned_q <= command_owned_next;

      if (command_issue && (command_line_skip || command_op_taken)) begin
        command_line_q <= command_line_q + 1'b1;
      end

      case (command_state_q)
        CMD_IDLE: begin
          if (ctrl_bias_cmd_valid && rst_n_active_q) begin
            command_state_q <= CMD_PROBE;
            command_page_q <= ctrl_bias_cmd_page;
            command_to_device_q <= ctrl_bias_cmd_to_device;
          end
        end
        CMD_PROBE: begin
          if (table_done_command) begin
            command_line_q  <= '0;
            command_owned_q <= '0;
            if (table_result_bit == command_to_device_q) begin
              command_state_q <= CMD_DONE;
            end else begin
              command_state_q <= command_to_device_q ? CMD_ACQUIRE : CMD_INVALIDATE;
            end
          end
        end
        CMD_INVALIDATE, CMD_ACQUIRE, CMD_TO_DEVICE: begin
          if (command_walk_end) begin
            command_state_q <= CMD_DRAIN;
          end
        end
        CMD_DRAIN: begin
          if (command_outstanding_q == '0) begin
            command_line_q <= '0;
            if (!command_to_device_q) begin
              command_state_q <= CMD_UPDATE;
            end else if (command_phase_done_q == LOP_ACQUIRE) begin
              command_state_q <= CMD_HOLD;
            end else if (command_owned_next == '1) begin
              command_state_q <= CMD_UPDATE;
              command_completing_q <= 1'b0;
            end else begin
              // a lost line gives the step up, and the held snoops go on as host-bias snoops
              command_state_q <= CMD_BACKOFF;
              command_completing_q <= 1'b0;
            end
          end
        end
        // snoop lookups of the page are held from here; the completion starts only if no line
        // was lost and no snoop already past its lookup is still open on the page
        CMD_HOLD: begin
          if ((command_owned_next == '1) && !host_walker_page_busy) begin
            command_state_q <= CMD_TO_DEVICE;
            command_completing_q <= 1'b1;
          end else begin
            command_state_q <= CMD_BACKOFF;
          end
        end
        CMD_BACKOFF: begin
          if (command_backoff_q == '1) begin
            command_state_q <= CMD_ACQUIRE;
          end
        end
        CMD_UPDATE: begin
          if (table_done_command) begin
            command_state_q <= CMD_DONE;
          end
        end
        default: begin
          command_state_q <= CMD_IDLE;
          command_completing_q <= 1'b0;
        end
      endcase
    end
  end

  // lines lost to snoops are acquired again after a pause, which leaves the
  // bank pipelines to other work while grants are on their way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_backoff_q <= '0;
    end else if (command_state_q == CMD_BACKOFF) begin
      command_backoff_q <= command_backoff_q + 1'b1;
    end else begin
      command_backoff_q <= '0;
    end
  end

  // the walk that the drain closes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_phase_done_q <= LOP_INVALIDATE;
    end else if (command_issue) begin
      command_phase_done_q <= command_phase_op;
    end
  end

  assign command_hold = command_to_device_q
      && ((command_state_q == CMD_HOLD) || command_completing_q);

  assign bias_ctrl_cmd_ready = (command_state_q == CMD_IDLE) && rst_n_active_q;
  assign bias_ctrl_busy = command_flipping;
  assign bias_ctrl_done = (command_state_q == CMD_DONE);

  // snooped lines, one per open device-bias snoop, each sent to its bank's snoop slot
  logic line_queue_room;
  logic line_queue_valid;
  snoop_flush_t line_queue_head;
  logic [BankIdWidth-1:0] line_queue_bank;
  logic line_queue_pop;
  logic [Banks-1:0] snoop_line_valid_q;
  snoop_flush_t snoop_line_q[Banks];
  logic [Banks-1:0] snoop_line_load;
  logic [$clog2(PendingPages + 1)-1:0] unused_line_queue_count;
  logic snoop_accept;
  snoop_flush_t snoop_accept_line;

  assign snoop_accept_line.id = host_bias_flip_id;
  assign snoop_accept_line.line_addr = host_bias_flip_line;

  ntw_fifo #(
      .T(snoop_flush_t),
      .Depth(PendingPages)
  ) u_line_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(snoop_accept),
      .push_ready(line_queue_room),
      .push_data(snoop_accept_line),
      .pop_valid(line_queue_valid),
      .pop_ready(line_queue_pop),
      .pop_data(line_queue_head),
      .count(unused_line_queue_count)
  );

  assign line_queue_bank = bank_of(line_queue_head.line_addr, BankBits);

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      snoop_line_load[bank] = line_queue_valid && (line_queue_bank == BankIdWidth'(bank))
          && (!snoop_line_valid_q[bank] || bank_bias_snoop_ready[bank]);
    end
    line_queue_pop = (snoop_line_load != '0);
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_snoop_line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snoop_line_valid_q[bank] <= 1'b0;
      end else if (snoop_line_load[bank]) begin
        snoop_line_valid_q[bank] <= 1'b1;
      end else if (bank_bias_snoop_ready[bank]) begin
        snoop_line_valid_q[bank] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (snoop_line_load[bank]) begin
        snoop_line_q[bank] <= line_queue_head;
      end
    end

    assign bias_bank_snoop_valid[bank] = snoop_line_valid_q[bank];
    assign bias_bank_snoop[bank] = snoop_line_q[bank];
  end

  // flushed lines by snoop id, clean ones at their pass and dirty ones at their write response
  always_comb begin
    bias_host_flush_done = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (bank_bias_snoop_done_valid[bank]) begin
        bias_host_flush_done[bank_bias_snoop_done_id[bank]] = 1'b1;
      end
      if (bank_bias_snoop_written_valid[bank]) begin
        bias_host_flush_done[bank_bias_snoop_written_id[bank]] = 1'b1;
      end
    end
  end

  // pages under snoop-started flips, in order of their first snoop; every entry is compared
  // with the lookups, so the rest of each page and its table word follow the snooped lines
  logic [SnoopIdWidth-1:0] pending_head_q;
  logic [SnoopIdWidth-1:0] pending_tail_q;
  logic pending_hit;
  logic pending_push;
  logic pending_pop;

  assign pending_hit = page_pending(host_bias_flip_page);

  assign snoop_accept = host_bias_flip_valid && rst_n_active_q && line_queue_room
      && (pending_hit || !pending_valid_q[pending_tail_q]);
  assign bias_host_flip_ready = snoop_accept;
  assign pending_push = snoop_accept && !pending_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q  <= '0;
      pending_follow_q <= '0;
      pending_head_q   <= '0;
      pending_tail_q   <= '0;
    end else begin
      if (pending_pop) begin
        pending_valid_q[pending_head_q] <= 1'b0;
        pending_head_q <= pending_head_q + 1'b1;
      end
      // a snoop to a page that a command is flipping to host bias only waits for that flip
      if (pending_push) begin
        pending_valid_q[pending_tail_q] <= 1'b1;
        pending_follow_q[pending_tail_q] <= command_flipping && !command_to_device_q
            && (command_state_q != CMD_PROBE) && (command_page_q == host_bias_flip_page);
        pending_tail_q <= pending_tail_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pending_push) begin
      pending_page_q[pending_tail_q] <= host_bias_flip_page;
    end
  end

  // page walk of the oldest pending page, behind the snooped lines and the completion step
  logic [LineIdxWidth:0] snoop_line_count_q;
  logic [OutstandingWidth-1:0] snoop_outstanding_q;
  logic snoop_walk_want;
  logic snoop_walk_end;
  logic snoop_command_order;

  assign snoop_walk_end = snoop_line_count_q[LineIdxWidth];
  assign snoop_walk_want = (snoop_state_q == SNP_WALK) && !snoop_walk_end && !command_completing_q;
  assign snoop_op_want = snoop_walk_want;
  assign snoop_op.op = LOP_INVALIDATE;
  assign snoop_op.line_addr = line_of_page(snoop_page_q, snoop_line_count_q[LineIdxWidth-1:0]);
  assign snoop_op_tag = '{owner: CTX_SNOOP, line: snoop_line_count_q[LineIdxWidth-1:0]};
  assign snoop_op_bank = bank_of(snoop_op.line_addr, BankBits);

  // the table word of a page that a command is flipping to device is written after the command
  assign snoop_command_order = command_to_device_q
      && (command_state_q inside {CMD_UPDATE, CMD_DONE}) && (command_page_q == snoop_page_q);
  assign snoop_table_req = (snoop_state_q == SNP_UPDATE) && !snoop_command_order;
  assign pending_pop = (snoop_state_q == SNP_RETIRE) && !host_bias_walk_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_state_q <= SNP_IDLE;
      snoop_page_q <= '0;
      snoop_line_count_q <= '0;
      snoop_outstanding_q <= '0;
    end else begin
      snoop_outstanding_q <= snoop_outstanding_q + OutstandingWidth'(snoop_op_taken)
          - snoop_done_count;

      if (snoop_walk_want && snoop_op_taken) begin
        snoop_line_count_q <= snoop_line_count_q + 1'b1;
      end

      case (snoop_state_q)
        SNP_IDLE: begin
          if (pending_valid_q[pending_head_q]) begin
            snoop_state_q <= pending_follow_q[pending_head_q] ? SNP_FOLLOW : SNP_WALK;
            snoop_page_q <= pending_page_q[pending_head_q];
            snoop_line_count_q <= '0;
          end
        end
        SNP_FOLLOW: begin
          if (!(command_flipping && !command_to_device_q && (command_state_q != CMD_PROBE)
                && (command_page_q == snoop_page_q))) begin
            snoop_state_q <= SNP_RETIRE;
          end
        end
        SNP_WALK: begin
          if (snoop_walk_end) begin
            snoop_state_q <= SNP_DRAIN;
          end
        end
        SNP_DRAIN: begin
          if (snoop_outstanding_q == '0) begin
            snoop_state_q <= SNP_UPDATE;
          end
        end
        SNP_UPDATE: begin
          if (table_done_snoop) begin
            snoop_state_q <= SNP_RETIRE;
          end
        end
        // a snoop of the page still open keeps its misses waiting after the table write
        SNP_RETIRE: begin
          if (!host_bias_walk_busy) begin
            snoop_state_q <= SNP_IDLE;
          end
        end
        default: begin
          snoop_state_q <= SNP_IDLE;
        end
      endcase
    end
  end

  assign bias_host_walk_page = snoop_page_q;
  assign walker_pending_valid = pending_valid_q;
  assign walker_pending_page = pending_page_q;

  // pages in flight and table requests
  assign walker_command_flipping = command_flipping;
  assign walker_command_page = command_page_q;
  assign walker_command_to_device = command_to_device_q;
  assign walker_command_probing = (command_state_q == CMD_PROBE);
  assign walker_snoop_flipping = snoop_flipping;
  assign walker_snoop_page = snoop_page_q;
  assign walker_table_command_req = command_table_req;
  assign walker_table_command_update = command_table_update;
  assign walker_table_snoop_req = snoop_table_req;
  assign walker_command_hold = command_hold;
  assign walker_command_updating = command_to_device_q && (command_state_q == CMD_UPDATE);

  // misses to a page flipping to device bias wait only while its lines move to device states
  assign walker_command_lookup_hold = command_to_device_q
      && ((command_state_q inside {CMD_HOLD, CMD_UPDATE})
          || (command_completing_q && (command_state_q == CMD_TO_DEVICE))
          || (command_completing_q && (command_state_q == CMD_DRAIN)
              && (command_phase_done_q == LOP_TO_DEVICE)));

  logic unused_line_queue;

  assign unused_line_queue = ^unused_line_queue_count;

endmodule
