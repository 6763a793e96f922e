module ntw_bias_walker
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned PendingPages = 2 ** SnoopIdWidth,
    localparam int unsigned PendingCountWidth = $clog2(PendingPages + 1),
    localparam int unsigned Slots = acquire_slots(Cfg.num_banks, Cfg.num_mshrs),
    localparam int unsigned SlotCountWidth = $clog2(Slots + 1)
) (
    input logic clk,
    input logic rst_n,

    // per-line flip operations; each bank answers its acquisitions apart and the others in order
    output logic [Cfg.num_banks-1:0] bias_bank_op_valid,
    input logic [Cfg.num_banks-1:0] bank_bias_op_ready,
    output line_op_t [Cfg.num_banks-1:0] bias_bank_op,
    input logic [Cfg.num_banks-1:0] bank_bias_op_done_valid,
    input logic [Cfg.num_banks-1:0] bank_bias_op_done_owned,
    input logic [Cfg.num_banks-1:0] bank_bias_op_done_acquire,
    input logic [Cfg.num_banks-1:0] bank_bias_lost,

    // pages of device-bias snoops, recorded at their bias check
    input logic tracker_walker_record_valid,
    input logic [PageAddrWidth-1:0] tracker_walker_record_page,
    output logic [PendingCountWidth-1:0] walker_tracker_pending_free,

    // flip commands from control
    input logic ctrl_bias_cmd_valid,
    output logic bias_ctrl_cmd_ready,
    input logic [PageAddrWidth-1:0] ctrl_bias_cmd_page,
    input logic ctrl_bias_cmd_to_device,
    output logic bias_ctrl_busy,
    output logic bias_ctrl_done,
    output logic bias_ctrl_aborted,

    // snoops of the command page, ahead of its commit
    input logic tracker_walker_snoop_checked,
    input logic host_walker_page_busy,

    // pages in flight and table word requests
    output logic walker_command_flipping,
    output logic [PageAddrWidth-1:0] walker_command_page,
    output logic walker_command_to_device,
    output logic walker_command_device,
    output logic walker_command_protect,
    output logic walker_command_frozen,
    output logic walker_command_committed,
    output logic walker_command_abort_drain,
    output logic [PendingPages-1:0] walker_pending_valid,
    output logic [PendingPages-1:0][PageAddrWidth-1:0] walker_pending_page,
    output logic walker_table_command_req,
    output logic walker_table_command_update,
    output logic walker_table_snoop_req,
    output logic [PageAddrWidth-1:0] walker_snoop_page,
    input logic table_walker_command_done,
    input logic table_walker_snoop_done,
    input logic table_walker_result_bit,
    input logic table_walker_read_failed,
    input logic table_walker_held
);

  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned LineIdxWidth = $clog2(LinesPerPage);
  localparam int unsigned OpDepth = 4;
  localparam int unsigned OpCountWidth = $clog2(OpDepth + 1);
  // each bank can hold its ordered operations and one acquisition per slot
  localparam int unsigned OutstandingWidth = $clog2(Banks * (OpDepth + Slots) + 1);
  localparam int unsigned PendingIdxWidth = $clog2(PendingPages);

  // the freeze reaches the banks through the tracker's register, and the commit waits the
  // banks' loss-report delay after that, so a range pass or snoop that took a line just before
  // the freeze reached its bank is reported in time to abort
  localparam int unsigned FreezeReach = 1;
  localparam int unsigned LossDelay = 4;
  localparam int unsigned CommitDelay = FreezeReach + LossDelay;
  localparam int unsigned LossCountWidth = $clog2(CommitDelay + 1);

  typedef enum logic {
    CTX_COMMAND = 1'b0,
    CTX_SNOOP   = 1'b1
  } context_e;

  typedef struct packed {context_e owner;} op_tag_t;

  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_PROBE,
    CMD_ACQUIRE,
    CMD_ACQUIRE_DRAIN,
    CMD_FREEZE,
    CMD_CONVERT,
    CMD_INVALIDATE,
    CMD_WALK_DRAIN,
    CMD_ABORT_DRAIN,
    CMD_UPDATE,
    CMD_DONE
  } command_state_e;

  typedef enum logic [1:0] {
    SNP_IDLE,
    SNP_WALK,
    SNP_DRAIN,
    SNP_UPDATE
  } snoop_state_e;

  function automatic logic [LineAddrWidth-1:0] line_of_page(input logic [PageAddrWidth-1:0] page,
                                                            input logic [LineIdxWidth-1:0] line);
    return {page, line};
  endfunction

  // ports open one cycle after reset
  logic rst_n_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_active_q <= 1'b0;
    end else begin
      rst_n_active_q <= 1'b1;
    end
  end

  // per-bank operation registers and the owners of operations in flight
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
  logic [Banks-1:0] op_load_acquire;
  logic [SlotCountWidth-1:0] acquire_open_q[Banks];
  logic [Banks-1:0] acquire_done;
  logic [Banks-1:0] ordered_done;

  logic snoop_op_want;
  line_op_t snoop_op;
  logic [BankIdWidth-1:0] snoop_op_bank;
  logic snoop_op_taken;
  logic command_op_want;
  line_op_t command_op;
  logic [BankIdWidth-1:0] command_op_bank;
  logic command_op_taken;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      op_fire[bank] = op_valid_q[bank] && bank_bias_op_ready[bank];
      op_room[bank] = (!op_valid_q[bank] || op_fire[bank]) && op_tag_push_ready[bank];
      op_load_snoop[bank] = snoop_op_want && (snoop_op_bank == BankIdWidth'(bank)) && op_room[bank];
      // the last tag slot of each bank is kept for the snoop context, and a bank takes one
      // acquisition per slot
      op_load_command[bank] = command_op_want && (command_op_bank == BankIdWidth'(bank))
          && op_room[bank] && !op_load_snoop[bank]
          && (op_tag_count[bank] < OpCountWidth'(OpDepth - 1))
          && !((command_op.op == LOP_ACQUIRE) && (acquire_open_q[bank] == SlotCountWidth'(Slots)));
      op_load_acquire[bank] = op_load_command[bank] && (command_op.op == LOP_ACQUIRE);
      op_tag_in[bank].owner = op_load_snoop[bank] ? CTX_SNOOP : CTX_COMMAND;
      acquire_done[bank] = bank_bias_op_done_valid[bank] && bank_bias_op_done_acquire[bank];
      ordered_done[bank] = bank_bias_op_done_valid[bank] && !bank_bias_op_done_acquire[bank];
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
        .push_valid(op_load_snoop[bank] || (op_load_command[bank] && !op_load_acquire[bank])),
        .push_ready(op_tag_push_ready[bank]),
        .push_data(op_tag_in[bank]),
        .pop_valid(op_tag_pending[bank]),
        .pop_ready(ordered_done[bank]),
        .pop_data(op_tag_out[bank]),
        .count(op_tag_count[bank])
    );

    // acquisitions in flight at the bank, from their loads until their completions
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acquire_open_q[bank] <= '0;
      end else begin
        acquire_open_q[bank] <= acquire_open_q[bank] + SlotCountWidth'(op_load_acquire[bank])
            - SlotCountWidth'(acquire_done[bank]);
      end
    end

    assign bias_bank_op_valid[bank] = op_valid_q[bank];
    assign bias_bank_op[bank] = op_q[bank];
  end

  // operations completed this cycle, per context
  logic [OutstandingWidth-1:0] command_done_count;
  logic [OutstandingWidth-1:0] snoop_done_count;
  logic command_line_lost;

  always_comb begin
    command_done_count = '0;
    snoop_done_count = '0;
    command_line_lost = 1'b0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (acquire_done[bank]) begin
        command_done_count = command_done_count + 1'b1;
        command_line_lost |= !bank_bias_op_done_owned[bank];
      end else if (ordered_done[bank] && op_tag_pending[bank]) begin
        if (op_tag_out[bank].owner == CTX_SNOOP) begin
          snoop_done_count = snoop_done_count + 1'b1;
        end else begin
          command_done_count = command_done_count + 1'b1;
          command_line_lost |= !bank_bias_op_done_owned[bank];
        end
      end
    end
  end

  // snoop-started pages, in order of their first device-bias snoop
  logic [PendingPages-1:0] pending_valid_q;
  logic [PendingPages-1:0][PageAddrWidth-1:0] pending_page_q;
  logic [PendingIdxWidth-1:0] pending_head_q;
  logic [PendingIdxWidth-1:0] pending_tail_q;
  logic [PendingCountWidth-1:0] pending_free_q;
  logic pending_pop;

  // command context
  command_state_e command_state_q;
  logic [PageAddrWidth-1:0] command_page_q;
  logic command_to_device_q;
  logic [LineIdxWidth:0] command_line_q;
  logic [OutstandingWidth-1:0] command_outstanding_q;
  logic [LossCountWidth-1:0] command_freeze_count_q;
  logic command_aborted_q;
  logic command_abort_open;
  logic command_abort_event;
  logic command_abort;
  logic command_commit;
  logic command_walk_end;
  logic command_walking;
  logic command_page_pending;
  logic command_start;
  logic command_start_pending;
  logic command_wait_q;
  logic command_waiting;

  always_comb begin
    command_page_pending = 1'b0;
    command_start_pending = tracker_walker_record_valid
        && (tracker_walker_record_page == ctrl_bias_cmd_page);
    for (int unsigned slot = 0; slot < PendingPages; slot++) begin
      command_page_pending |= pending_valid_q[slot] && (pending_page_q[slot] == command_page_q);
      command_start_pending |= pending_valid_q[slot]
          && (pending_page_q[slot] == ctrl_bias_cmd_page);
    end
  end

  // a command waits only for the snoop-started flips of its page recorded by its start; a page
  // recorded later is walked after the command, so neither waits for the other
  assign command_start = (command_state_q == CMD_IDLE) && ctrl_bias_cmd_valid && rst_n_active_q;
  assign command_waiting = command_wait_q && command_page_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_wait_q <= 1'b0;
    end else if (command_start) begin
      command_wait_q <= command_start_pending;
    end else if (!command_page_pending) begin
      command_wait_q <= 1'b0;
    end
  end

  // a flip to device bias can be aborted from its start until its commit
  assign command_abort_open = command_to_device_q
      && (command_state_q inside {CMD_PROBE, CMD_ACQUIRE, CMD_ACQUIRE_DRAIN, CMD_FREEZE});
  assign command_abort_event = tracker_walker_snoop_checked || host_walker_page_busy
      || (bank_bias_lost != '0) || command_line_lost;
  assign command_abort = command_abort_open && (command_aborted_q || command_abort_event);
  assign command_commit = (command_state_q == CMD_FREEZE)
      && (command_freeze_count_q == LossCountWidth'(CommitDelay)) && !command_abort;

  assign command_walk_end = command_line_q[LineIdxWidth];
  assign command_walking = command_state_q inside {CMD_ACQUIRE, CMD_CONVERT, CMD_INVALIDATE};
  assign command_op_want = command_walking && !command_walk_end && !command_aborted_q;
  always_comb begin
    unique case (command_state_q)
      CMD_ACQUIRE: command_op.op = LOP_ACQUIRE;
      CMD_CONVERT: command_op.op = LOP_TO_DEVICE;
      default: command_op.op = LOP_INVALIDATE;
    endcase
  end
  assign command_op.line_addr = line_of_page(command_page_q, command_line_q[LineIdxWidth-1:0]);
  assign command_op_bank = bank_of(command_op.line_addr, BankBits);

  assign walker_table_command_req = ((command_state_q == CMD_PROBE) && !command_waiting)
      || (command_state_q == CMD_UPDATE);
  assign walker_table_command_update = (command_state_q == CMD_UPDATE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_state_q <= CMD_IDLE;
      command_page_q <= '0;
      command_to_device_q <= 1'b0;
      command_line_q <= '0;
      command_outstanding_q <= '0;
      command_freeze_count_q <= '0;
      command_aborted_q <= 1'b0;
    end else begin
      command_outstanding_q <= command_outstanding_q + OutstandingWidth'(command_op_taken)
          - command_done_count;

      if (command_op_want && command_op_taken) begin
        command_line_q <= command_line_q + 1'b1;
      end

      if (command_abort) begin
        command_aborted_q <= 1'b1;
      end

      if (command_state_q == CMD_FREEZE) begin
        command_freeze_count_q <= command_freeze_count_q + LossCountWidth'(
            command_freeze_count_q != LossCountWidth'(CommitDelay));
      end else begin
        command_freeze_count_q <= '0;
      end

      unique case (command_state_q)
        CMD_IDLE: begin
          if (command_start) begin
            command_state_q <= CMD_PROBE;
            command_page_q <= ctrl_bias_cmd_page;
            command_to_device_q <= ctrl_bias_cmd_to_device;
            command_aborted_q <= 1'b0;
          end
        end
        // A failed probe (user = 1, or an error on both reads) leaves the page's bias unknown.
        // A flip to device bias ends aborted and sends nothing, and a flip to host bias walks the
        // page, whose walk gives up only device-bias lines.
        CMD_PROBE: begin
          if (table_walker_command_done) begin
            command_line_q <= '0;
            if (table_walker_read_failed && command_to_device_q) begin
              command_state_q   <= CMD_DONE;
              command_aborted_q <= 1'b1;
            end else if (table_walker_read_failed) begin
              command_state_q <= CMD_INVALIDATE;
            end else if (table_walker_result_bit == command_to_device_q) begin
              command_state_q   <= CMD_DONE;
              command_aborted_q <= 1'b0;
            end else if (command_abort) begin
              command_state_q <= CMD_DONE;
            end else begin
              command_state_q <= command_to_device_q ? CMD_ACQUIRE : CMD_INVALIDATE;
            end
          end
        end
        CMD_ACQUIRE: begin
          if (command_abort) begin
            command_state_q <= CMD_ABORT_DRAIN;
          end else if (command_walk_end) begin
            command_state_q <= CMD_ACQUIRE_DRAIN;
          end
        end
        CMD_ACQUIRE_DRAIN: begin
          if (command_abort) begin
            command_state_q <= CMD_ABORT_DRAIN;
          end else if (command_outstanding_q == '0) begin
            command_state_q <= CMD_FREEZE;
          end
        end
        CMD_FREEZE: begin
          if (command_abort) begin
            command_state_q <= CMD_ABORT_DRAIN;
          end else if (command_commit) begin
            command_state_q <= CMD_CONVERT;
            command_line_q  <= '0;
          end
        end
        CMD_CONVERT, CMD_INVALIDATE: begin
          if (command_walk_end) begin
            command_state_q <= CMD_WALK_DRAIN;
          end
        end
        CMD_WALK_DRAIN: begin
          if (command_outstanding_q == '0) begin
            command_state_q <= CMD_UPDATE;
          end
        end
        CMD_ABORT_DRAIN: begin
          if (command_outstanding_q == '0) begin
            command_state_q <= CMD_DONE;
          end
        end
        // A failed update read writes nothing. A flip to host bias then completes with its page
        // owed host bias by the table unit, or, with no owed entry for its line, walks and asks
        // again. A flip to device bias ends aborted. The flag is set only with the move to
        // CMD_DONE, where it reaches no bias check.
        CMD_UPDATE: begin
          if (table_walker_command_done && table_walker_held) begin
            command_state_q <= CMD_INVALIDATE;
            command_line_q  <= '0;
          end else if (table_walker_command_done) begin
            command_state_q   <= CMD_DONE;
            command_aborted_q <= table_walker_read_failed && command_to_device_q;
          end
        end
        default: begin
          command_state_q <= CMD_IDLE;
        end
      endcase
    end
  end

  assign bias_ctrl_cmd_ready = (command_state_q == CMD_IDLE) && rst_n_active_q;
  assign bias_ctrl_busy = (command_state_q != CMD_IDLE);
  assign bias_ctrl_done = (command_state_q == CMD_DONE);
  assign bias_ctrl_aborted = (command_state_q == CMD_DONE) && command_aborted_q;

  assign walker_command_flipping = (command_state_q != CMD_IDLE);
  assign walker_command_page = command_page_q;
  assign walker_command_to_device = command_to_device_q;
  // every bias check of the page answers device bias from the commit of a flip to device bias,
  // and from the probe of a flip to host bias, until the new table word is installed
  assign walker_command_device = command_to_device_q
      ? (!command_aborted_q && (command_state_q inside {CMD_CONVERT, CMD_WALK_DRAIN, CMD_UPDATE}))
      : (command_state_q inside {CMD_INVALIDATE, CMD_WALK_DRAIN, CMD_UPDATE});

  // the page's lines stay out of victim choice from the start and out of range walks from the
  // freeze, both until every tag of the page has been converted
  assign walker_command_protect = command_to_device_q && !command_aborted_q
      && (command_state_q inside {CMD_PROBE, CMD_ACQUIRE, CMD_ACQUIRE_DRAIN, CMD_FREEZE,
                                  CMD_CONVERT, CMD_WALK_DRAIN});
  assign walker_command_frozen = command_to_device_q && !command_aborted_q
      && (command_state_q inside {CMD_FREEZE, CMD_CONVERT, CMD_WALK_DRAIN});

  // from the commit until the walk has converted every tag, E and M lines of the page are
  // device-bias lines to a snoop
  assign walker_command_committed = command_to_device_q && !command_aborted_q
      && (command_state_q inside {CMD_CONVERT, CMD_WALK_DRAIN});

  // an aborted flip's acquisitions still in the banks report at once and send nothing more
  assign walker_command_abort_drain = (command_state_q == CMD_ABORT_DRAIN);

  // pending pages, pushed by the tracker only for pages not yet in the list
  logic pending_push;

  assign pending_push = tracker_walker_record_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
      pending_head_q  <= '0;
      pending_tail_q  <= '0;
      pending_free_q  <= PendingCountWidth'(PendingPages);
    end else begin
      if (pending_pop) begin
        pending_valid_q[pending_head_q] <= 1'b0;
        pending_head_q <= pending_head_q + 1'b1;
      end
      if (pending_push) begin
        pending_valid_q[pending_tail_q] <= 1'b1;
        pending_tail_q <= pending_tail_q + 1'b1;
      end
      pending_free_q <= pending_free_q + PendingCountWidth'(pending_pop)
          - PendingCountWidth'(pending_push);
    end
  end

  always_ff @(posedge clk) begin
    if (pending_push) begin
      pending_page_q[pending_tail_q] <= tracker_walker_record_page;
    end
  end

  assign walker_tracker_pending_free = pending_free_q;
  assign walker_pending_valid = pending_valid_q;
  assign walker_pending_page = pending_page_q;

  // walk of the oldest pending page; a page recorded while the command context holds it is
  // walked after the command
  snoop_state_e snoop_state_q;
  logic [PageAddrWidth-1:0] snoop_page_q;
  logic [LineIdxWidth:0] snoop_line_q;
  logic [OutstandingWidth-1:0] snoop_outstanding_q;
  logic snoop_walk_end;
  logic snoop_head_held;

  assign snoop_head_held = (command_state_q != CMD_IDLE) && !command_waiting
      && (command_page_q == pending_page_q[pending_head_q]);
  assign snoop_walk_end = snoop_line_q[LineIdxWidth];
  assign snoop_op_want = (snoop_state_q == SNP_WALK) && !snoop_walk_end;
  assign snoop_op.op = LOP_INVALIDATE;
  assign snoop_op.line_addr = line_of_page(snoop_page_q, snoop_line_q[LineIdxWidth-1:0]);
  assign snoop_op_bank = bank_of(snoop_op.line_addr, BankBits);
  assign walker_table_snoop_req = (snoop_state_q == SNP_UPDATE);
  assign walker_snoop_page = snoop_page_q;
  // a flip held for want of an owed entry keeps its place and walks its page again
  assign pending_pop = (snoop_state_q == SNP_UPDATE) && table_walker_snoop_done
      && !table_walker_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_state_q <= SNP_IDLE;
      snoop_page_q <= '0;
      snoop_line_q <= '0;
      snoop_outstanding_q <= '0;
    end else begin
      snoop_outstanding_q <= snoop_outstanding_q + OutstandingWidth'(snoop_op_taken)
          - snoop_done_count;

      if (snoop_op_want && snoop_op_taken) begin
        snoop_line_q <= snoop_line_q + 1'b1;
      end

      unique case (snoop_state_q)
        SNP_IDLE: begin
          if (pending_valid_q[pending_head_q] && !snoop_head_held) begin
            snoop_state_q <= SNP_WALK;
            snoop_page_q <= pending_page_q[pending_head_q];
            snoop_line_q <= '0;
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
        default: begin
          if (table_walker_snoop_done) begin
            snoop_state_q <= SNP_IDLE;
          end
        end
      endcase
    end
  end

endmodule
