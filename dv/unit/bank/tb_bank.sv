module tb_bank;
  import ntw_pkg::*;

`ifdef TB_BANK_LARGE
  localparam cfg_t Cfg = CfgLarge;
`else
  localparam cfg_t Cfg = CfgSmall;
`endif
  localparam int unsigned Ports = Cfg.num_ports;
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned SetBits = line_set_bits(Cfg);
  localparam int unsigned TestBank = 1;
  localparam int unsigned HostTagBase = 'h10;
  localparam int unsigned DevTagBase = 'h400;
  localparam int unsigned DevTagLimit = 'h800;
  localparam int unsigned SnoopBound = 4000;
  localparam int unsigned StallLimit = 20000;
  localparam int unsigned MaxOutstanding = 48;

  // knobs
  int unsigned num_requests;
  int unsigned num_sets;
  int unsigned num_tags;
  int unsigned write_percent;
  int unsigned snoop_percent;
  int unsigned max_delay;
  int unsigned ready_percent;
  int unsigned device_percent;
  int unsigned burst_percent;
  int unsigned atomic_percent;
  int unsigned group_percent;
  int unsigned hot_groups;
  int unsigned fadd_percent;
  bit maintenance;
  bit flush_race;

  logic clk;
  logic rst_n;

  // dut ports
  logic bank_ctrl_sweep_done;
  logic [LineAddrWidth-1:0] ctrl_bank_devmem_base;
  logic [LineAddrWidth-1:0] ctrl_bank_devmem_limit;
  logic router_bank_valid;
  bank_entry_t router_bank_entry;
  logic bank_router_pop;
  logic [Ports-1:0] bank_port_rsp_valid;
  logic [Ports-1:0] port_bank_rsp_ready;
  lane_rsp_t [Ports-1:0] bank_port_rsp;
  logic bank_host_req_valid;
  logic host_bank_req_ready;
  host_req_t bank_host_req;
  logic bank_host_wb_valid;
  logic host_bank_wb_ready;
  host_wb_t bank_host_wb;
  logic host_bank_rsp_valid;
  host_rsp_t host_bank_rsp;
  logic host_bank_ack_valid;
  logic [EvictIdWidth-1:0] host_bank_ack_entry;
  logic host_bank_snp_valid;
  logic bank_host_snp_ready;
  host_snp_t host_bank_snp;
  logic bank_host_snp_rsp_valid;
  logic host_bank_snp_rsp_ready;
  host_snp_rsp_t bank_host_snp_rsp;
  logic bank_mem_rd_valid;
  logic mem_bank_rd_ready;
  mem_rd_req_t bank_mem_rd;
  logic mem_bank_rd_valid;
  mem_rd_rsp_t mem_bank_rd;
  logic bank_mem_wr_valid;
  logic mem_bank_wr_ready;
  mem_wr_req_t bank_mem_wr;
  logic mem_bank_wr_rsp_valid;
  mem_wr_rsp_t mem_bank_wr_rsp;
  logic bank_bias_req_valid;
  logic bias_bank_req_ready;
  bias_req_t bank_bias_req;
  logic bias_bank_rsp_valid;
  bias_rsp_t bias_bank_rsp;
  logic bank_bias_op_ready;
  logic bias_bank_op_valid;
  line_op_t bias_bank_op;
  logic ctrl_bank_range_valid;
  range_op_t ctrl_bank_range;
  logic bank_bias_op_done_valid;
  logic bank_bias_op_done_owned;
  logic bank_bias_op_done_acquire;
  // the tracker's abort of a flip to device bias, played by the testbench
  logic flip_abort;
  // the flip page's protection is exercised at the top level
  /* verilator lint_off UNUSEDSIGNAL */
  logic bank_bias_flip_lost;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bank_ctrl_range_ready;
  logic bank_ctrl_range_done;
  bank_events_t bank_ctrl_events;
  logic bank_ctrl_err_valid;
  err_rec_t bank_ctrl_err;
  logic bank_ctrl_tag_err_valid;
  err_rec_t bank_ctrl_tag_err;

  ntw_bank #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .top_bank_id(BankIdWidth'(TestBank)),
      .bank_ctrl_sweep_done(bank_ctrl_sweep_done),
      .ctrl_bank_devmem_base(ctrl_bank_devmem_base),
      .ctrl_bank_devmem_limit(ctrl_bank_devmem_limit),
      .router_bank_valid(router_bank_valid),
      .router_bank_entry(router_bank_entry),
      .bank_router_pop(bank_router_pop),
      .bank_port_rsp_valid(bank_port_rsp_valid),
      .port_bank_rsp_ready(port_bank_rsp_ready),
      .bank_port_rsp(bank_port_rsp),
      .bank_host_req_valid(bank_host_req_valid),
      .host_bank_req_ready(host_bank_req_ready),
      .bank_host_req(bank_host_req),
      .bank_host_wb_valid(bank_host_wb_valid),
      .host_bank_wb_ready(host_bank_wb_ready),
      .bank_host_wb(bank_host_wb),
      .host_bank_rsp_valid(host_bank_rsp_valid),
      .host_bank_rsp(host_bank_rsp),
      .host_bank_ack_valid(host_bank_ack_valid),
      .host_bank_ack_entry(host_bank_ack_entry),
      .host_bank_snp_valid(host_bank_snp_valid),
      .bank_host_snp_ready(bank_host_snp_ready),
      .host_bank_snp(host_bank_snp),
      .bank_host_snp_rsp_valid(bank_host_snp_rsp_valid),
      .host_bank_snp_rsp_ready(host_bank_snp_rsp_ready),
      .bank_host_snp_rsp(bank_host_snp_rsp),
      .bank_mem_rd_valid(bank_mem_rd_valid),
      .mem_bank_rd_ready(mem_bank_rd_ready),
      .bank_mem_rd(bank_mem_rd),
      .mem_bank_rd_valid(mem_bank_rd_valid),
      .mem_bank_rd(mem_bank_rd),
      .bank_mem_wr_valid(bank_mem_wr_valid),
      .mem_bank_wr_ready(mem_bank_wr_ready),
      .bank_mem_wr(bank_mem_wr),
      .mem_bank_wr_rsp_valid(mem_bank_wr_rsp_valid),
      .mem_bank_wr_rsp(mem_bank_wr_rsp),
      .bank_bias_req_valid(bank_bias_req_valid),
      .bias_bank_req_ready(bias_bank_req_ready),
      .bank_bias_req(bank_bias_req),
      .bias_bank_rsp_valid(bias_bank_rsp_valid),
      .bias_bank_rsp(bias_bank_rsp),
      .bias_bank_op_valid(bias_bank_op_valid),
      .bank_bias_op_ready(bank_bias_op_ready),
      .bias_bank_op(bias_bank_op),
      .bank_bias_op_done_valid(bank_bias_op_done_valid),
      .bank_bias_op_done_owned(bank_bias_op_done_owned),
      .bank_bias_op_done_acquire(bank_bias_op_done_acquire),
      .bias_bank_flip_protect(1'b0),
      .bias_bank_flip_frozen(1'b0),
      .bias_bank_flip_committed(1'b0),
      .bias_bank_flip_abort(flip_abort),
      .bias_bank_flip_page('0),
      .bank_bias_flip_lost(bank_bias_flip_lost),
      .ctrl_bank_range_valid(ctrl_bank_range_valid),
      .bank_ctrl_range_ready(bank_ctrl_range_ready),
      .ctrl_bank_range(ctrl_bank_range),
      .bank_ctrl_range_done(bank_ctrl_range_done),
      .bank_ctrl_events(bank_ctrl_events),
      .bank_ctrl_err_valid(bank_ctrl_err_valid),
      .bank_ctrl_err(bank_ctrl_err),
      .bank_ctrl_tag_err_valid(bank_ctrl_tag_err_valid),
      .bank_ctrl_tag_err(bank_ctrl_tag_err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned checks;
  longint unsigned cycle;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // address pool: lines of this bank in a few sets, host and device tags
  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [DataWidth-1:0] data_t;

  line_t pool[$];
  line_t window_base;
  line_t window_limit;

  function automatic line_t make_line(input int unsigned set, input int unsigned tag);
    return line_of(BankIdWidth'(TestBank), SetIdxWidth'(set), MaxLineTagWidth'(tag), BankBits,
                   SetBits);
  endfunction

  function automatic logic is_devmem(input line_t line);
    return (line >= window_base) && (line < window_limit);
  endfunction

  // device bias for pages with address bit 16 set, unless a flip has moved the page to host bias
  bit page_flipped[logic [PageAddrWidth-1:0]];
  // pages flipping to host bias, whose bias lookups wait for the end of the flip
  bit page_flipping[logic [PageAddrWidth-1:0]];

  function automatic logic page_device_bias(input logic [PageAddrWidth-1:0] page);
    return page[4] && !page_flipped.exists(page);
  endfunction

  function automatic logic page_held(input logic [PageAddrWidth-1:0] page);
    return page_flipping.exists(page) && page_flipping[page];
  endfunction

  function automatic data_t initial_data(input line_t line);
    data_t value;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      value[word*64+:64] = {line[31:0] ^ 32'h5a5a_0000, 32'(word) ^ 32'hc3c3_1234};
    end
    return value;
  endfunction

  // backing stores
  data_t host_memory  [line_t];
  data_t device_memory[line_t];
  function automatic data_t load_backing(input line_t line);
    if (is_devmem(line)) begin
      if (!device_memory.exists(line)) begin
        device_memory[line] = initial_data(line);
      end
      return device_memory[line];
    end
    if (!host_memory.exists(line)) begin
      host_memory[line] = initial_data(line);
    end
    return host_memory[line];
  endfunction

  function automatic void store_backing(input line_t line, input data_t value);
    if (is_devmem(line)) begin
      device_memory[line] = value;
    end else begin
      host_memory[line] = value;
    end
  endfunction

  // reference: the bank applies the queue entries of one line in queue order, so every
  // request's reply is known when it is queued
  data_t current[line_t];

  // lines whose device reads return poison, and the words the model holds poisoned
  bit poison_fill[line_t];
  logic [WordsPerLine-1:0] poison_words[line_t];

  function automatic data_t line_value(input line_t line);
    if (!current.exists(line)) begin
      current[line] = initial_data(line);
    end
    return current[line];
  endfunction

  typedef struct {
    bit busy;
    line_t line;
    data_t expected;
    status_e status;
  } outstanding_t;

  outstanding_t outstanding[Ports][1024];
  int unsigned outstanding_count[Ports];
  int unsigned next_tag[Ports];
  int unsigned issued;
  int unsigned completed;
  int unsigned atomics_sent;
  int unsigned groups_sent;

  bank_entry_t request_queue[$];

  function automatic data_t random_data();
    data_t value;
    for (int unsigned word = 0; word < DataWidth / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [ByteEnWidth-1:0] random_enables();
    logic [ByteEnWidth-1:0] enables;
    case ($urandom_range(
        0, 3
    ))
      0: enables = '1;
      1: enables = '0;
      default: begin
        for (int unsigned chunk = 0; chunk < ByteEnWidth / 32; chunk++) begin
          enables[chunk*32+:32] = $urandom;
        end
      end
    endcase
    return enables;
  endfunction

  // one atomic on a lane of a 64-bit word, written from the opcode table
  function automatic logic [63:0] apply_atomic(
      input opcode_e op, input logic size64, input logic half, input logic [63:0] word,
      input logic [63:0] operand, input logic [63:0] compare);
    logic [63:0] x;
    logic [63:0] v;
    logic [63:0] c;
    logic [63:0] result;
    logic [63:0] mask;
    int unsigned shift;
    shift = (!size64 && half) ? 32 : 0;
    mask = size64 ? '1 : 64'hffff_ffff;
    x = (word >> shift) & mask;
    v = (operand >> shift) & mask;
    c = (compare >> shift) & mask;
    case (op)
      OP_LOAD: result = x;
      OP_STORE, OP_SWAP: result = v;
      OP_ADD: result = (x + v) & mask;
      OP_AND: result = x & v;
      OP_OR: result = x | v;
      OP_XOR: result = x ^ v;
      OP_SMIN, OP_SMAX: begin
        logic less;
        less   = size64 ? ($signed(x) < $signed(v)) : ($signed(x[31:0]) < $signed(v[31:0]));
        result = ((op == OP_SMIN) == less) ? x : v;
      end
      OP_UMIN: result = (x < v) ? x : v;
      OP_UMAX: result = (x > v) ? x : v;
      OP_CAS: result = (x == c) ? v : x;
      default: result = x;
    endcase
    return (word & ~(mask << shift)) | ((result & mask) << shift);
  endfunction

  // fp32 sum, round to nearest even. Both values are exact in a double, their sum is rounded
  // once to 53 bits and then to 24, which gives the same result as one rounding for a single add.
  function automatic real power_of_two(input int exponent);
    return $bitstoreal({1'b0, 11'(exponent + 1023), 52'h0});
  endfunction

  function automatic real fp32_value(input logic [31:0] bits);
    real magnitude;
    if (bits[30:23] == 8'hff) begin
      magnitude = $bitstoreal(64'h7ff0_0000_0000_0000);
    end else if (bits[30:23] == 8'h00) begin
      magnitude = real'(bits[22:0]) * power_of_two(-149);
    end else begin
      magnitude = (1.0 + real'(bits[22:0]) / 8388608.0) * power_of_two(int'(bits[30:23]) - 127);
    end
    return bits[31] ? -magnitude : magnitude;
  endfunction

  function automatic logic [31:0] fp32_round(input real value);
    logic [63:0] bits;
    logic [52:0] full;
    int exponent;
    int shift;
    logic [52:0] kept;
    logic [52:0] rest;
    logic round_up;
    logic [31:0] result;
    bits = $realtobits(value);
    if (bits[62:52] == 11'h7ff) begin
      return (bits[51:0] != '0) ? 32'h7fc0_0000 : {bits[63], 31'h7f80_0000};
    end
    if (bits[62:0] == '0) begin
      return {bits[63], 31'h0};
    end
    full = {1'b1, bits[51:0]};
    exponent = int'(bits[62:52]) - 1023 + 127;
    // bits of the 53-bit significand that the single keeps
    shift = (exponent >= 1) ? 29 : 29 + 1 - exponent;
    if (shift > 53) begin
      return {bits[63], 31'h0};
    end
    kept = full >> shift;
    rest = full & ((53'(1) << shift) - 1);
    round_up = rest[shift-1] && (((rest & ((53'(1) << (shift - 1)) - 1)) != '0) || kept[0]);
    if (exponent >= 1) begin
      result = {1'b0, 8'(exponent), kept[22:0]} + 32'(round_up);
      if (exponent >= 255 || result[30:23] == 8'hff) begin
        result = 32'h7f80_0000;
      end
    end else begin
      result = 32'(kept) + 32'(round_up);
    end
    result[31] = bits[63];
    return result;
  endfunction

  function automatic logic [31:0] fp32_add(input logic [31:0] left, input logic [31:0] right);
    if (((left[30:23] == 8'hff) && (left[22:0] != '0))
        || ((right[30:23] == 8'hff) && (right[22:0] != '0))) begin
      return 32'h7fc0_0000;
    end
    return fp32_round(fp32_value(left) + fp32_value(right));
  endfunction

  function automatic data_t atomic_reply(input logic size64, input logic half,
                                         input int unsigned word, input logic [63:0] old);
    data_t reply;
    reply = '0;
    if (size64) begin
      reply[word*64+:64] = old;
    end else if (half) begin
      reply[word*64+32+:32] = old[63:32];
    end else begin
      reply[word*64+:32] = old[31:0];
    end
    return reply;
  endfunction

  function automatic bit tag_free(input int unsigned port);
    return (outstanding_count[port] < MaxOutstanding) && !outstanding[port][next_tag[port]].busy;
  endfunction

  function automatic int unsigned take_tag(input int unsigned port, input line_t line,
                                           input data_t expected, input status_e status);
    int unsigned tag;
    tag = next_tag[port];
    next_tag[port] = (tag + 1) % 1024;
    outstanding[port][tag] = '{busy: 1, line: line, expected: expected, status: status};
    outstanding_count[port]++;
    return tag;
  endfunction

  // a read, a write or a single atomic; false when the port has no tag free
  function automatic bit make_request(input int unsigned port, input line_t line, input opcode_e op,
                                      input bit counted);
    bank_entry_t entry;
    data_t value;
    data_t expected;
    status_e status;
    int unsigned word;
    logic size64;
    logic half;
    if (!tag_free(port)) begin
      return 0;
    end
    value = line_value(line);
    entry = '0;
    entry.line_addr = line;
    entry.port = PortIdWidth'(port);
    entry.data = random_data();
    word = $urandom_range(0, WordsPerLine - 1);
    size64 = ($urandom_range(0, 1) != 0);
    half = !size64 && ($urandom_range(0, 1) != 0);
    status = ST_OK;
    expected = '0;
    case (op)
      OP_READ: begin
        expected = value;
        if (poison_words.exists(line) && (poison_words[line] != '0)) begin
          status = ST_POISON;
        end
      end
      OP_WRITE: begin
        entry.be = random_enables();
        for (int unsigned byte_idx = 0; byte_idx < ByteEnWidth; byte_idx++) begin
          if (entry.be[byte_idx]) begin
            value[byte_idx*8+:8] = entry.data[byte_idx*8+:8];
          end
        end
      end
      OP_RSVD: status = ST_ERROR;
      OP_FADD: begin
        logic [63:0] old;
        logic [31:0] sum;
        old = value[word*64+:64];
        if (size64) begin
          status = ST_ERROR;
        end else begin
          sum = fp32_add(
              half ? old[63:32] : old[31:0],
              half ? entry.data[word*64+32+:32] : entry.data[word*64+:32]
          );
          if (half) begin
            value[word*64+32+:32] = sum;
          end else begin
            value[word*64+:32] = sum;
          end
          expected = atomic_reply(1'b0, half, word, old);
          atomics_sent++;
        end
      end
      default: begin
        logic [63:0] old;
        old = value[word*64+:64];
        // a cas matches its compare value half of the time
        if ((op == OP_CAS) && ($urandom_range(0, 1) != 0)) begin
          entry.data[(word^4)*64+:64] = old;
        end
        value[word*64+:64] = apply_atomic(op, size64, half, old, entry.data[word*64+:64],
                                          entry.data[(word^4)*64+:64]);
        expected = atomic_reply(size64, half, word, old);
        atomics_sent++;
      end
    endcase
    current[line] = value;
    entry.word_idx = WordIdxWidth'(word);
    entry.member[port].valid = 1'b1;
    entry.member[port].op = op;
    entry.member[port].size64 = size64;
    entry.member[port].half = half;
    entry.member[port].tag = ReqTagWidth'(take_tag(port, line, expected, status));
    if (counted) begin
      issued++;
    end
    request_queue.push_back(entry);
    return 1;
  endfunction

  // a group: combinable atomics from several ports to one word, applied in port order
  function automatic bit make_group(input line_t line, input bit same_op);
    bank_entry_t entry;
    data_t value;
    int unsigned word;
    logic [Ports-1:0] members;
    opcode_e lead_op;
    logic lead_size64;
    members = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      members[port] = ($urandom_range(0, 2) != 0) && tag_free(port);
    end
    if ($countones(members) < 2) begin
      return 0;
    end
    value = line_value(line);
    word = $urandom_range(0, WordsPerLine - 1);
    lead_op = opcode_e'($urandom_range(int'(OP_LOAD), int'(OP_UMAX)));
    lead_size64 = ($urandom_range(0, 1) != 0);
    entry = '0;
    entry.is_group = 1'b1;
    entry.line_addr = line;
    entry.word_idx = WordIdxWidth'(word);
    for (int unsigned port = 0; port < Ports; port++) begin
      if (members[port]) begin
        opcode_e op;
        logic size64;
        logic half;
        logic [63:0] operand;
        logic [63:0] old;
        op = same_op ? lead_op : opcode_e'($urandom_range(int'(OP_LOAD), int'(OP_UMAX)));
        size64 = same_op ? lead_size64 : ($urandom_range(0, 1) != 0);
        half = !size64 && ($urandom_range(0, 1) != 0);
        operand = {$urandom, $urandom};
        old = value[word*64+:64];
        value[word*64+:64] = apply_atomic(op, size64, half, old, operand, '0);
        if (entry.member == '0) begin
          entry.port = PortIdWidth'(port);
        end
        entry.member[port].valid = 1'b1;
        entry.member[port].op = op;
        entry.member[port].size64 = size64;
        entry.member[port].half = half;
        entry.member[port].tag =
            ReqTagWidth'(take_tag(port, line, atomic_reply(size64, half, word, old), ST_OK));
        entry.data[port*64+:64] = operand;
        issued++;
      end
    end
    current[line] = value;
    groups_sent++;
    request_queue.push_back(entry);
    return 1;
  endfunction

  // queue head
  assign router_bank_valid = (request_queue.size() != 0);
  assign router_bank_entry = (request_queue.size() != 0) ? request_queue[0] : '0;

  // response lanes
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (bank_port_rsp_valid[port] && port_bank_rsp_ready[port]) begin
          check_response(port, bank_port_rsp[port]);
        end
      end
    end
  end

  function automatic void check_response(input int unsigned port, input lane_rsp_t rsp);
    outstanding_t entry;
    int unsigned  tag;
    tag   = int'(rsp.tag);
    entry = outstanding[port][tag];
    checks++;
    if (!entry.busy) begin
      fail($sformatf("port %0d: response with tag %0d that is not outstanding", port, tag));
      return;
    end
    outstanding[port][tag].busy = 0;
    outstanding_count[port]--;
    completed++;
    if (rsp.status != entry.status) begin
      fail($sformatf(
           "port %0d tag %0d line %h: status %0d, expected %0d",
           port,
           tag,
           entry.line,
           rsp.status,
           entry.status
           ));
    end else if ((entry.status != ST_POISON) && (rsp.data != entry.expected)) begin
      fail($sformatf(
           "port %0d tag %0d line %h: reply data differs from the model", port, tag, entry.line));
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        if (rsp.data[word*64+:64] != entry.expected[word*64+:64]) begin
          $display("  word %0d: got %h expected %h", word, rsp.data[word*64+:64],
                   entry.expected[word*64+:64]);
        end
      end
    end
  endfunction

  // device memory: reads and writes with random delays
  typedef struct {
    longint unsigned due;
    logic [MshrIdWidth-1:0] index;
    line_t line;
  } mem_job_t;

  mem_job_t mem_reads [$];
  mem_job_t mem_writes[$];
  // the read channel held not ready
  bit mem_read_block;

  always @(posedge clk) begin
    if (rst_n) begin
      if (bank_mem_rd_valid && mem_bank_rd_ready) begin
        if (!is_devmem(bank_mem_rd.line_addr)) begin
          fail($sformatf("device read of host line %h", bank_mem_rd.line_addr));
        end
        mem_reads.push_back('{due: cycle + $urandom_range(1, max_delay), index: bank_mem_rd.index,
                            line: bank_mem_rd.line_addr});
      end
      if (bank_mem_wr_valid && mem_bank_wr_ready) begin
        if (!is_devmem(bank_mem_wr.line_addr)) begin
          fail($sformatf("device write of host line %h", bank_mem_wr.line_addr));
        end
        device_memory[bank_mem_wr.line_addr] = bank_mem_wr.data;
        mem_writes.push_back('{due: cycle + $urandom_range(1, max_delay),
                             index: bank_mem_wr.index, line: bank_mem_wr.line_addr});
      end
    end
  end

  always @(negedge clk) begin
    mem_bank_rd_valid <= 1'b0;
    mem_bank_wr_rsp_valid <= 1'b0;
    mem_bank_rd_ready <= !mem_read_block && ($urandom_range(0, 99) < ready_percent);
    mem_bank_wr_ready <= ($urandom_range(0, 99) < ready_percent);
    for (int job = 0; job < mem_reads.size(); job++) begin
      if (mem_reads[job].due <= cycle) begin
        mem_bank_rd_valid <= 1'b1;
        mem_bank_rd <= '{
            index: mem_reads[job].index,
            data: load_backing(mem_reads[job].line),
            poison: poison_fill.exists(mem_reads[job].line)
                || read_fault(mem_reads[job].line, FaultPoison),
            error: read_fault(mem_reads[job].line, FaultError)
        };
        mem_reads.delete(job);
        break;
      end
    end
    for (int job = 0; job < mem_writes.size(); job++) begin
      if (mem_writes[job].due <= cycle) begin
        mem_bank_wr_rsp_valid <= 1'b1;
        mem_bank_wr_rsp <= '{index: mem_writes[job].index, error: 1'b0};
        mem_writes.delete(job);
        break;
      end
    end
  end

  // bias tracker
  mem_job_t bias_jobs[$];

  always @(posedge clk) begin
    if (rst_n && bank_bias_req_valid && bias_bank_req_ready) begin
      if (bank_bias_req.bank != BankIdWidth'(TestBank)) begin
        fail("bias lookup names another bank");
      end
      bias_jobs.push_back('{due: cycle + $urandom_range(1, max_delay), index: bank_bias_req.index,
                          line: line_t'({bank_bias_req.page, 6'd0})});
    end
  end

  always @(negedge clk) begin
    bias_bank_rsp_valid <= 1'b0;
    bias_bank_req_ready <= ($urandom_range(0, 99) < ready_percent);
    for (int job = 0; job < bias_jobs.size(); job++) begin
      if ((bias_jobs[job].due <= cycle)
          && !page_held(bias_jobs[job].line[LineAddrWidth-1-:PageAddrWidth])) begin
        bias_bank_rsp_valid <= 1'b1;
        bias_bank_rsp <= '{
            index: bias_jobs[job].index,
            device_bias: page_device_bias(bias_jobs[job].line[LineAddrWidth-1-:PageAddrWidth])
        };
        bias_jobs.delete(job);
        break;
      end
    end
  end

  // host: grants, writeback acknowledgements and snoops
  typedef enum {
    HV_I,
    HV_S,
    HV_E
  } host_view_e;

  typedef struct {
    longint unsigned due;
    bit writeback;
    host_req_t req;
  } host_job_t;

  host_job_t host_jobs[$];
  bit grant_shared;
  // answers the host keeps back: RD_SHARED, and UPGRADE or RD_OWN, of a line
  bit host_hold_shared[line_t];
  bit host_hold_own[line_t];
  // the request channel held not ready
  bit host_req_block;
  // the writeback channel held not ready but for single cycles, and WB_ACKs held back
  bit host_wb_block;
  bit host_wb_pulse;
  bit host_ack_block;
  int unsigned writebacks_of[line_t];
  // the last snoop answer of each line
  bit snoop_last_has_data[line_t];
  data_t snoop_last_data[line_t];
  // WB_ACKs the host keeps back, writebacks seen and host requests made, per line
  bit host_hold_ack[line_t];
  bit wb_seen[line_t];
  int unsigned line_requests[line_t];
  // UPGRADE and RD_OWN requests of one line, counted while the watch is on
  bit own_watch_on;
  line_t own_watch_line;
  int unsigned own_watch_requests;
  bit host_stall;
  host_view_e host_view[line_t];
  bit snoop_busy[line_t];
  longint unsigned snoop_start[64];
  line_t snoop_line[64];
  snoop_op_e snoop_kind[64];
  bit snoop_id_busy[64];
  host_snp_t snoop_pending[$];
  int unsigned snoops_sent;
  int unsigned snoops_answered;
  longint unsigned snoop_longest;

  always @(posedge clk) begin
    if (rst_n && bank_host_req_valid && host_bank_req_ready) begin
      if (bank_host_req.id.bank != BankIdWidth'(TestBank)) begin
        fail("host request names another bank");
      end
      host_jobs.push_back('{due: cycle + $urandom_range(1, max_delay), writeback: 1'b0,
                            req: bank_host_req});
      // device-bias lines never cause host messages, and misses to a page flipping to host
      // bias wait for the end of the flip
      if (is_devmem(bank_host_req.line_addr)
          && (page_device_bias(bank_host_req.line_addr[LineAddrWidth-1-:PageAddrWidth])
              || page_held(bank_host_req.line_addr[LineAddrWidth-1-:PageAddrWidth]))) begin
        fail($sformatf("host request %0d for line %h of a device-bias or flipping page",
                       bank_host_req.op, bank_host_req.line_addr));
      end
      if (!line_requests.exists(bank_host_req.line_addr)) begin
        line_requests[bank_host_req.line_addr] = 0;
      end
      line_requests[bank_host_req.line_addr]++;
      if (own_watch_on && (bank_host_req.line_addr == own_watch_line)
          && (bank_host_req.op != HREQ_RD_SHARED)) begin
        own_watch_requests++;
      end
    end
    if (rst_n && bank_host_wb_valid && host_bank_wb_ready) begin
      host_req_t job;
      if (bank_host_wb.id.bank != BankIdWidth'(TestBank) || bank_host_wb.id.kind != HID_EVICT) begin
        fail("host writeback names another bank or a request id");
      end
      if (bank_host_wb.has_data) begin
        if (is_devmem(bank_host_wb.line_addr)) begin
          fail("writeback with data for a device memory line");
        end
        host_memory[bank_host_wb.line_addr] = bank_host_wb.data;
      end
      host_view[bank_host_wb.line_addr] = HV_I;
      if (!writebacks_of.exists(bank_host_wb.line_addr)) begin
        writebacks_of[bank_host_wb.line_addr] = 0;
      end
      writebacks_of[bank_host_wb.line_addr]++;
      wb_seen[bank_host_wb.line_addr] = 1;
      job = '0;
      job.id = bank_host_wb.id;
      job.line_addr = bank_host_wb.line_addr;
      host_jobs.push_back('{due: cycle + $urandom_range(1, max_delay), writeback: 1'b1, req: job});
    end
  end

  always @(negedge clk) begin
    host_bank_rsp_valid <= 1'b0;
    host_bank_ack_valid <= 1'b0;
    host_bank_req_ready <= !host_req_block && ($urandom_range(0, 99) < ready_percent);
    host_bank_wb_ready <= host_wb_pulse
        || (!host_wb_block && ($urandom_range(0, 99) < ready_percent));
    for (int job = 0; job < host_jobs.size(); job++) begin
      if (host_jobs[job].writeback && host_jobs[job].due <= cycle && !host_ack_block
          && !(host_hold_ack.exists(host_jobs[job].req.line_addr)
               && host_hold_ack[host_jobs[job].req.line_addr])) begin
        host_bank_ack_valid <= 1'b1;
        host_bank_ack_entry <= EvictIdWidth'(host_jobs[job].req.id.index);
        host_jobs.delete(job);
        break;
      end
    end
    for (int job = 0; job < host_jobs.size(); job++) begin
      host_req_t req;
      host_rsp_t rsp;
      line_t line;
      req  = host_jobs[job].req;
      line = req.line_addr;
      if (!host_jobs[job].writeback && (host_jobs[job].due <= cycle) && !host_stall
          && !(snoop_busy.exists(line) && snoop_busy[line]) && !host_held(req)) begin
        rsp = '0;
        rsp.id = req.id;
        begin
          case (req.op)
            HREQ_RD_SHARED: begin
              rsp.op = (grant_shared || ($urandom_range(0, 1) != 0)) ? HRSP_GRANT_S : HRSP_GRANT_E;
            end
            default: rsp.op = ($urandom_range(0, 1) != 0) ? HRSP_GRANT_E : HRSP_GRANT_M;
          endcase
          if (is_devmem(line)) begin
            rsp.has_data = ($urandom_range(0, 1) != 0);
          end else if (req.op == HREQ_UPGRADE) begin
            rsp.has_data = !(host_view.exists(line) && host_view[line] == HV_S) ||
                ($urandom_range(0, 1) != 0);
          end else begin
            rsp.has_data = 1'b1;
          end
          rsp.data = load_backing(line);
          rsp.poison = poison_fill.exists(line);
          host_view[line] = (rsp.op == HRSP_GRANT_S) ? HV_S : HV_E;
        end
        host_bank_rsp_valid <= 1'b1;
        host_bank_rsp <= rsp;
        host_jobs.delete(job);
        break;
      end
    end
  end

  function automatic bit host_held(input host_req_t req);
    if (req.op == HREQ_RD_SHARED) begin
      return host_hold_shared.exists(req.line_addr) && host_hold_shared[req.line_addr];
    end
    return host_hold_own.exists(req.line_addr) && host_hold_own[req.line_addr];
  endfunction

  // snoop injection on host-coherent lines that have no grant waiting
  bit snoops_enabled;

  always @(negedge clk) begin
    if (rst_n && snoops_enabled && bank_ctrl_sweep_done && (snoop_pending.size() == 0)
        && ($urandom_range(
            0, 999
        ) < snoop_percent)) begin
      line_t line;
      int id;
      bit grant_queued;
      line = pool[$urandom_range(0, pool.size()-1)];
      id   = -1;
      for (int candidate = 0; candidate < 64; candidate++) begin
        if (!snoop_id_busy[candidate]) begin
          id = candidate;
          break;
        end
      end
      grant_queued = 0;
      foreach (host_jobs[job]) begin
        if (host_jobs[job].req.line_addr == line) begin
          grant_queued = 1;
        end
      end
      if (!(is_devmem(
              line
          ) && page_device_bias(
              line[LineAddrWidth-1-:PageAddrWidth]
          )) && !(snoop_busy.exists(
              line
          ) && snoop_busy[line]) && (id >= 0) && !grant_queued) begin
        host_snp_t snoop;
        snoop.op = ($urandom_range(0, 1) != 0) ? SNP_INV : SNP_SHARED;
        snoop.id = SnoopIdWidth'(id);
        snoop.line_addr = line;
        snoop_busy[line] = 1;
        snoop_id_busy[id] = 1;
        snoop_line[id] = line;
        snoop_kind[id] = snoop.op;
        snoop_pending.push_back(snoop);
      end
    end
    host_bank_snp_valid <= (snoop_pending.size() != 0);
    if (snoop_pending.size() != 0) begin
      host_bank_snp <= snoop_pending[0];
    end
    host_bank_snp_rsp_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && host_bank_snp_valid && bank_host_snp_ready) begin
      snoop_start[host_bank_snp.id] = cycle;
      void'(snoop_pending.pop_front());
      snoops_sent++;
    end
    if (rst_n && bank_host_snp_rsp_valid && host_bank_snp_rsp_ready) begin
      int unsigned id;
      line_t line;
      id = int'(bank_host_snp_rsp.id);
      checks++;
      if (!snoop_id_busy[id]) begin
        fail($sformatf("snoop response with id %0d that is not outstanding", id));
      end else begin
        line = snoop_line[id];
        if (cycle - snoop_start[id] > snoop_longest) begin
          snoop_longest = cycle - snoop_start[id];
        end
        if (cycle - snoop_start[id] > SnoopBound) begin
          fail($sformatf("snoop %0d answered after %0d cycles", id, cycle - snoop_start[id]));
        end
        if ((snoop_kind[id] == SNP_INV) && (bank_host_snp_rsp.op != SRSP_I)) begin
          fail($sformatf("SNP_INV of line %h answered RSP_S", line));
        end
        if (bank_host_snp_rsp.has_data) begin
          store_backing(line, bank_host_snp_rsp.data);
        end
        snoop_last_has_data[line] = bank_host_snp_rsp.has_data;
        snoop_last_data[line] = bank_host_snp_rsp.data;
        host_view[line]   = (bank_host_snp_rsp.op == SRSP_S) ? HV_S : HV_I;
        snoop_busy[line]  = 0;
        snoop_id_busy[id] = 0;
        snoops_answered++;
      end
    end
  end

  // a held port keeps its ready low
  logic [Ports-1:0] port_hold;

  always @(negedge clk) begin
    for (int unsigned port = 0; port < Ports; port++) begin
      port_bank_rsp_ready[port] <= !port_hold[port] && ($urandom_range(0, 99) < ready_percent);
    end
  end

  // pop the queue head
  always @(posedge clk) begin
    if (rst_n && bank_router_pop) begin
      if (request_queue.size() == 0) begin
        fail("pop of an empty queue");
      end else begin
        void'(request_queue.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // watchdog: requests waiting with no response for too long end the test
  int unsigned watch_completed;
  longint unsigned watch_cycle;

  always @(posedge clk) begin
    if ((completed != watch_completed) || ((outstanding_total() == 0)
        && (request_queue.size() == 0))) begin
      watch_completed <= completed;
      watch_cycle <= cycle;
    end else if (cycle - watch_cycle > StallLimit) begin
      fail($sformatf(
           "no response for %0d cycles, %0d requests outstanding, %0d queued",
           StallLimit,
           outstanding_total(),
           request_queue.size()
           ));
      dump_outstanding();
      $display("TEST FAILED");
      $fatal(1, "hang");
    end
  end

  function automatic void dump_outstanding();
    for (int unsigned slot = 0; slot < Cfg.num_mshrs; slot++) begin
      if (dut.u_mshr.valid[slot]) begin
        $display("  mshr %0d: state %0d line %h class %0d own %0d upgrade %0d copy %0d granted %0d",
                 slot, dut.u_mshr.entry_q[slot].state, dut.u_mshr.entry_q[slot].line_addr,
                 dut.u_mshr.entry_q[slot].line_class, dut.u_mshr.entry_q[slot].own,
                 dut.u_mshr.entry_q[slot].upgrade, dut.u_mshr.entry_q[slot].copy,
                 dut.u_mshr.entry_q[slot].granted);
        $display("    fill issued %0d done %0d busy %0d snoop %0d ahead %0d list %0d",
                 dut.u_mshr.entry_q[slot].fill_issued, dut.u_mshr.entry_q[slot].fill_done,
                 dut.u_mshr.entry_q[slot].replay_busy, dut.u_mshr.entry_q[slot].snoop_valid,
                 dut.u_mshr.entry_q[slot].snoop_ahead, dut.u_mshr.list_count[slot]);
      end
    end
    $display("  window count %0d issued %0d hold %0d", dut.window_count_q, dut.window_issued_q,
             dut.window_hold_q);
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned tag = 0; tag < 1024; tag++) begin
        if (outstanding[port][tag].busy) begin
          $display("  outstanding port %0d tag %0d line %h", port, tag,
                   outstanding[port][tag].line);
        end
      end
    end
  endfunction

  // traffic
  task automatic random_traffic(input int unsigned count);
    int unsigned made;
    made = 0;
    while (made < count) begin
      @(negedge clk);
      if (request_queue.size() < 8) begin
        int unsigned bursts;
        bursts = ($urandom_range(0, 99) < burst_percent) ? 3 : 1;
        for (int unsigned burst = 0; burst < bursts && made < count; burst++) begin
          line_t line;
          int unsigned port;
          int unsigned pick;
          opcode_e op;
          line = pool[$urandom_range(0, pool.size()-1)];
          port = $urandom_range(0, Ports - 1);
          pick = $urandom_range(0, 99);
          if (pick < group_percent) begin
            if (make_group(line, ($urandom_range(0, 3) != 0))) begin
              made++;
            end
            continue;
          end
          if (pick < group_percent + atomic_percent) begin
            op = opcode_e'($urandom_range(int'(OP_LOAD), int'(OP_CAS)));
            if ($urandom_range(0, 99) < fadd_percent) begin
              op = OP_FADD;
            end
          end else if (pick < group_percent + atomic_percent + write_percent) begin
            op = OP_WRITE;
          end else begin
            op = OP_READ;
          end
          if (make_request(port, line, op, 1)) begin
            made++;
          end
        end
      end
    end
  endtask

  // hot word: full groups to one word, measured from the first issue to the last response. The
  // family knob picks the opcodes: 0 ADD, 1 AND, OR and XOR, 2 SMIN and SMAX, 3 UMIN and UMAX,
  // 4 any combinable opcode.
  int unsigned hot_family;

  function automatic opcode_e hot_op();
    case (hot_family)
      1: return opcode_e'(int'(OP_AND) + $urandom_range(0, 2));
      2: return $urandom_range(0, 1) ? OP_SMIN : OP_SMAX;
      3: return $urandom_range(0, 1) ? OP_UMIN : OP_UMAX;
      4: return opcode_e'($urandom_range(int'(OP_LOAD), int'(OP_UMAX)));
      default: return OP_ADD;
    endcase
  endfunction

  task automatic hot_word(input int unsigned count);
    line_t line;
    int unsigned made;
    int unsigned start_completed;
    longint unsigned start_cycle;
    line = pool[0];
    made = 0;
    start_completed = completed;
    start_cycle = cycle;
    while (made < count) begin
      @(negedge clk);
      while ((request_queue.size() < 8) && (made < count)) begin
        bank_entry_t entry;
        data_t value;
        logic [63:0] old;
        value = line_value(line);
        entry = '0;
        entry.is_group = 1'b1;
        entry.line_addr = line;
        entry.word_idx = '0;
        for (int unsigned port = 0; port < Ports; port++) begin
          logic [63:0] operand;
          opcode_e op;
          while (!tag_free(
              port
          )) begin
            @(negedge clk);
          end
          op = hot_op();
          operand = (hot_family == 0) ? 64'(port + 1) : {$urandom, $urandom};
          old = value[63:0];
          value[63:0] = apply_atomic(op, 1'b1, 1'b0, old, operand, '0);
          entry.member[port].valid = 1'b1;
          entry.member[port].op = op;
          entry.member[port].size64 = 1'b1;
          entry.member[port].tag =
              ReqTagWidth'(take_tag(port, line, atomic_reply(1'b1, 1'b0, 0, old), ST_OK));
          entry.data[port*64+:64] = operand;
          issued++;
        end
        current[line] = value;
        groups_sent++;
        request_queue.push_back(entry);
        made++;
      end
    end
    drain("hot word");
    $display("RESULT hot word, family %0d, %0d ports: %0d completions in %0d cycles, %0.2f per cycle",
             hot_family, Ports, completed - start_completed, cycle - start_cycle,
             real'(completed - start_completed) / real'(cycle - start_cycle));
    if (hot_min_rate > 0.0) begin
      checks++;
      if (real'(completed - start_completed) / real'(cycle - start_cycle) < hot_min_rate) begin
        fail($sformatf("hot word below %0.2f completions per cycle", hot_min_rate));
      end
    end
  endtask

  // fp32 adds on word 0 of one line beside groups of two segments on word 1 of that line and of
  // a line in another set, with single atomics, reads and partial writes between them, one queue
  // entry per cycle. Every group and single is checked against the model's queue order.
  int unsigned fadd_groups;
  int unsigned fadd_groups_sent;

  function automatic logic [63:0] small_operand();
    return ($urandom_range(0, 2) == 0) ? 64'($urandom_range(0, 3)) : {$urandom, $urandom};
  endfunction

  function automatic bit word_single(input int unsigned port, input line_t line,
                                     input int unsigned word, input opcode_e op,
                                     input logic size64, input logic half);
    bank_entry_t entry;
    data_t value;
    data_t expected;
    logic [63:0] old;
    logic [63:0] operand;
    if (!tag_free(port)) begin
      return 0;
    end
    value = line_value(line);
    old = value[word*64+:64];
    operand = small_operand();
    entry = '0;
    entry.line_addr = line;
    entry.port = PortIdWidth'(port);
    entry.word_idx = WordIdxWidth'(word);
    entry.data[word*64+:64] = operand;
    if (op == OP_FADD) begin
      logic [31:0] sum;
      sum = fp32_add(half ? old[63:32] : old[31:0], half ? operand[63:32] : operand[31:0]);
      if (half) begin
        value[word*64+32+:32] = sum;
      end else begin
        value[word*64+:32] = sum;
      end
    end else begin
      value[word*64+:64] = apply_atomic(op, size64, half, old, operand, '0);
    end
    expected = atomic_reply(size64, half, word, old);
    entry.member[port].valid = 1'b1;
    entry.member[port].op = op;
    entry.member[port].size64 = size64;
    entry.member[port].half = half;
    entry.member[port].tag = ReqTagWidth'(take_tag(port, line, expected, ST_OK));
    current[line] = value;
    atomics_sent++;
    issued++;
    request_queue.push_back(entry);
    return 1;
  endfunction

  // members before the boundary and after it never share a segment: 32-bit adds then a 64-bit
  // add, adds then Boolean maps, or Boolean maps then a 64-bit add
  function automatic bit two_segment_group(input line_t line, input int unsigned word);
    bank_entry_t entry;
    data_t value;
    logic [Ports-1:0] members;
    int unsigned count;
    int unsigned boundary;
    int unsigned index;
    int unsigned mode;
    logic add_size64;
    members = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      members[port] = ($urandom_range(0, 3) != 0) && tag_free(port);
    end
    count = $countones(members);
    if (count < 2) begin
      return 0;
    end
    boundary = $urandom_range(1, count - 1);
    mode = $urandom_range(0, 2);
    add_size64 = ($urandom_range(0, 1) != 0);
    value = line_value(line);
    entry = '0;
    entry.is_group = 1'b1;
    entry.line_addr = line;
    entry.word_idx = WordIdxWidth'(word);
    index = 0;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (members[port]) begin
        opcode_e op;
        logic size64;
        logic half;
        logic [63:0] operand;
        logic [63:0] old;
        bit first;
        first = (index < boundary);
        case (mode)
          0: begin
            op = OP_ADD;
            size64 = !first;
          end
          1: begin
            op = first ? OP_ADD : opcode_e'(int'(OP_AND) + $urandom_range(0, 2));
            size64 = first ? add_size64 : ($urandom_range(0, 1) != 0);
          end
          default: begin
            op = first ? opcode_e'(int'(OP_AND) + $urandom_range(0, 2)) : OP_ADD;
            size64 = first ? ($urandom_range(0, 1) != 0) : 1'b1;
          end
        endcase
        half = !size64 && ($urandom_range(0, 1) != 0);
        operand = small_operand();
        old = value[word*64+:64];
        value[word*64+:64] = apply_atomic(op, size64, half, old, operand, '0);
        if (entry.member == '0) begin
          entry.port = PortIdWidth'(port);
        end
        entry.member[port].valid = 1'b1;
        entry.member[port].op = op;
        entry.member[port].size64 = size64;
        entry.member[port].half = half;
        entry.member[port].tag =
            ReqTagWidth'(take_tag(port, line, atomic_reply(size64, half, word, old), ST_OK));
        entry.data[port*64+:64] = operand;
        issued++;
        index++;
      end
    end
    current[line] = value;
    groups_sent++;
    request_queue.push_back(entry);
    return 1;
  endfunction

  task automatic fadd_beside_groups(input int unsigned count);
    line_t lines[2];
    int unsigned made;
    lines[0] = pool[0];
    lines[1] = pool[num_tags];
    if (num_sets < 2) begin
      fail("the fp32 and group test needs two sets");
      return;
    end
    foreach (lines[which]) begin
      void'(make_request(0, lines[which], OP_READ, 1));
    end
    drain("fp32 and group warm up");
    made = 0;
    while (made < count) begin
      @(negedge clk);
      while ((request_queue.size() < 8) && (made < count)) begin
        line_t line;
        int unsigned port;
        int unsigned pick;
        bit sent;
        line = lines[($urandom_range(0, 3) == 0) ? 1 : 0];
        port = $urandom_range(0, Ports - 1);
        pick = $urandom_range(0, 99);
        if (pick < 35) begin
          sent = word_single(port, line, 0, OP_FADD, 1'b0, ($urandom_range(0, 1) != 0));
        end else if (pick < 75) begin
          sent = two_segment_group(line, 1);
        end else if (pick < 90) begin
          logic size64;
          size64 = ($urandom_range(0, 1) != 0);
          sent = word_single(port, line, 1, ($urandom_range(0, 3) == 0) ? OP_SWAP : OP_ADD, size64,
                             !size64 && ($urandom_range(0, 1) != 0));
        end else begin
          sent = make_request(port, line, ($urandom_range(0, 1) != 0) ? OP_READ : OP_WRITE, 1);
        end
        if (sent) begin
          made++;
          fadd_groups_sent++;
        end else begin
          break;
        end
      end
    end
    drain("fp32 beside groups");
  endtask

  // directed groups: every member spelled out, the model segments the group by the
  // specification's keys and applies it one member at a time
  typedef struct {
    opcode_e op;
    logic size64;
    logic half;
    logic [63:0] operand;
  } member_spec_t;

  typedef enum {
    KEY_NONE,
    KEY_ADD,
    KEY_BOOL,
    KEY_SCLAMP,
    KEY_UCLAMP
  } key_family_e;

  int unsigned group_cases_sent;

  function automatic member_spec_t spec(input opcode_e op, input logic size64, input logic half,
                                        input logic [63:0] operand);
    return '{op: op, size64: size64, half: half, operand: operand};
  endfunction

  function automatic key_family_e member_key_of(input member_spec_t member);
    case (member.op)
      OP_ADD: return KEY_ADD;
      OP_AND, OP_OR, OP_XOR: return KEY_BOOL;
      OP_SMIN, OP_SMAX: return KEY_SCLAMP;
      OP_UMIN, OP_UMAX: return KEY_UCLAMP;
      default: return KEY_NONE;
    endcase
  endfunction

  // segment number of every member, in port order
  function automatic void segment_members(input member_spec_t members[$], output int segment[$]);
    key_family_e seg_family;
    logic seg_size64;
    bit seg_narrow;
    int current_segment;
    segment = {};
    current_segment = 0;
    seg_family = KEY_NONE;
    seg_size64 = 1'b0;
    seg_narrow = 0;
    foreach (members[index]) begin
      key_family_e family;
      bit narrow;
      bit fits;
      family = member_key_of(members[index]);
      narrow = (members[index].op inside {OP_STORE, OP_SWAP}) && !members[index].size64;
      if (family != KEY_NONE) begin
        if (seg_family == KEY_NONE) begin
          fits = !(seg_narrow && (family != KEY_BOOL) && members[index].size64);
        end else begin
          fits = (family == seg_family)
              && ((family == KEY_BOOL) || (members[index].size64 == seg_size64));
        end
      end else if (narrow) begin
        fits = (seg_family == KEY_NONE) || (seg_family == KEY_BOOL) || !seg_size64;
      end else begin
        fits = 1;
      end
      if ((index != 0) && !fits) begin
        current_segment++;
        seg_family = KEY_NONE;
        seg_size64 = 1'b0;
        seg_narrow = 0;
      end
      if ((family != KEY_NONE) && (seg_family == KEY_NONE)) begin
        seg_family = family;
        seg_size64 = members[index].size64;
      end
      seg_narrow = seg_narrow || narrow;
      segment.push_back(current_segment);
    end
  endfunction

  // a segment is constant when the extremes of every lane order give one result
  function automatic bit segment_constant(input member_spec_t members[$], input int segment[$],
                                          input int which);
    logic [63:0] probes[6];
    logic [63:0] results[6];
    probes = '{64'h0, '1, 64'h8000_0000_0000_0000, 64'h7fff_ffff_ffff_ffff,
               64'h8000_0000_8000_0000, 64'h7fff_ffff_7fff_ffff};
    foreach (probes[probe]) begin
      results[probe] = probes[probe];
      foreach (members[index]) begin
        if (segment[index] == which) begin
          results[probe] = apply_atomic(members[index].op, members[index].size64,
                                        members[index].half, results[probe],
                                        members[index].operand, '0);
        end
      end
    end
    foreach (results[probe]) begin
      if (results[probe] != results[0]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // one group on an idle bank; members are given ports 0, 1, ... in order
  task automatic send_group(input line_t line, input int unsigned word,
                            input member_spec_t members[$], inout logic [63:0] value,
                            inout bit poisoned);
    bank_entry_t entry;
    int segment[$];
    logic [63:0] old;
    bit start_poisoned;
    if (members.size() > Ports) begin
      fail($sformatf("directed group of %0d members on %0d ports", members.size(), Ports));
      return;
    end
    segment_members(members, segment);
    start_poisoned = poisoned;
    entry = '0;
    entry.is_group = 1'b1;
    entry.line_addr = line;
    entry.word_idx = WordIdxWidth'(word);
    entry.port = '0;
    foreach (members[port]) begin
      old = value;
      if (!poisoned) begin
        value = apply_atomic(members[port].op, members[port].size64, members[port].half, value,
                             members[port].operand, '0);
      end
      entry.member[port].valid = 1'b1;
      entry.member[port].op = members[port].op;
      entry.member[port].size64 = members[port].size64;
      entry.member[port].half = members[port].half;
      entry.member[port].tag = ReqTagWidth'(take_tag(
          port,
          line,
          atomic_reply(members[port].size64, members[port].half, word, old),
          start_poisoned ? ST_POISON : ST_OK
      ));
      entry.data[port*64+:64] = members[port].operand;
      issued++;
    end

    // a poisoned word changes from the last constant segment on
    if (start_poisoned) begin
      for (int which = 0; which <= segment[segment.size()-1]; which++) begin
        if (poisoned && segment_constant(members, segment, which)) begin
          poisoned = 0;
        end
        if (!poisoned) begin
          foreach (members[port]) begin
            if (segment[port] == which) begin
              value = apply_atomic(members[port].op, members[port].size64, members[port].half,
                                   value, members[port].operand, '0);
            end
          end
        end
      end
    end

    groups_sent++;
    group_cases_sent++;
    request_queue.push_back(entry);
    drain("directed group");
  endtask

  task automatic group_on_line(input line_t line, input member_spec_t members[$]);
    data_t line_data;
    logic [63:0] value;
    bit poisoned;
    line_data = line_value(line);
    value = line_data[64+:64];
    poisoned = 0;
    send_group(line, 1, members, value, poisoned);
    line_data[64+:64] = value;
    current[line] = line_data;
  endtask

  task automatic group_cases();
    line_t line;
    line_t poison_line;
    data_t poison_data;
    member_spec_t members[$];
    logic [63:0] value;
    bit poisoned;
    opcode_e families[4];
    line = pool[0];
    void'(make_request(0, line, OP_READ, 1));
    drain("group warm up");

    // two and three segments
    group_on_line(line, '{spec(OP_ADD, 1, 0, 64'h1), spec(OP_AND, 1, 0, 64'hff00_ff00_ff00_ff0f)});
    group_on_line(line, '{spec(OP_ADD, 1, 0, 64'hffff_ffff_ffff_fff0),
                          spec(OP_SMAX, 1, 0, 64'h5), spec(OP_XOR, 0, 1, 64'h1234_5678_0000_0000)});

    // a segment per member, as many as there are ports
    families = '{OP_ADD, OP_OR, OP_SMIN, OP_UMAX};
    members = {};
    for (int unsigned port = 0; port < Ports; port++) begin
      members.push_back(spec(families[port%4], (port / 4) % 2 == 0, 0,
                             {$urandom, $urandom}));
    end
    group_on_line(line, members);

    // every boundary position in a full group
    for (int unsigned boundary = 1; boundary < Ports; boundary++) begin
      members = {};
      for (int unsigned port = 0; port < Ports; port++) begin
        members.push_back(port < boundary ? spec(OP_ADD, 1, 0, 64'(port + 1))
                                          : spec(OP_XOR, 1, 0, {$urandom, $urandom}));
      end
      group_on_line(line, members);
    end

    // a 32-bit swap between 64-bit adds splits them, beside 32-bit adds it does not
    group_on_line(line, '{spec(OP_ADD, 1, 0, 64'h1), spec(OP_SWAP, 0, 0, 64'hffff_ffff),
                          spec(OP_ADD, 1, 0, 64'h1)});
    group_on_line(line, '{spec(OP_SWAP, 0, 1, 64'h5555_5555_0000_0000),
                          spec(OP_ADD, 1, 0, 64'h8000_0000)});
    group_on_line(line, '{spec(OP_ADD, 0, 0, 64'h7), spec(OP_SWAP, 0, 0, 64'hffff_fff0),
                          spec(OP_ADD, 0, 0, 64'h20)});

    // crossed clamp bounds make a constant that clears poison; the replies stay POISON
    poison_line = make_line(9, DevTagBase + 'h101);
    poison_fill[poison_line] = 1;
    poison_data = initial_data(poison_line);
    value = poison_data[64+:64];
    poisoned = 1;
    send_group(poison_line, 1, '{spec(OP_ADD, 1, 0, 64'h3), spec(OP_SMAX, 1, 0, 64'h5),
                                 spec(OP_SMIN, 1, 0, 64'h3)}, value, poisoned);
    if (poisoned) begin
      fail("the model keeps the word poisoned after a constant clamp");
    end
    send_group(poison_line, 1, '{spec(OP_LOAD, 1, 0, 64'h0), spec(OP_ADD, 1, 0, 64'h10)}, value,
               poisoned);
    value = poison_data[128+:64];
    poisoned = 1;
    send_group(poison_line, 2, '{spec(OP_SMAX, 1, 0, 64'h9), spec(OP_SMIN, 1, 0, 64'h9)}, value,
               poisoned);
    send_group(poison_line, 2, '{spec(OP_LOAD, 1, 0, 64'h0)}, value, poisoned);

    // without a constant the word stays poisoned
    value = poison_data[192+:64];
    poisoned = 1;
    send_group(poison_line, 3, '{spec(OP_ADD, 1, 0, 64'h1), spec(OP_AND, 1, 0, 64'hff),
                                 spec(OP_UMIN, 1, 0, 64'h1000)}, value, poisoned);
    send_group(poison_line, 3, '{spec(OP_LOAD, 1, 0, 64'h0), spec(OP_OR, 0, 1, '1)}, value,
               poisoned);
  endtask

  // corner cases reached, read from the design's decision signals; a test that names a case
  // with +require=<name> fails when the case never happened
  int unsigned event_count[string];

  // mshrs past their first fill pass, as seen at s2
  bit mshr_filled[Cfg.num_mshrs];

  // reads merged into each mshr per port since its allocation
  int unsigned merged_reads[Cfg.num_mshrs][Ports];

  // an acquisition taken and not yet holding its own mshr or one it marked
  bit acquire_waiting;
  line_t acquire_wait_line;
  longint unsigned acquire_wait_start;

  function automatic void count_event(input string name, input bit happened);
    if (!event_count.exists(name)) begin
      event_count[name] = 0;
    end
    if (happened) begin
      event_count[name]++;
    end
  endfunction

  // fp32 adds issued in the last four cycles
  logic [3:0] fadd_issue_history;

  always @(posedge clk) begin
    if (!rst_n) begin
      fadd_issue_history <= '0;
    end else begin
      fadd_issue_history <= {fadd_issue_history[2:0], dut.u_issue.fadd_issue_s0};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      count_event("miss_bypass",
                  dut.op_s1_q.valid && (dut.op_s1_q.kind == 0) && dut.u_mshr.alloc_bypass_s1);
      count_event("victim_bypass",
                  dut.op_s1_q.valid && (dut.op_s1_q.kind == 0) && dut.u_evict.bypass_hit_s1);
      count_event("merged", dut.do_park_s2 && !dut.do_alloc_s2);
      count_event("cancel", dut.cancel_s2);
      count_event("read_after_evict", dut.do_evict_wait_s2);
      count_event("upgrade", dut.do_upgrade_s2);
      count_event("rearm", dut.do_rearm_s2);
      count_event("dirty_victim", dut.do_evict_alloc_s2);
      count_event("snoop_state", dut.do_snoop_answer_s2 && !dut.do_snoop_from_evict_s2);
      count_event("snoop_evict", dut.do_snoop_from_evict_s2);
      count_event("snoop_park", dut.do_snoop_park_s2);
      count_event("snoop_defer", dut.do_snoop_defer_s2);
      count_event("segment_hold", dut.segment_hold);
      count_event("group_behind_fadd",
                  dut.u_issue.take_request && dut.u_issue.request_entry.is_group
                  && (dut.u_issue.segment_count_s0 > 1) && (fadd_issue_history != '0));
      count_event("acquire_fetch", dut.walk_alloc_s2);
      count_event("walk_writeback", dut.walk_evict_s2 || dut.walk_flush_s2);
      count_event("flush_hold", dut.do_hold_s2);
      count_event("store_replay", dut.u_mshr.store_replay_s2);
      count_event("store_fill", dut.u_mshr.store_fill_s2);
      count_event("second_read", dut.do_merge_s2 && !dut.do_alloc_s2
                  && ((dut.mshr_read_ports[dut.mshr_match_index_s2_q] & dut.op_s2_q.ports) != '0));
      if (dut.do_merge_s2) begin
        int unsigned index;
        index = dut.do_alloc_s2 ? int'(dut.mshr_alloc_index_s2) : int'(dut.mshr_match_index_s2_q);
        for (int unsigned port = 0; port < Ports; port++) begin
          if (dut.op_s2_q.ports[port]) begin
            merged_reads[index][port] = dut.do_alloc_s2 ? 1 : merged_reads[index][port] + 1;
            count_event("third_read", merged_reads[index][port] == 3);
            count_event("sixth_read", merged_reads[index][port] == 6);
          end
        end
      end
      count_event("closed_cancel", dut.cancel_s2 && dut.mshr_live_s2
                  && dut.mshr_closed[dut.mshr_match_index_s2_q]);
      count_event("drain_urgent", dut.u_reply.drain_urgent != '0);
      count_event("chain_held", dut.u_reply.port_held_q[0] && dut.chain_reply_valid[0]);
      count_event("shared_fill_chain", dut.do_fill_upgrade_s2);
      count_event("acquire_block", dut.cancel_s2 && dut.u_lookup.acquire_match_s2_q);
      count_event("replay_upgrade", dut.do_rearm_s2 && dut.hit_s2 && (dut.hit_state_s2 == LS_S));
      if (dut.do_park_s2 && !dut.do_alloc_s2 && mshr_filled[dut.mshr_match_index_s2_q]) begin
        fail($sformatf(
             "a request to %h parked behind an mshr past its first fill pass",
             dut.op_s2_q.entry.line_addr
             ));
      end
      if (dut.do_alloc_s2) begin
        mshr_filled[dut.mshr_alloc_index_s2] = 0;
      end
      count_event("acquire_overtaken",
                  acquire_waiting && dut.do_alloc_s2 && !dut.walk_alloc_s2
                  && (dut.op_s2_q.entry.line_addr == acquire_wait_line));
      if (acquire_waiting && dut.do_alloc_s2 && !dut.walk_alloc_s2
          && (dut.op_s2_q.entry.line_addr == acquire_wait_line)
          && (cycle > acquire_wait_start + 1)) begin
        fail($sformatf(
             "a request took an mshr for %h while its acquisition waited", acquire_wait_line));
      end
      count_event("acquire_mark", dut.walk_mark_s2);
      count_event("hold_mark", dut.walk_mark_s2 && dut.u_mshr.entry_q[dut.mshr_match_index_s2_q].hold);
      count_event("hold_acquire_wait", dut.u_walker.walk_acquire_s2 && dut.mshr_live_s2
                  && !dut.walk_mark_s2 && dut.u_mshr.entry_q[dut.mshr_match_index_s2_q].hold
                  && (dut.u_mshr.entry_q[dut.mshr_match_index_s2_q].state == MshrEvictWait));
      count_event("mark_order_kill", dut.cancel_s2 && dut.mshr_live_s2
                  && dut.mshr_mark_shared[dut.mshr_match_index_s2_q] && dut.op_s1_q.valid
                  && dut.op_s1_q.from_queue
                  && (dut.op_s1_q.entry.line_addr == dut.op_s2_q.entry.line_addr));
      count_event("mark_shared_hit", dut.do_hit_s2 && dut.mshr_live_s2
                  && dut.mshr_acquire[dut.mshr_match_index_s2_q]);
      if (dut.walk_alloc_s2 || dut.walk_mark_s2
          || (bank_bias_op_done_valid && bank_bias_op_done_acquire)) begin
        acquire_waiting = 0;
      end
      if (bias_bank_op_valid && bank_bias_op_ready && (bias_bank_op.op == LOP_ACQUIRE)) begin
        acquire_waiting = 1;
        acquire_wait_line = bias_bank_op.line_addr;
        acquire_wait_start = cycle;
      end
      if (dut.do_fill_s2) begin
        mshr_filled[dut.op_s2_q.mshr] = 1;
      end
    end
  end

  function automatic void report_events();
    string line;
    string required;
    line = "";
    foreach (event_count[name]) begin
      line = {line, $sformatf(" %s=%0d", name, event_count[name])};
    end
    $display("RESULT events:%s", line);
    for (int index = 0; index < 8; index++) begin
      string key;
      key = $sformatf("require%0d=%%s", index);
      if ($value$plusargs(key, required)) begin
        checks++;
        if (!event_count.exists(required) || (event_count[required] == 0)) begin
          fail($sformatf("case %s was never reached", required));
        end
      end
    end
  endfunction

  // maintenance: every line of the model must sit in its backing store afterwards
  function automatic void check_backing(input string phase);
    foreach (current[line]) begin
      checks++;
      if (load_backing(line) != current[line]) begin
        fail($sformatf("%s: backing store of line %h differs from the model", phase, line));
      end
    end
  endfunction

  task automatic range_walk(input bit invalidate);
    longint unsigned start;
    ctrl_bank_range.start_line = '0;
    ctrl_bank_range.end_line = '1;
    ctrl_bank_range.invalidate = invalidate;
    ctrl_bank_range_valid = 1'b1;
    operations_open++;
    while (!bank_ctrl_range_ready) @(negedge clk);
    @(negedge clk);
    ctrl_bank_range_valid = 1'b0;
    start = cycle;
    while (!range_done_seen) begin
      @(negedge clk);
      if (cycle - start > StallLimit) begin
        fail("range operation did not complete");
        return;
      end
    end
    range_done_seen = 0;
    // the last writebacks are acknowledged before done, so the stores are current
    check_backing(invalidate ? "range invalidate" : "range flush");
  endtask

  // a range flush of the whole bank under random traffic, so that requests hit lines whose
  // writebacks are still in the eviction buffer; the stores are checked by the final read back
  task automatic flush_under_traffic();
    longint unsigned start;
    ctrl_bank_range.start_line = '0;
    ctrl_bank_range.end_line = '1;
    ctrl_bank_range.invalidate = 1'b0;
    ctrl_bank_range_valid = 1'b1;
    operations_open++;
    while (!bank_ctrl_range_ready) @(negedge clk);
    @(negedge clk);
    ctrl_bank_range_valid = 1'b0;
    start = cycle;
    fork
      random_traffic(num_requests / 4);
      while (!range_done_seen) begin
        @(negedge clk);
        if (cycle - start > StallLimit) begin
          fail("range flush under traffic did not complete");
          break;
        end
      end
    join
    range_done_seen = 0;
    drain("traffic during flush");
  endtask

  // device-to-host invalidate of every device-bias line in the pool
  task automatic line_invalidates();
    foreach (pool[index]) begin
      line_t line;
      longint unsigned start;
      line = pool[index];
      if (!(is_devmem(line) && page_device_bias(line[LineAddrWidth-1-:PageAddrWidth]))) begin
        continue;
      end
      // the line is brought in first, dirty or clean by turns, so that the invalidate meets a
      // present line in DD or DC and a line left valid is read back stale
      while (!make_request(0, line, (index % 2 == 0) ? OP_WRITE : OP_READ, 0)) begin
        @(negedge clk);
      end
      drain("line before invalidate");
      bias_bank_op = '{op: LOP_INVALIDATE, line_addr: line};
      bias_bank_op_valid = 1'b1;
      operations_open++;
      while (!bank_bias_op_ready) @(negedge clk);
      @(negedge clk);
      bias_bank_op_valid = 1'b0;
      start = cycle;
      while (!line_done_seen) begin
        @(negedge clk);
        if (cycle - start > StallLimit) begin
          fail("line invalidate did not complete");
          return;
        end
      end
      line_done_seen = 0;
      checks++;
      if (current.exists(line) && (load_backing(line) != current[line])) begin
        fail($sformatf("line %h: device memory differs from the model after invalidate", line));
      end
      // the host writes the line behind the cache at once; a read before any other traffic can
      // take the line as a victim must miss and return the new value
      current[line] = random_data();
      device_memory[line] = current[line];
      while (!make_request(0, line, OP_READ, 0)) begin
        @(negedge clk);
      end
      drain("read after invalidate");
    end
  endtask

  // host-to-device steps on every host-bias line of the pool: acquire, then move to device
  // states; both must report the line owned
  task automatic line_acquires();
    line_t absent;
    int unsigned tag;

    // directed: a host-bias line that no request has brought in, so the acquire must fetch it
    tag = DevTagBase + 'h180;
    forever begin
      absent = make_line(120, tag);
      if (is_devmem(absent) && !page_device_bias(absent[LineAddrWidth-1-:PageAddrWidth])
          && !current.exists(absent)) begin
        break;
      end
      tag++;
    end
    line_operation(LOP_ACQUIRE, absent, 1);
    line_operation(LOP_TO_DEVICE, absent, 1);

    foreach (pool[index]) begin
      line_t line;
      line = pool[index];
      if (!is_devmem(line) || page_device_bias(line[LineAddrWidth-1-:PageAddrWidth])) begin
        continue;
      end
      line_operation(LOP_ACQUIRE, line, 1);
      line_operation(LOP_TO_DEVICE, line, 1);
    end
  endtask

  task automatic line_operation(input line_op_e op, input line_t line, input bit owned);
    longint unsigned start;
    bias_bank_op = '{op: op, line_addr: line};
    bias_bank_op_valid = 1'b1;
    operations_open++;
    while (!bank_bias_op_ready) @(negedge clk);
    @(negedge clk);
    bias_bank_op_valid = 1'b0;
    start = cycle;
    while (!line_done_seen) begin
      @(negedge clk);
      if (cycle - start > StallLimit) begin
        fail($sformatf("line operation %0d on %h did not complete", op, line));
        return;
      end
    end
    line_done_seen = 0;
    checks++;
    if ((line_done_owned != owned) && !acquire_owned_free) begin
      fail($sformatf("line operation %0d on %h reported owned %0d", op, line, line_done_owned));
    end
  endtask

  // an acquisition under snoops may find its line taken again, so it may end without it
  bit acquire_owned_free;
  bit range_done_seen;
  bit line_done_seen;
  bit line_done_owned;
  int unsigned acquire_reports;
  int unsigned acquire_owned_reports;

  // a range flush of one line, left to finish while the case goes on
  task automatic flush_line(input line_t line);
    ctrl_bank_range.start_line = line;
    ctrl_bank_range.end_line = line + 1'b1;
    ctrl_bank_range.invalidate = 1'b0;
    ctrl_bank_range_valid = 1'b1;
    operations_open++;
    while (!bank_ctrl_range_ready) @(negedge clk);
    @(negedge clk);
    ctrl_bank_range_valid = 1'b0;
  endtask

  // an acquisition handed to the bank without waiting for its report
  task automatic send_acquire(input line_t line);
    bias_bank_op = '{op: LOP_ACQUIRE, line_addr: line};
    bias_bank_op_valid = 1'b1;
    operations_open++;
    while (!bank_bias_op_ready) @(negedge clk);
    @(negedge clk);
    bias_bank_op_valid = 1'b0;
  endtask
  int unsigned line_done_count;

  always @(posedge clk) begin
    if (rst_n && bank_ctrl_range_done) begin
      range_done_seen = 1;
      operations_open--;
      operations_done++;
    end
    if (rst_n && bank_bias_op_done_valid) begin
      line_done_seen = 1;
      line_done_count++;
      operations_open--;
      operations_done++;
      line_done_owned = bank_bias_op_done_owned;
      if (bank_bias_op_done_acquire) begin
        acquire_reports++;
        acquire_owned_reports += int'(bank_bias_op_done_owned);
      end
    end
  end

  task automatic drain(input string phase);
    longint unsigned start;
    int unsigned last_completed;
    longint unsigned last_progress;
    start = cycle;
    last_completed = completed;
    last_progress = cycle;
    while ((request_queue.size() != 0) || (outstanding_total() != 0)
           || (snoop_pending.size() != 0) || snoops_open()) begin
      @(negedge clk);
      if (completed != last_completed) begin
        last_completed = completed;
        last_progress  = cycle;
      end
      if (cycle - last_progress > StallLimit) begin
        fail($sformatf(
             "%s: no progress for %0d cycles, %0d requests outstanding, %0d queued",
             phase,
             StallLimit,
             outstanding_total(),
             request_queue.size()
             ));
        return;
      end
    end
  endtask

  function automatic int unsigned outstanding_total();
    int unsigned total;
    total = 0;
    for (int unsigned port = 0; port < Ports; port++) begin
      total += outstanding_count[port];
    end
    return total;
  endfunction

  function automatic bit snoops_open();
    for (int id = 0; id < 64; id++) begin
      if (snoop_id_busy[id]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // final contents: one read of every line after the traffic has drained
  task automatic final_readback();
    foreach (current[line]) begin
      while (!make_request(
          0, line, OP_READ, 0
      )) begin
        @(negedge clk);
      end
      while (request_queue.size() >= 8) begin
        @(negedge clk);
      end
    end
    drain("final readback");
  endtask

  // mshr chains: directed cases on cold lines outside the random pool
  string chain_case;
  int unsigned chain_line_count;

  typedef enum {
    CHAIN_HOST,
    CHAIN_DEVICE,
    CHAIN_HOST_BIAS
  } chain_class_e;

  function automatic line_t chain_line(input chain_class_e line_class);
    line_t line;
    int unsigned tag;
    bit device;
    device = (line_class != CHAIN_HOST);
    tag = device ? DevTagBase + 'h100 : HostTagBase + 'h200;
    tag += chain_line_count * 2;
    forever begin
      line = make_line(100 + (chain_line_count % 8), tag);
      if ((is_devmem(line) == device) && (!device || (page_device_bias(
              line[LineAddrWidth-1-:PageAddrWidth]
          ) == (line_class == CHAIN_DEVICE))) && !current.exists(line)) begin
        break;
      end
      tag++;
    end
    chain_line_count++;
    return line;
  endfunction

  // a group of every port to one word, one opcode, applied in port order
  task automatic chain_group(input line_t line, input int unsigned word, input opcode_e op,
                             input logic size64);
    bank_entry_t entry;
    data_t value;
    status_e status;
    for (int unsigned port = 0; port < Ports; port++) begin
      while (!tag_free(port)) @(negedge clk);
    end
    value = line_value(line);
    status = (poison_words.exists(line) && poison_words[line][word]) ? ST_POISON : ST_OK;
    entry = '0;
    entry.is_group = 1'b1;
    entry.line_addr = line;
    entry.word_idx = WordIdxWidth'(word);
    entry.port = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      logic [63:0] operand;
      logic [63:0] old;
      logic half;
      half = !size64 && (port % 2 == 1);
      operand = {$urandom, $urandom};
      if (op inside {OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX, OP_ADD}) begin
        operand = {$urandom_range(0, 255), $urandom_range(0, 255)};
      end
      old = value[word*64+:64];
      value[word*64+:64] = apply_atomic(op, size64, half, old, operand, '0);
      entry.member[port].valid = 1'b1;
      entry.member[port].op = op;
      entry.member[port].size64 = size64;
      entry.member[port].half = half;
      entry.member[port].tag =
          ReqTagWidth'(take_tag(port, line, atomic_reply(size64, half, word, old), status));
      entry.data[port*64+:64] = operand;
      issued++;
    end
    current[line] = value;
    groups_sent++;
    request_queue.push_back(entry);
  endtask

  // a line that keeps poison from its first device read
  function automatic void chain_poison(input line_t line);
    poison_fill[line] = 1;
    poison_words[line] = '1;
  endfunction

  task automatic wait_granted(input line_t line);
    bit granted;
    granted = 0;
    while (!granted) begin
      @(negedge clk);
      for (int unsigned slot = 0; slot < Cfg.num_mshrs; slot++) begin
        if (dut.u_mshr.valid[slot] && (dut.u_mshr.entry_q[slot].line_addr == line)
            && dut.u_mshr.entry_q[slot].granted) begin
          granted = 1;
        end
      end
    end
  endtask

  // SNP_INV of a line, answered before the task returns
  task automatic snoop_and_wait(input line_t line);
    longint unsigned start;
    inject_snoop(line, SNP_INV);
    start = cycle;
    while (snoop_busy[line] && (cycle - start < SnoopBound)) begin
      @(negedge clk);
    end
    if (snoop_busy[line]) begin
      fail($sformatf("snoop of line %h not answered", line));
    end
  endtask

  // Four dirty lines of one set are evicted while the writeback channel is held. The first
  // writeback is handed on and waits for its WB_ACK, the second waits in the bank's output
  // register and the others are queued. A line is taken by a snoop from each place, the host
  // then writes it, and a second snoop must find the line not held, with no writeback of it
  // sent after the first snoop.
  localparam int unsigned EvictSnoopSet = 20;
  localparam int unsigned EvictSnoopTag = 'h80;
  localparam int unsigned EvictSnoopVictims = 4;

  task automatic evict_snoop_cases();
    line_t filled[$];
    line_t sent_line;
    line_t held_line;
    line_t queued_line;
    line_t order[3];
    bit found;

    for (int unsigned tag = 0; tag < Cfg.num_ways; tag++) begin
      filled.push_back(make_line(EvictSnoopSet, EvictSnoopTag + tag));
      while (!make_request(0, filled[tag], OP_WRITE, 1)) begin
        @(negedge clk);
      end
    end
    drain("evict snoop fill");

    host_wb_block  = 1;
    host_ack_block = 1;
    for (int unsigned tag = 0; tag < EvictSnoopVictims; tag++) begin
      while (!make_request(0, make_line(EvictSnoopSet, EvictSnoopTag + Cfg.num_ways + tag),
                           OP_WRITE, 1)) begin
        @(negedge clk);
      end
    end
    drain("evict snoop victims");
    repeat (20) @(negedge clk);
    if ($countones(dut.u_evict.valid_q) != EvictSnoopVictims || !bank_host_wb_valid) begin
      fail("evicted lines not waiting in the eviction buffer");
      return;
    end
    sent_line = bank_host_wb.line_addr;

    // the first writeback is handed on and the next one loads behind it
    #1 host_wb_pulse = 1;
    @(negedge clk);
    #1 host_wb_pulse = 0;
    repeat (4) @(negedge clk);
    if (!writebacks_of.exists(sent_line) || !bank_host_wb_valid
        || (bank_host_wb.line_addr == sent_line)) begin
      fail("first writeback not handed on, or none behind it");
      return;
    end
    held_line = bank_host_wb.line_addr;
    found = 0;
    for (int unsigned entry = 0; entry < Cfg.evict_entries; entry++) begin
      line_t line;
      line = dut.u_evict.info_q[entry].line_addr;
      if (!found && dut.u_evict.valid_q[entry] && (line != sent_line) && (line != held_line)) begin
        queued_line = line;
        found = 1;
      end
    end
    if (!found) begin
      fail("no queued writeback");
      return;
    end

    // the queued line goes first, because withdrawing the held writeback loads the next one
    order = '{queued_line, held_line, sent_line};
    foreach (order[index]) begin
      line_t line;
      data_t written;
      line = order[index];
      snoop_and_wait(line);
      checks++;
      if (!snoop_last_has_data[line] || (snoop_last_data[line] != line_value(line))) begin
        fail($sformatf("first snoop of evicted line %h did not carry its dirty data", line));
      end

      // the host writes the line it no longer records as held
      written = random_data();
      current[line] = written;
      host_memory[line] = written;
      repeat (4) @(negedge clk);

      snoop_and_wait(line);
      checks++;
      if (snoop_last_has_data[line]) begin
        fail($sformatf("second snoop of line %h answered with data", line));
      end
    end

    repeat (20) @(negedge clk);
    host_wb_block  = 0;
    host_ack_block = 0;
    drain("evict snoop writebacks");
    repeat (100) @(negedge clk);
    checks++;
    if (writebacks_of[sent_line] != 1 || writebacks_of.exists(held_line)
        || writebacks_of.exists(queued_line)) begin
      fail($sformatf("writebacks after the snoops: handed on %0d, held %0d, queued %0d",
                     writebacks_of[sent_line],
                     writebacks_of.exists(held_line) ? writebacks_of[held_line] : 0,
                     writebacks_of.exists(queued_line) ? writebacks_of[queued_line] : 0));
    end
    if (dut.u_evict.valid_q != '0) begin
      fail("eviction entries left after the WB_ACKs");
    end
  endtask

  task automatic inject_snoop(input line_t line, input snoop_op_e op);
    host_snp_t snoop;
    int id;
    id = -1;
    while (id < 0) begin
      for (int candidate = 0; candidate < 64; candidate++) begin
        if (!snoop_id_busy[candidate]) begin
          id = candidate;
          break;
        end
      end
      if (id < 0) @(negedge clk);
    end
    snoop.op = op;
    snoop.id = SnoopIdWidth'(id);
    snoop.line_addr = line;
    snoop_busy[line] = 1;
    snoop_id_busy[id] = 1;
    snoop_line[id] = line;
    snoop_kind[id] = op;
    snoop_pending.push_back(snoop);
  endtask

  task automatic chain_cases(input string name);
    line_t line;
    case (name)
      // groups and single atomics meeting a pending fill, two words with their own keys
      "pending": begin
        for (int unsigned round = 0; round < 8; round++) begin
          line = chain_line(CHAIN_DEVICE);
          chain_group(line, 3, OP_ADD, 1'b1);
          chain_group(line, 3, OP_ADD, 1'b1);
          chain_group(line, 5, OP_OR, 1'b0);
          void'(make_request(round % Ports, line, OP_LOAD, 1));
          chain_group(line, 3, OP_ADD, 1'b1);
          chain_group(line, 5, OP_XOR, 1'b1);
          chain_group(line, 6, OP_UMAX, 1'b0);
          drain("chain pending");
        end
      end
      // more requests to one cold word than the combining buffer holds
      "over_buffer": begin
        for (int unsigned round = 0; round < 4; round++) begin
          line = chain_line(CHAIN_DEVICE);
          for (int unsigned group = 0; group < 48 / Ports; group++) begin
            chain_group(line, 0, OP_ADD, 1'b1);
          end
          drain("chain over buffer");
        end
      end
      // a steady stream of groups to cold lines, so groups meet the fill pass at every offset
      "fill_race": begin
        for (int unsigned round = 0; round < 80; round++) begin
          line = chain_line(CHAIN_DEVICE);
          for (int unsigned group = 0; group < 10; group++) begin
            chain_group(line, group % 2, (group % 2 == 0) ? OP_ADD : OP_AND, 1'b1);
            repeat ($urandom_range(1, 3)) @(negedge clk);
          end
          if (round % 4 == 3) begin
            drain("chain fill race");
          end
        end
      end
      // cas and fp32 add in the middle of a chain park, with everything after them
      "cas_park": begin
        for (int unsigned round = 0; round < 8; round++) begin
          line = chain_line(CHAIN_DEVICE);
          chain_group(line, 2, OP_SMAX, 1'b1);
          void'(make_request(0, line, OP_CAS, 1));
          chain_group(line, 2, OP_SMIN, 1'b1);
          void'(make_request(1 % Ports, line, OP_FADD, 1));
          chain_group(line, 2, OP_SMIN, 1'b1);
          drain("chain cas park");
        end
      end
      // reads and writes behind a chained atomic park in order
      "read_write": begin
        for (int unsigned round = 0; round < 8; round++) begin
          line = chain_line(chain_class_e'(round % 3));
          chain_group(line, 1, OP_ADD, 1'b0);
          void'(make_request(0, line, OP_READ, 1));
          void'(make_request(1 % Ports, line, OP_WRITE, 1));
          chain_group(line, 1, OP_ADD, 1'b0);
          void'(make_request(2 % Ports, line, OP_READ, 1));
          drain("chain read write");
        end
      end
      // a poisoned fill answers every chained reply POISON and leaves the word poisoned
      "poison": begin
        for (int unsigned round = 0; round < 4; round++) begin
          line = chain_line(CHAIN_DEVICE);
          chain_poison(line);
          chain_group(line, 4, OP_ADD, 1'b1);
          chain_group(line, 4, OP_ADD, 1'b1);
          drain("chain poison");
          chain_group(line, 4, OP_ADD, 1'b1);
          drain("chain poison after");
        end
      end
      // a chain whose map is constant over the word writes the constant and clears the poison
      "poison_constant": begin
        for (int unsigned round = 0; round < 4; round++) begin
          line = chain_line(CHAIN_DEVICE);
          chain_poison(line);
          chain_group(line, 7, OP_STORE, 1'b1);
          chain_group(line, 7, OP_ADD, 1'b1);
          drain("chain poison constant");
          poison_words[line][7] = 1'b0;
          chain_group(line, 7, OP_ADD, 1'b1);
          drain("chain poison constant after");
        end
      end
      // a snoop after the grant waits for the chain and returns its result
      "snoop": begin
        for (int unsigned round = 0; round < 8; round++) begin
          line = chain_line((round % 2 == 0) ? CHAIN_HOST : CHAIN_HOST_BIAS);
          for (int unsigned group = 0; group < 4; group++) begin
            chain_group(line, 2, OP_ADD, 1'b1);
          end
          wait_granted(line);
          inject_snoop(line, (round % 2 == 0) ? SNP_INV : SNP_SHARED);
          chain_group(line, 2, OP_ADD, 1'b1);
          drain("chain snoop");
        end
      end
      // atomics to a line held in S send UPGRADE and chain behind it
      "upgrade": begin
        for (int unsigned round = 0; round < 16; round++) begin
          line = chain_line((round % 2 == 0) ? CHAIN_HOST : CHAIN_HOST_BIAS);
          void'(make_request(0, line, OP_READ, 1));
          drain("chain upgrade read");
          chain_group(line, 0, OP_ADD, 1'b1);
          chain_group(line, 0, OP_ADD, 1'b1);
          drain("chain upgrade");
        end
      end
      default: fail($sformatf("unknown chain case %s", name));
    endcase
  endtask

  // chain cases reached
  always @(posedge clk) begin
    if (rst_n) begin
      count_event("chain_fresh", dut.do_chain_s2 && dut.do_alloc_s2);
      count_event("chain_join", dut.do_chain_s2 && !dut.do_alloc_s2);
      count_event("chain_upgrade", dut.do_chain_s2 && dut.do_upgrade_s2);
      count_event("chain_full", dut.do_park_s2 && dut.mshr_live_s2
                  && dut.mshr_chain_open[dut.mshr_match_index_s2_q]
                  && (32'(dut.chain_free_count) < Ports));
      count_event("chain_park", dut.do_park_s2 && dut.mshr_live_s2
                  && dut.chain_mshr_mapped[dut.mshr_match_index_s2_q]);
      count_event("chain_ahead_of_fill", dut.do_chain_s2 && dut.take_fill && !dut.do_alloc_s2
                  && (dut.mshr_issue_fill_index == dut.mshr_match_index_s2_q));
      count_event("chain_snoop_wait", dut.do_snoop_park_s2
                  && dut.chain_mshr_mapped[dut.mshr_match_index_s2_q]);
      count_event("chain_drain_several", $countones(dut.chain_reply_valid & dut.chain_reply_ready)
                  > 1);
      count_event("chain_poison_fill", dut.chain_events_valid_s5 && dut.u_data.late_s5_q.poison);
    end
  end

  initial begin
    if (!$value$plusargs("requests=%d", num_requests)) num_requests = 3000;
    if (!$value$plusargs("sets=%d", num_sets)) num_sets = 2;
    if (!$value$plusargs("tags=%d", num_tags)) num_tags = 12;
    if (!$value$plusargs("write_percent=%d", write_percent)) write_percent = 40;
    if (!$value$plusargs("snoop_permille=%d", snoop_percent)) snoop_percent = 0;
    if (!$value$plusargs("max_delay=%d", max_delay)) max_delay = 40;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 80;
    if (!$value$plusargs("device_percent=%d", device_percent)) device_percent = 50;
    if (!$value$plusargs("burst_percent=%d", burst_percent)) burst_percent = 30;
    if (!$value$plusargs("atomic_percent=%d", atomic_percent)) atomic_percent = 0;
    if (!$value$plusargs("group_percent=%d", group_percent)) group_percent = 0;
    if (!$value$plusargs("hot_groups=%d", hot_groups)) hot_groups = 0;
    if (!$value$plusargs("hot_family=%d", hot_family)) hot_family = 0;
    if (!$value$plusargs("fadd_percent=%d", fadd_percent)) fadd_percent = 0;
    if (!$value$plusargs("fadd_groups=%d", fadd_groups)) fadd_groups = 0;
    maintenance = $test$plusargs("maintenance");
    flush_race = $test$plusargs("flush_race");
    fill_faults = $test$plusargs("fill_faults");
    data_ue = $test$plusargs("data_ue");
    invalidate_update = $test$plusargs("invalidate_update");
    if (!$value$plusargs("hot_min_rate=%f", hot_min_rate)) hot_min_rate = 0.0;
    operations_open = 0;
    operations_done = 0;
    range_done_seen = 0;
    line_done_seen = 0;
    bias_bank_op_valid = 1'b0;
    bias_bank_op = '0;
    ctrl_bank_range_valid = 1'b0;
    ctrl_bank_range = '0;
    snoops_enabled = (snoop_percent != 0);

    window_base = make_line(0, DevTagBase) & ~line_t'((1 << 16) - 1);
    window_limit = make_line(0, DevTagLimit) & ~line_t'((1 << 16) - 1);
    ctrl_bank_devmem_base = window_base;
    ctrl_bank_devmem_limit = window_limit;

    for (int unsigned set = 0; set < num_sets; set++) begin
      for (int unsigned tag = 0; tag < num_tags; tag++) begin
        int unsigned base;
        base = ((tag * 100) / num_tags < device_percent) ? DevTagBase : HostTagBase;
        pool.push_back(make_line(set * 37 + 5, base + tag * 3));
      end
    end

    errors = 0;
    checks = 0;
    watch_completed = 0;
    watch_cycle = 0;
    cycle = 0;
    issued = 0;
    completed = 0;
    atomics_sent = 0;
    groups_sent = 0;
    for (int unsigned port = 0; port < Ports; port++) begin
      outstanding_count[port] = 0;
      next_tag[port] = 0;
    end
    host_bank_snp_valid = 1'b0;
    port_hold = '0;
    grant_shared = 0;
    flip_abort = 1'b0;
    host_req_block = 0;
    mem_read_block = 0;
    host_wb_block = 0;
    host_wb_pulse = 0;
    host_ack_block = 0;
    own_watch_on = 0;
    acquire_reports = 0;
    acquire_owned_reports = 0;
    snoop_longest = 0;
    acquire_longest = 0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (bank_ctrl_sweep_done);
    @(negedge clk);

    if (hot_groups != 0) begin
      // warm the line so the measurement sees hits
      void'(make_request(0, pool[0], OP_READ, 1));
      drain("warm up");
      hot_word(hot_groups);
    end
    if ($value$plusargs("chain_case=%s", chain_case)) begin
      chain_line_count = 0;
      chain_cases(chain_case);
    end
    if ($value$plusargs("bound_case=%s", bound_case)) begin
      chain_line_count = 0;
      bound_cases(bound_case);
    end
    if ($test$plusargs("evict_snoop_cases")) begin
      evict_snoop_cases();
    end
    if (fadd_groups != 0) begin
      fadd_groups_sent = 0;
      fadd_beside_groups(fadd_groups);
      if (fadd_groups_sent == 0) begin
        fail("no fp32 add or group was sent");
      end
    end
    if ($test$plusargs("group_cases")) begin
      group_cases();
      if (group_cases_sent == 0) begin
        fail("no directed group was sent");
      end
    end
    random_traffic(num_requests);
    drain("traffic");
    snoops_enabled = 0;
    drain("snoops");
    if (maintenance) begin
      line_invalidates();
      line_acquires();
      range_walk(0);
      random_traffic(num_requests / 4);
      drain("traffic after flush");
      range_walk(1);
    end
    if (flush_race) begin
      flush_under_traffic();
    end
    if (fill_faults) begin
      fill_fault_reads();
    end
    if (data_ue) begin
      data_error_reads();
    end
    if (invalidate_update) begin
      line_invalidates();
      update_invalidated();
    end
    final_readback();

    report_events();
    $display("RESULT %0d requests, %0d atomics, %0d groups, %0d snoops answered, %0d cycles",
             completed, atomics_sent, groups_sent, snoops_answered, cycle);
    $display("RESULT longest snoop %0d cycles, longest acquisition %0d cycles", snoop_longest,
             acquire_longest);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  // Directed cases for the waits on one line: a held port behind parked requests, a flip's
  // acquisition under a stream of requests, and two reads of one port ahead of a chain.
  localparam int unsigned HeldCycles = 15000;
  localparam int unsigned AcquireBound = 2000;
  // a lane keeps ten replies, at most six of them lines, so a held port fills it with six reads
  // and four writes and none of its requests waits at the head of the queue
  localparam int unsigned HeldLaneDepth = 10;
  localparam int unsigned HeldLineShare = 6;
  // ten held replies to take, the 16-cycle wait, seven cycles to s7 and two of the drain, with
  // margin; without the priority the reply came back after 74 to 172 cycles
  localparam int unsigned DrainBound = 64;
  localparam int unsigned DrainStreamGroups = 2000;
  // 14 single atomics and two groups give the held port 16 chained replies, more than the nine
  // a lane takes from the chain, and 22 buffer entries, fewer than the 32 that would make a
  // group park
  localparam int unsigned ChainHoldAtomics = 14;
  localparam int unsigned ChainHoldGroups = 2;
  localparam int unsigned ChainHoldWord = 2;
  localparam int unsigned ChainHoldSettle = 40;
  // the snoop bound and the flip bound of the interface specification, the latter with four
  // host answers of at most max_delay (60 in these cases) each
  localparam int unsigned SnoopBoundSpec = Ports > 4 ? 3118 : 3126;
  // a held port's four replies, two of them in the reply store, drain well within the bound
  // of a stored reply under a hot word
  localparam int unsigned MarkReplyBound = DrainBound;
  localparam int unsigned MarkSettle = 200;
  // an aborted flip's acquisitions report within a few cycles of the abort reaching the bank
  localparam int unsigned AbortReportBound = 64;
  // cycles for a flip's acquisition to meet a hold mshr, and for a marked mshr to settle
  // after its shared fill
  localparam int unsigned HoldSettle = 100;
  localparam int unsigned OrderSettle = 20;
  localparam logic [3:0] MshrEvictWait = 4'd1;
  localparam logic [3:0] MshrBiasWait = 4'd3;
  localparam logic [3:0] MshrHostReq = 4'd4;
  localparam logic [3:0] MshrHostWait = 4'd5;
  localparam logic [3:0] MshrMemReq = 4'd6;
  localparam logic [3:0] MshrMemWait = 4'd7;
  localparam int unsigned PageLineWidth = LineAddrWidth - PageAddrWidth;
  localparam int unsigned FlipBound = (Ports > 4 ? 8356 : 7372) + 4 * 60;
  // the conversion walk row of the flip to device bias, for one line with the bank otherwise idle
  localparam int unsigned ConvertBound = Ports > 4 ? 225 : 229;
  // The held port's read misses go around port 0's misses. Its lane fills with hits, which
  // each take the one mshr left for a cycle, and its last miss before the last hit takes that
  // mshr, so that with today's rule every index would end up with a stored reply. Four more
  // misses follow.
  localparam int unsigned RoomFirstReads = Cfg.num_mshrs / 2;
  localparam int unsigned RoomLaterReads = Cfg.num_mshrs / 2 - 1;
  localparam int unsigned RoomExtraReads = 4;
  localparam int unsigned RoomOtherReads = 4;
  // the mshr lifetime bound of the build with two host answers of at most 60 cycles
  localparam int unsigned RoomReadBound = (Ports > 4 ? 3554 : 2842) + 2 * 60;
  localparam int unsigned RoomSettle = 1500;
  localparam int unsigned RoomLaneCycles = 200;
  // the large build's acquisition slots in a bank; their requests are at the host together
  localparam int unsigned RoomAcquisitions = 4;
  localparam int unsigned RoomRequestWait = 400;
  // the device memory read of the flip case waits this long, and the requests that park behind
  // the snoop come this long after it
  localparam int unsigned RearmReadHold = 400;
  localparam int unsigned RearmParkDelay = 200;
  string bound_case;
  int unsigned chain_joins;
  int unsigned chain_atomics;
  bit stream_on;
  longint unsigned acquire_longest;

  always @(posedge clk) begin
    if (rst_n && dut.do_chain_s2) begin
      chain_joins++;
    end
  end

  // every other port's requests to the line finish while the held port waits
  task automatic wait_others(input int unsigned held, input string phase);
    longint unsigned start;
    bit open;
    start = cycle;
    open = 1;
    while (open) begin
      @(negedge clk);
      open = (request_queue.size() != 0);
      for (int unsigned port = 0; port < Ports; port++) begin
        if ((port != held) && (outstanding_count[port] != 0)) begin
          open = 1;
        end
      end
      if (cycle - start > HeldCycles) begin
        fail($sformatf("%s: other ports still wait after %0d cycles", phase, HeldCycles));
        return;
      end
    end
  endtask

  // a single 64-bit atomic of one port to one word
  task automatic word_atomic(input int unsigned port, input line_t line, input int unsigned word,
                             input opcode_e op);
    bank_entry_t entry;
    data_t value;
    logic [63:0] operand;
    logic [63:0] old;
    status_e status;
    while (!tag_free(port)) @(negedge clk);
    value = line_value(line);
    status = (poison_words.exists(line) && poison_words[line][word]) ? ST_POISON : ST_OK;
    operand = {$urandom_range(0, 255), $urandom_range(0, 255)};
    old = value[word*64+:64];
    value[word*64+:64] = apply_atomic(op, 1'b1, 1'b0, old, operand, '0);
    entry = '0;
    entry.line_addr = line;
    entry.port = PortIdWidth'(port);
    entry.word_idx = WordIdxWidth'(word);
    entry.data[word*64+:64] = operand;
    entry.member[port].valid = 1'b1;
    entry.member[port].op = op;
    entry.member[port].size64 = 1'b1;
    entry.member[port].tag =
        ReqTagWidth'(take_tag(port, line, atomic_reply(1'b1, 1'b0, word, old), status));
    current[line] = value;
    atomics_sent++;
    issued++;
    request_queue.push_back(entry);
  endtask

  // snoops that keep taking the line, so that requests to it keep missing
  task automatic snoop_stream(input line_t line);
    while (stream_on) begin
      repeat ($urandom_range(20, 60)) @(negedge clk);
      if (stream_on && !(snoop_busy.exists(line) && snoop_busy[line])) begin
        inject_snoop(line, ($urandom_range(0, 1) != 0) ? SNP_INV : SNP_SHARED);
      end
    end
  endtask

  int unsigned stream_depth = 4;

  task automatic stream_atomics(input line_t line);
    while (stream_on) begin
      int unsigned port;
      port = $urandom_range(0, Ports - 1);
      if ((request_queue.size() < stream_depth) && tag_free(port)) begin
        if ($urandom_range(0, 3) == 0) begin
          void'(make_request(port, line, OP_READ, 1));
        end else begin
          word_atomic(port, line, ChainHoldWord, OP_ADD);
        end
      end
      @(negedge clk);
    end
  endtask

  task automatic stream_requests(input line_t line);
    while (stream_on) begin
      int unsigned port;
      port = $urandom_range(0, Ports - 1);
      if (request_queue.size() < 4) begin
        void'(make_request(port, line, OP_READ, 1));
      end
      @(negedge clk);
    end
  endtask

  task automatic reads_then_chain(input int unsigned reads);
    line_t line;
    for (int unsigned round = 0; round < 9; round++) begin
      opcode_e op;
      int unsigned joins;
      op = (round / 3 == 0) ? OP_ADD : ((round / 3 == 1) ? OP_OR : OP_UMAX);
      line = chain_line(chain_class_e'(round % 3));
      for (int unsigned read = 0; read < reads; read++) begin
        void'(make_request(round % Ports, line, OP_READ, 1));
      end
      joins = chain_joins;
      for (int unsigned group = 0; group < 3; group++) begin
        chain_group(line, 2, op, 1'b1);
      end
      drain($sformatf("%0d reads", reads));
      checks++;
      if (chain_joins - joins != 3) begin
        fail($sformatf("%0d reads: %0d of 3 groups joined the chain of line %h", reads,
                       chain_joins - joins, line));
      end
    end
  endtask

  // the mshr that holds a line, waited for
  task automatic wait_mshr(input line_t line, output int unsigned index);
    bit found;
    found = 0;
    while (!found) begin
      @(negedge clk);
      for (int unsigned slot = 0; slot < Cfg.num_mshrs; slot++) begin
        if (dut.u_mshr.valid[slot] && (dut.u_mshr.entry_q[slot].line_addr == line)) begin
          index = slot;
          found = 1;
        end
      end
    end
  endtask

  // another line of the same page in this bank, not yet used
  function automatic line_t page_partner(input line_t line);
    for (int unsigned offset = 1; offset < LinesPerPage; offset++) begin
      line_t other;
      other = {line[LineAddrWidth-1-:PageAddrWidth],
               PageLineWidth'(line[PageLineWidth-1:0] + PageLineWidth'(offset))};
      if ((bank_of(other, BankBits) == BankIdWidth'(TestBank)) && !current.exists(other)) begin
        return other;
      end
    end
    return line;
  endfunction

  // a conversion walk of one line, handed to the bank without waiting for its report
  task automatic send_convert(input line_t line);
    bias_bank_op = '{op: LOP_TO_DEVICE, line_addr: line};
    bias_bank_op_valid = 1'b1;
    operations_open++;
    while (!bank_bias_op_ready) @(negedge clk);
    @(negedge clk);
    bias_bank_op_valid = 1'b0;
  endtask

  // conversion walk passes that meet their line's mshr in its bias lookup
  int unsigned convert_bias_waits;

  always @(posedge clk) begin
    if (rst_n && dut.u_walker.walk_s2 && !dut.u_walker.walk_range_s2
        && (dut.u_walker.walk_op_s2 == LOP_TO_DEVICE) && dut.mshr_live_s2
        && dut.mshr_bias_pending[dut.mshr_match_index_s2_q]) begin
      convert_bias_waits++;
    end
  end

  // conversion walk passes that meet their line's mshr waiting for its device memory read
  int unsigned convert_device_waits;

  always @(posedge clk) begin
    if (rst_n && dut.u_walker.walk_s2 && !dut.u_walker.walk_range_s2
        && (dut.u_walker.walk_op_s2 == LOP_TO_DEVICE) && dut.mshr_live_s2
        && (dut.u_mshr.entry_q[dut.mshr_match_index_s2_q].state inside {MshrMemReq, MshrMemWait}))
    begin
      convert_device_waits++;
    end
  end

  task automatic bound_cases(input string name);
    line_t line;
    line_t warm;
    case (name)
      // A port that holds its ready parks a write and an atomic behind a miss and fills its
      // lane. A snoop after the grant, and the other ports' requests to the line, finish
      // while it holds, and its replies arrive with the right old values once it opens.
      "held_replay": begin
        for (int unsigned round = 0; round < 6; round++) begin
          line = chain_line((round % 2 == 0) ? CHAIN_HOST : CHAIN_HOST_BIAS);
          warm = chain_line(CHAIN_HOST);
          void'(make_request(0, warm, OP_READ, 1));
          drain("held replay warm up");
          port_hold[0] = 1'b1;
          void'(make_request(1 % Ports, line, OP_READ, 1));
          void'(make_request(0, line, OP_WRITE, 1));
          void'(make_request(0, line, (round % 3 == 0) ? OP_CAS : OP_ADD, 1));
          if (round >= 2) begin
            void'(make_request(0, line, OP_READ, 1));
          end
          for (int unsigned read = 0; read < HeldLaneDepth; read++) begin
            void'(make_request(0, warm, (read < HeldLineShare) ? OP_READ : OP_WRITE, 1));
          end
          wait_granted(line);
          inject_snoop(line, (round % 2 == 0) ? SNP_INV : SNP_SHARED);
          for (int unsigned port = 1; port < Ports; port++) begin
            void'(make_request(port, line, OP_ADD, 1));
            void'(make_request(port, line, OP_READ, 1));
          end
          wait_others(0, "held replay");
          while (snoops_open()) begin
            @(negedge clk);
          end
          repeat (HeldCycles / 4) @(negedge clk);
          port_hold[0] = 1'b0;
          drain("held replay");
        end
      end
      // A read whose fill pass finds its port's lane full is kept in the reply store. Once the
      // port opens, a hot word on every port answers it in every cycle, and the stored read must
      // still come back well before the stream ends.
      "drain_priority": begin
        for (int unsigned round = 0; round < 4; round++) begin
          int unsigned tag;
          longint unsigned start;
          bit streaming;
          line = chain_line((round % 2 == 0) ? CHAIN_HOST : CHAIN_HOST_BIAS);
          warm = chain_line(CHAIN_HOST);
          void'(make_request(0, warm, OP_READ, 1));
          void'(make_request(0, pool[0], OP_READ, 1));
          drain("drain priority warm up");
          port_hold[0] = 1'b1;
          tag = next_tag[0];
          void'(make_request(0, line, (round < 2) ? OP_READ : OP_WRITE, 1));
          for (int unsigned read = 0; read < HeldLaneDepth; read++) begin
            void'(make_request(0, warm, (read < HeldLineShare) ? OP_READ : OP_WRITE, 1));
          end
          wait_granted(line);
          repeat (100) @(negedge clk);
          port_hold[0] = 1'b0;
          start = cycle;
          streaming = 1;
          fork
            begin
              hot_word(DrainStreamGroups);
              streaming = 0;
            end
          join_none
          while (outstanding[0][tag].busy && streaming) begin
            @(negedge clk);
          end
          checks++;
          $display("RESULT drain priority round %0d: stored reply back %0d cycles after the port opened",
                   round, cycle - start);
          if (outstanding[0][tag].busy || (cycle - start > DrainBound)) begin
            fail($sformatf("drain priority: stored reply of port 0 took %0d cycles under a hot word",
                           cycle - start));
          end
          wait fork;
        end
      end
      // Two to seven reads of one port, then every port's combinable atomics to one word of the
      // same cold line: the reads are answered by the fill and the atomics join its chain.
      "two_reads": reads_then_chain(2);
      "three_reads": reads_then_chain(3);
      "six_reads": reads_then_chain(6);
      "seven_reads": reads_then_chain(7);
      // An acquisition of a line held in S, whose mshr a stream of reads keeps busy, ends in
      // bounded time.
      "acquire_stream": begin
        grant_shared = 1;
        for (int unsigned round = 0; round < 8; round++) begin
          longint unsigned start;
          line = chain_line(CHAIN_HOST_BIAS);
          stream_on = 1;
          fork
            stream_requests(line);
          join_none
          repeat (200) @(negedge clk);
          start = cycle;
          line_operation(LOP_ACQUIRE, line, 1);
          checks++;
          if (cycle - start > acquire_longest) begin
            acquire_longest = cycle - start;
          end
          if (cycle - start > AcquireBound) begin
            fail($sformatf("acquisition of line %h took %0d cycles under a stream",
                           line, cycle - start));
          end
          stream_on = 0;
          drain("acquire stream");
        end
        grant_shared = 0;
      end
      // A port that holds its ready has more chained replies on a hot word than its lane
      // takes. Once the fill pass has applied the chain, another port's requests to the line,
      // a snoop of the line and an acquisition of the line must all finish while the port
      // still holds, the snoop within the snoop bound and the acquisition within the flip
      // bound, and the held replies must come back with the right old values once it opens.
      "chain_hold": begin
        for (int unsigned round = 0; round < 6; round++) begin
          longint unsigned start;
          longint unsigned acquire_time;
          bit acquire_done;
          line = chain_line(CHAIN_HOST_BIAS);
          port_hold[0] = 1'b1;
          for (int unsigned atomic = 0; atomic < ChainHoldAtomics; atomic++) begin
            word_atomic(0, line, ChainHoldWord, (round % 2 == 0) ? OP_ADD : OP_UMAX);
          end
          for (int unsigned group = 0; group < ChainHoldGroups; group++) begin
            chain_group(line, ChainHoldWord, (round % 2 == 0) ? OP_ADD : OP_UMAX, 1'b1);
          end
          wait_granted(line);
          repeat (ChainHoldSettle) @(negedge clk);
          start = cycle;
          snoop_longest = 0;
          inject_snoop(line, (round % 3 == 0) ? SNP_INV : SNP_SHARED);
          for (int unsigned port = 1; port < Ports; port++) begin
            void'(make_request(port, line, OP_READ, 1));
            word_atomic(port, line, ChainHoldWord, OP_ADD);
            void'(make_request(port, line, OP_WRITE, 1));
          end
          acquire_done = 0;
          acquire_time = 0;
          fork
            begin
              line_operation(LOP_ACQUIRE, line, 1);
              acquire_time = cycle - start;
              acquire_done = 1;
            end
          join_none
          wait_others(0, "chain hold");
          while (snoops_open() || !acquire_done) begin
            @(negedge clk);
            if (cycle - start > HeldCycles) begin
              break;
            end
          end
          checks++;
          $display("RESULT chain hold round %0d: snoop %0d, acquisition %0d, others %0d cycles",
                   round, snoop_longest, acquire_time, cycle - start);
          if (!acquire_done || (acquire_time > FlipBound)) begin
            fail($sformatf("chain hold: acquisition of line %h not done within %0d cycles",
                           line, FlipBound));
          end
          if (snoops_open() || (snoop_longest > SnoopBoundSpec)) begin
            fail($sformatf("chain hold: snoop of line %h took %0d cycles", line, snoop_longest));
          end
          if (dut.chain_reply_valid[0] == 1'b0) begin
            fail("chain hold: no chained reply of the held port was waiting");
          end
          port_hold[0] = 1'b0;
          wait fork;
          drain("chain hold");
        end
      end
      // A read miss takes a shared grant while a CAS and later atomics wait behind it, so the
      // replayed CAS finds the line in S and re-arms the mshr for the upgrade, or while a chain
      // waits on it, so the shared fill pass re-arms it. Every port keeps sending atomics and
      // reads to the line meanwhile, and none of them may park behind the mshr once its first
      // fill pass is done.
      "replay_repark": begin
        grant_shared = 1;
        for (int unsigned round = 0; round < 8; round++) begin
          line = chain_line((round % 2 == 0) ? CHAIN_HOST : CHAIN_HOST_BIAS);
          void'(make_request(1 % Ports, line, OP_READ, 1));
          if (round % 4 < 2) begin
            void'(make_request(0, line, OP_CAS, 1));
          end
          for (int unsigned atomic = 0; atomic < 4; atomic++) begin
            word_atomic(atomic % Ports, line, ChainHoldWord, OP_ADD);
          end
          chain_group(line, ChainHoldWord, OP_ADD, 1'b1);
          void'(make_request(0, line, OP_CAS, 1));
          stream_on = 1;
          fork
            stream_atomics(line);
          join_none
          repeat (400) @(negedge clk);
          stream_on = 0;
          wait fork;
          drain("replay repark");
        end
        grant_shared = 0;
      end
      // An acquisition of a cold line that a stream of atomics and reads keeps busy, with
      // traffic on other lines freeing mshrs around it. From the cycle after the acquisition
      // is taken, no request may allocate an mshr for its line until the acquisition has its
      // own, so it waits for at most the mshr it found.
      "acquire_race": begin
        stream_depth = 8;
        for (int unsigned round = 0; round < 24; round++) begin
          longint unsigned start;
          line = chain_line(CHAIN_HOST_BIAS);
          stream_on = 1;
          fork
            stream_atomics(line);
            snoop_stream(line);
            random_traffic(400);
          join_none
          repeat (60 + 10 * round) @(negedge clk);
          start = cycle;
          acquire_owned_free = 1;
          line_operation(LOP_ACQUIRE, line, 1);
          acquire_owned_free = 0;
          checks++;
          if (cycle - start > acquire_longest) begin
            acquire_longest = cycle - start;
          end
          stream_on = 0;
          wait fork;
          drain("acquire race");
        end
        // a cold line whose first atomics are still in the queue when the acquisition is
        // taken, at every offset of the pipeline
        for (int unsigned offset = 0; offset < 24; offset++) begin
          line = chain_line(CHAIN_HOST_BIAS);
          word_atomic(offset % Ports, line, ChainHoldWord, OP_ADD);
          word_atomic((offset + 1) % Ports, line, ChainHoldWord, OP_ADD);
          repeat (offset % 8) @(negedge clk);
          line_operation(LOP_ACQUIRE, line, 1);
          checks++;
          drain("acquire offset");
        end
      end
      // Port 0 holds its responses while an acquisition marks the mshr of its read miss and
      // two more reads of port 0 merge. The shared fill asks for the mark's upgrade, which the
      // host keeps back, and a fourth read of port 0 meets the live mshr. Every reply must
      // arrive once, and all within MarkReplyBound cycles of the port opening.
      "mark_read_after_fill": begin
        grant_shared = 1;
        for (int unsigned round = 0; round < 4; round++) begin
          int unsigned index;
          longint unsigned start;
          line = chain_line((round % 2 == 0) ? CHAIN_HOST : CHAIN_HOST_BIAS);
          host_hold_shared[line] = 1;
          host_hold_own[line] = 1;
          port_hold[0] = 1'b1;
          void'(make_request(0, line, OP_READ, 1));
          wait_mshr(line, index);
          fork
            line_operation(LOP_ACQUIRE, line, 1);
          join_none
          while (!dut.u_mshr.entry_q[index].acquire) @(negedge clk);
          void'(make_request(0, line, OP_READ, 1));
          void'(make_request(0, line, OP_READ, 1));
          while (dut.u_mshr.entry_q[index].extra_count[0] != 2) @(negedge clk);
          host_hold_shared[line] = 0;
          while (!dut.u_mshr.entry_q[index].upgrade) @(negedge clk);
          void'(make_request(0, line, OP_READ, 1));
          repeat (MarkSettle) @(negedge clk);
          port_hold[0] = 1'b0;
          start = cycle;
          while ((outstanding_count[0] != 0) && (cycle - start <= MarkReplyBound)) begin
            @(negedge clk);
          end
          checks++;
          $display("RESULT mark read after fill round %0d: %0d replies of port 0 open %0d cycles after it opened",
                   round, outstanding_count[0], cycle - start);
          if (outstanding_count[0] != 0) begin
            fail($sformatf("mark read after fill: %0d replies of port 0 to %h missing %0d cycles after it opened",
                           outstanding_count[0], line, MarkReplyBound));
          end
          host_hold_own[line] = 0;
          wait fork;
          drain("mark read after fill");
        end
        grant_shared = 0;
      end
      // A flip acquires two lines of one page, one through the mshr of a read miss whose
      // RD_SHARED the host keeps back, and a snoop to the other line aborts it. The aborted
      // flip's acquisitions must report within AbortReportBound cycles of the abort, and the
      // host must see no UPGRADE or RD_OWN for the mark once it grants the read in S. A second
      // flip of the page must then acquire both lines, with exactly its own two reports. In the
      // later rounds the read is granted in S before the abort, and the mark's UPGRADE waits
      // behind another miss that the request channel holds, so the abort must drop it.
      "mark_abort": begin
        grant_shared = 1;
        for (int unsigned round = 0; round < 4; round++) begin
          line_t other;
          int unsigned index;
          int unsigned reports;
          int unsigned owned;
          longint unsigned start;
          line = chain_line(CHAIN_HOST_BIAS);
          other = page_partner(line);
          if (other == line) begin
            fail($sformatf("mark abort: no other line of the page of %h in the bank", line));
            break;
          end
          host_hold_shared[line] = 1;
          void'(make_request(1 % Ports, line, OP_READ, 1));
          wait_mshr(line, index);
          while (dut.u_mshr.entry_q[index].state != MshrHostWait) @(negedge clk);

          // first flip, aborted while the mshr is marked
          reports = acquire_reports;
          send_acquire(line);
          send_acquire(other);
          while (!dut.u_mshr.entry_q[index].acquire) @(negedge clk);
          if (round >= 2) begin
            line_t blocker;
            int unsigned blocker_index;
            blocker = chain_line(CHAIN_HOST);
            host_req_block = 1;
            void'(make_request(2 % Ports, blocker, OP_READ, 1));
            wait_mshr(blocker, blocker_index);
            while (dut.u_mshr.entry_q[blocker_index].state != MshrHostReq) @(negedge clk);
            host_hold_shared[line] = 0;
            while (!dut.u_mshr.entry_q[index].upgrade) @(negedge clk);
          end else begin
            repeat (round * 20) @(negedge clk);
          end
          inject_snoop(other, SNP_INV);
          while (snoops_open()) @(negedge clk);
          flip_abort = 1'b1;
          own_watch_line = line;
          own_watch_requests = 0;
          own_watch_on = 1;
          start = cycle;
          while ((acquire_reports - reports < 2) && (cycle - start <= AbortReportBound)) begin
            @(negedge clk);
          end
          checks++;
          $display("RESULT mark abort round %0d: %0d of 2 acquisitions reported %0d cycles after the abort",
                   round, acquire_reports - reports, cycle - start);
          if (acquire_reports - reports < 2) begin
            fail($sformatf("mark abort: %0d of 2 acquisitions reported %0d cycles after the abort",
                           acquire_reports - reports, AbortReportBound));
          end
          if (dut.u_mshr.valid[index] && (dut.u_mshr.entry_q[index].line_addr == line)
              && (dut.u_mshr.entry_q[index].state == MshrHostReq)) begin
            fail($sformatf("mark abort: the mark's request of %h still waits after the abort",
                           line));
          end
          host_req_block = 0;
          host_hold_shared[line] = 0;
          start = cycle;
          while ((acquire_reports - reports < 2) && (cycle - start <= StallLimit)) begin
            @(negedge clk);
          end
          while (dut.u_mshr.valid[index] && (dut.u_mshr.entry_q[index].line_addr == line)) begin
            @(negedge clk);
          end
          repeat (MarkSettle) @(negedge clk);
          flip_abort = 1'b0;
          own_watch_on = 0;
          checks++;
          if (own_watch_requests != 0) begin
            fail($sformatf("mark abort: %0d UPGRADE or RD_OWN of %h after the abort",
                           own_watch_requests, line));
          end
          if (acquire_reports - reports != 2) begin
            fail($sformatf("mark abort: the aborted flip had %0d reports",
                           acquire_reports - reports));
          end

          // second flip of the page
          reports = acquire_reports;
          owned = acquire_owned_reports;
          send_acquire(line);
          send_acquire(other);
          start = cycle;
          while ((acquire_reports - reports < 2) && (cycle - start <= FlipBound)) begin
            @(negedge clk);
          end
          drain("mark abort");
          checks++;
          $display("RESULT mark abort round %0d: second flip %0d reports, %0d owned",
                   round, acquire_reports - reports, acquire_owned_reports - owned);
          if ((acquire_reports - reports != 2) || (acquire_owned_reports - owned != 2)) begin
            fail($sformatf("mark abort: second flip of %h had %0d reports, %0d owned", line,
                           acquire_reports - reports, acquire_owned_reports - owned));
          end
        end
        grant_shared = 0;
      end
      // A range flush of line L in M keeps L in E until its WB_ACK, which the host keeps back,
      // and a read of L parks in a hold mshr. A snoop then takes L or leaves it in S, or none
      // comes, and a flip acquires L. Nothing may be requested for L before the WB_ACK, and the
      // acquisition must end with L owned. In the last rounds the snoop comes during the flip,
      // which the tracker aborts, and no UPGRADE or RD_OWN of L may follow the abort.
      "mark_flush_hold": begin
        for (int unsigned round = 0; round < 8; round++) begin
          int unsigned index;
          int unsigned requests;
          int unsigned early;
          int unsigned reports;
          int unsigned owned;
          longint unsigned start;
          bit during;
          bit snooped;
          bit marked;
          snoop_op_e kind;
          line = chain_line(CHAIN_HOST);
          during = (round >= 6);
          snooped = during || (round % 3 != 0);
          kind = (during ? (round % 2 == 0) : (round % 3 == 1)) ? SNP_SHARED : SNP_INV;
          void'(make_request(0, line, OP_WRITE, 1));
          drain("mark flush hold warm up");
          host_hold_ack[line] = 1;
          wb_seen[line] = 0;
          flush_line(line);
          while (!wb_seen[line]) @(negedge clk);
          void'(make_request(1 % Ports, line, OP_READ, 1));
          wait_mshr(line, index);
          if (!dut.u_mshr.entry_q[index].hold) begin
            fail($sformatf("mark flush hold: the read of %h took no hold mshr", line));
          end
          if (snooped && !during) begin
            inject_snoop(line, kind);
            while (snoops_open()) @(negedge clk);
          end
          requests = line_requests.exists(line) ? line_requests[line] : 0;
          reports = acquire_reports;
          owned = acquire_owned_reports;
          send_acquire(line);
          repeat (HoldSettle) @(negedge clk);
          marked = dut.u_mshr.entry_q[index].acquire;
          if (during) begin
            inject_snoop(line, kind);
            while (snoops_open()) @(negedge clk);
            flip_abort = 1'b1;
            own_watch_line = line;
            own_watch_requests = 0;
            own_watch_on = 1;
            start = cycle;
            while ((acquire_reports == reports) && (cycle - start <= AbortReportBound)) begin
              @(negedge clk);
            end
          end
          early = (line_requests.exists(line) ? line_requests[line] : 0) - requests;
          checks++;
          $display("RESULT mark flush hold round %0d: snoop %0d kind %0d during %0d, hold marked %0d, %0d requests before the WB_ACK",
                   round, snooped, kind, during, marked, early);
          if (early != 0) begin
            fail($sformatf("mark flush hold: %0d requests of %h before its WB_ACK", early, line));
          end
          host_hold_ack[line] = 0;
          start = cycle;
          while ((acquire_reports == reports) && (cycle - start <= FlipBound)) @(negedge clk);
          while (!range_done_seen) @(negedge clk);
          range_done_seen = 0;
          drain("mark flush hold");
          checks++;
          $display("RESULT mark flush hold round %0d: %0d reports, %0d owned, %0d cycles after the WB_ACK was let go",
                   round, acquire_reports - reports, acquire_owned_reports - owned, cycle - start);
          if (acquire_reports - reports != 1) begin
            fail($sformatf("mark flush hold: the acquisition of %h had %0d reports", line,
                           acquire_reports - reports));
          end else if (!during && (acquire_owned_reports - owned != 1)) begin
            fail($sformatf("mark flush hold: the acquisition of %h ended without the line", line));
          end else if (during && (acquire_owned_reports - owned != 0)) begin
            fail($sformatf("mark flush hold: the aborted acquisition of %h reported it owned",
                           line));
          end
          if (during) begin
            while (dut.u_mshr.valid[index] && (dut.u_mshr.entry_q[index].line_addr == line)) begin
              @(negedge clk);
            end
            repeat (MarkSettle) @(negedge clk);
            flip_abort = 1'b0;
            own_watch_on = 0;
            checks++;
            if (own_watch_requests != 0) begin
              fail($sformatf("mark flush hold: %0d UPGRADE or RD_OWN of %h after the abort",
                             own_watch_requests, line));
            end
          end
        end
      end
      // An acquisition marks the mshr of port 0's read miss, the read is granted in S and the
      // host keeps the mark's UPGRADE back. Port 0 then sends a write or an atomic to the line
      // and a read right behind it, which must return the line with the write applied.
      "mark_shared_order": begin
        grant_shared = 1;
        for (int unsigned round = 0; round < 8; round++) begin
          int unsigned index;
          int unsigned hits;
          line = chain_line((round % 2 == 0) ? CHAIN_HOST : CHAIN_HOST_BIAS);
          host_hold_shared[line] = 1;
          host_hold_own[line] = 1;
          void'(make_request(0, line, OP_READ, 1));
          wait_mshr(line, index);
          fork
            line_operation(LOP_ACQUIRE, line, 1);
          join_none
          while (!dut.u_mshr.entry_q[index].acquire) @(negedge clk);
          host_hold_shared[line] = 0;
          while (!dut.u_mshr.mshr_mark_shared[index]) @(negedge clk);
          repeat (OrderSettle) @(negedge clk);
          hits = event_count.exists("mark_shared_hit") ? event_count["mark_shared_hit"] : 0;
          void'(make_request(0, line, ((round / 2) % 2 == 0) ? OP_WRITE : OP_ADD, 1));
          repeat (round / 4) @(negedge clk);
          void'(make_request(0, line, OP_READ, 1));
          repeat (MarkSettle) @(negedge clk);
          checks++;
          $display("RESULT mark shared order round %0d: %0d reads hit the S copy, %0d replies of port 0 open, mark %0d",
                   round, event_count["mark_shared_hit"] - hits, outstanding_count[0],
                   dut.u_mshr.entry_q[index].acquire);
          host_hold_own[line] = 0;
          wait fork;
          drain("mark shared order");
        end
        grant_shared = 0;
      end
      // A held port fills its lane, then sends more read misses to the bank than it has
      // mshrs, so its fill passes keep their reads in the reply store. Port 0's misses queued
      // ahead of the held port's later reads, and an acquisition that needs an mshr of its own,
      // must end while the port holds, and every held reply must be right once it opens.
      "held_mshr_room": begin
        for (int unsigned round = 0; round < 2; round++) begin
          longint unsigned start;
          int unsigned stored;
          int unsigned done;
          int unsigned requested;
          line_t acquired[$];
          warm = chain_line(CHAIN_HOST);
          void'(make_request(1, warm, OP_WRITE, 1));
          drain("held mshr room warm up");
          port_hold[1] = 1'b1;
          host_stall = 1;
          for (int unsigned read = 0; read < RoomFirstReads; read++) begin
            void'(make_request(1, chain_line((read % 2 == 0) ? CHAIN_HOST : CHAIN_HOST_BIAS),
                               OP_READ, 1));
          end
          start = cycle;
          for (int unsigned read = 0; read < RoomOtherReads; read++) begin
            void'(make_request(0, chain_line(CHAIN_DEVICE), OP_READ, 1));
          end
          for (int unsigned read = 0; read < RoomLaterReads; read++) begin
            void'(make_request(1, chain_line((read % 2 == 0) ? CHAIN_HOST : CHAIN_HOST_BIAS),
                               OP_READ, 1));
          end
          for (int unsigned read = 0; read < HeldLaneDepth - 1; read++) begin
            void'(make_request(1, warm, (read < HeldLineShare) ? OP_READ : OP_WRITE, 1));
          end
          void'(make_request(1, chain_line(CHAIN_HOST), OP_READ, 1));
          void'(make_request(1, warm, OP_WRITE, 1));
          for (int unsigned read = 0; read < RoomExtraReads; read++) begin
            void'(make_request(1, chain_line(CHAIN_HOST), OP_READ, 1));
          end
          while ((outstanding_count[0] != 0) && (cycle - start <= RoomReadBound)) begin
            @(negedge clk);
          end
          checks++;
          $display("RESULT held mshr room round %0d: port 0 misses %0s after %0d cycles",
                   round, (outstanding_count[0] == 0) ? "done" : "still open", cycle - start);
          if (outstanding_count[0] != 0) begin
            fail($sformatf("held mshr room: port 0 misses open after %0d cycles", RoomReadBound));
          end
          repeat (RoomLaneCycles) @(negedge clk);
          host_stall = 0;
          repeat (RoomSettle) @(negedge clk);
          stored = $countones(dut.u_mshr.store_fill_busy);
          host_stall = 1;
          done = line_done_count;
          acquired.delete();
          for (int unsigned index = 0; index < RoomAcquisitions; index++) begin
            acquired.push_back(chain_line(CHAIN_HOST_BIAS));
            bias_bank_op = '{op: LOP_ACQUIRE, line_addr: acquired[index]};
            bias_bank_op_valid = 1'b1;
            operations_open++;
            while (!bank_bias_op_ready) @(negedge clk);
            @(negedge clk);
            bias_bank_op_valid = 1'b0;
          end
          start = cycle;
          requested = 0;
          while ((requested < RoomAcquisitions) && (cycle - start <= RoomRequestWait)) begin
            @(negedge clk);
            requested = 0;
            foreach (acquired[index]) begin
              foreach (host_jobs[job]) begin
                if (!host_jobs[job].writeback
                    && (host_jobs[job].req.line_addr == acquired[index])) begin
                  requested++;
                  break;
                end
              end
            end
          end
          checks++;
          $display("RESULT held mshr room round %0d: %0d mshr slots with stored replies, %0d of %0d acquisitions at the host after %0d cycles",
                   round, stored, requested, RoomAcquisitions, cycle - start);
          if (requested < RoomAcquisitions) begin
            fail($sformatf("held mshr room: %0d of %0d acquisitions had their request at the host",
                           requested, RoomAcquisitions));
          end
          if (stored == 0) begin
            fail("held mshr room: no fill pass left a read of the held port in the store");
          end
          host_stall = 0;
          start = cycle;
          while ((line_done_count - done < RoomAcquisitions) && (cycle - start <= FlipBound)) begin
            @(negedge clk);
          end
          checks++;
          if (line_done_count - done < RoomAcquisitions) begin
            fail($sformatf("held mshr room: acquisitions open after %0d cycles", FlipBound));
          end
          port_hold[1] = 1'b0;
          wait fork;
          drain("held mshr room");
        end
      end
      // A device-bias miss has its bias answer and waits for its device memory read when a
      // snoop starts the flip of its page to host bias. Requests that park behind the snoop find
      // the line gone after the fill and re-arm the mshr, which must wait for the flip and then
      // ask the host, while the flip's invalidate of the line must not wait for that mshr.
      "rearm_flip": begin
        for (int unsigned round = 0; round < 2; round++) begin
          logic [PageAddrWidth-1:0] page;
          int unsigned index;
          longint unsigned start;
          longint unsigned released;
          bit walk_done;
          line = chain_line(CHAIN_DEVICE);
          page = line[LineAddrWidth-1-:PageAddrWidth];
          mem_read_block = 1;
          start = cycle;
          void'(make_request(0, line, OP_ADD, 1));
          void'(make_request(1 % Ports, line, OP_READ, 1));
          wait_granted(line);
          wait_mshr(line, index);

          // the snoop marks the page flipping and waits for the fill
          page_flipping[page] = 1;
          inject_snoop(line, (round == 0) ? SNP_INV : SNP_SHARED);
          while (!dut.u_mshr.entry_q[index].snoop_valid) @(negedge clk);
          walk_done = 0;
          fork
            begin
              line_operation(LOP_INVALIDATE, line, 0);
              walk_done = 1;
            end
          join_none
          repeat (RearmParkDelay) @(negedge clk);
          void'(make_request(Ports - 1, line, OP_UMAX, 1));
          void'(make_request(Ports - 1, line, OP_LOAD, 1));
          while (cycle - start < RearmReadHold) @(negedge clk);
          mem_read_block = 0;
          released = cycle;

          // the walk ends, then the table word makes the page host bias
          while (!walk_done) @(negedge clk);
          checks++;
          $display("RESULT rearm flip round %0d: walk ended %0d cycles after the read was released",
                   round, cycle - released);
          page_flipped[page] = 1;
          page_flipping[page] = 0;
          drain("rearm flip");
        end
      end
      // A conversion walk meets its line's mshr waiting in its bias lookup, and the lookup's
      // answer is held until the walk has reported, as a snoop-started flip recorded after the
      // commit holds it. In the first round the miss takes its mshr behind the flip, and in the
      // second requests parked behind a snoop re-arm the mshr after the fill. A walk sent
      // before the re-arm passes over the mshr, whose lookup answered device bias, and a walk
      // sent after it meets the mshr in its lookup. Each must pass over it, and the mshr asks
      // the host once the answer is released.
      "convert_bias_wait": begin
        for (int unsigned round = 0; round < 2; round++) begin
          logic [PageAddrWidth-1:0] page;
          int unsigned index;
          int unsigned met;
          longint unsigned start;
          longint unsigned waited;
          longint unsigned handed;
          string outcome;
          line = chain_line(CHAIN_DEVICE);
          page = line[LineAddrWidth-1-:PageAddrWidth];
          met = convert_bias_waits;
          line_done_seen = 0;
          if (round == 0) begin
            page_flipping[page] = 1;
            void'(make_request(0, line, OP_ADD, 1));
            wait_mshr(line, index);
            while (dut.u_mshr.entry_q[index].state != MshrBiasWait) @(negedge clk);
            send_convert(line);
          end else begin
            mem_read_block = 1;
            start = cycle;
            void'(make_request(0, line, OP_ADD, 1));
            void'(make_request(1 % Ports, line, OP_READ, 1));
            wait_granted(line);
            wait_mshr(line, index);
            page_flipping[page] = 1;
            inject_snoop(line, SNP_INV);
            while (!dut.u_mshr.entry_q[index].snoop_valid) @(negedge clk);
            send_convert(line);
            handed = cycle;
            while (!line_done_seen && (cycle - handed <= ConvertBound)) @(negedge clk);
            checks++;
            if (!line_done_seen) begin
              fail($sformatf("conversion walk of %h open before the re-arm", line));
            end
            line_done_seen = 0;
            repeat (RearmParkDelay) @(negedge clk);
            void'(make_request(Ports - 1, line, OP_UMAX, 1));
            void'(make_request(Ports - 1, line, OP_LOAD, 1));
            while (cycle - start < RearmReadHold) @(negedge clk);
            mem_read_block = 0;
            while (!dut.mshr_bias_pending[index] && (cycle - start <= StallLimit)) begin
              @(negedge clk);
            end
            send_convert(line);
          end

          // counted in the cycles the mshr is in its lookup with the walk handed over
          waited = 0;
          start = cycle;
          while (!line_done_seen && (waited <= ConvertBound) && (cycle - start <= StallLimit))
          begin
            @(negedge clk);
            if (dut.mshr_bias_pending[index]) begin
              waited++;
            end
          end
          checks++;
          outcome = line_done_seen ? "ended" : "still open";
          $display("RESULT convert bias wait round %0d: walk %s %0d cycles into the bias wait",
                   round, outcome, waited);
          if (!line_done_seen) begin
            fail($sformatf("conversion walk of %h open after %0d cycles of its mshr's bias wait",
                           line, waited));
          end else if (!line_done_owned) begin
            fail($sformatf("conversion walk of %h reported the line not owned", line));
          end
          checks++;
          if (convert_bias_waits == met) begin
            fail($sformatf("conversion walk of %h never met its mshr in the bias lookup", line));
          end

          // the recorded flip ends, and the mshr asks the host
          page_flipped[page] = 1;
          page_flipping[page] = 0;
          start = cycle;
          while (!line_done_seen && (cycle - start <= StallLimit)) @(negedge clk);
          line_done_seen = 0;
          drain("convert bias wait");
        end
      end
      // A miss of a device-bias line has its bias answer and its device memory read is held
      // back when the conversion walk reaches the line, as for a miss after an uncorrectable
      // tag error drops a line of a committed page. The fill brings the line in DC or DD, so
      // the walk must pass over the mshr and report within the conversion walk row.
      "convert_device_bias": begin
        for (int unsigned round = 0; round < 2; round++) begin
          int unsigned index;
          int unsigned met;
          longint unsigned start;
          longint unsigned took;
          string outcome;
          line = chain_line(CHAIN_DEVICE);
          met = convert_device_waits;
          line_done_seen = 0;
          mem_read_block = 1;
          void'(make_request(0, line, (round == 0) ? OP_ADD : OP_READ, 1));
          wait_mshr(line, index);
          while (dut.u_mshr.entry_q[index].state != MshrMemReq) @(negedge clk);
          send_convert(line);

          start = cycle;
          while (!line_done_seen && (cycle - start <= ConvertBound)) @(negedge clk);
          took = cycle - start;
          checks++;
          outcome = line_done_seen ? "ended" : "still open";
          $display("RESULT convert device bias round %0d: walk %s after %0d cycles", round,
                   outcome, took);
          if (!line_done_seen) begin
            fail($sformatf("conversion walk of %h open %0d cycles after its handover", line,
                           took));
          end else if (!line_done_owned) begin
            fail($sformatf("conversion walk of %h reported the line not owned", line));
          end
          checks++;
          if (convert_device_waits == met) begin
            fail($sformatf("conversion walk of %h never met its mshr at the device read", line));
          end

          // the read is released and the fill completes
          mem_read_block = 0;
          start = cycle;
          while (!line_done_seen && (cycle - start <= StallLimit)) @(negedge clk);
          line_done_seen = 0;
          drain("convert device bias");
        end
      end
      default: fail($sformatf("unknown bound case %s", name));
    endcase
  endtask

  // single-fault checks: faults injected on device reads and into the data array, and host
  // updates after a device-to-host invalidate
  localparam int unsigned FaultPoison = 0;
  localparam int unsigned FaultError = 1;
  localparam int unsigned FaultSet = 150;
  localparam int unsigned UeSet = 200;
  localparam int unsigned UeWord = 3;

  bit fill_faults;
  bit data_ue;
  bit invalidate_update;
  real hot_min_rate;
  logic [1:0] read_faults[line_t];

  function automatic logic read_fault(input line_t line, input int unsigned kind);
    return read_faults.exists(line) && read_faults[line][kind];
  endfunction

  // the index-th device-bias line of device memory in a set that the pool does not use
  function automatic line_t fresh_device_line(input int unsigned set, input int unsigned index);
    int unsigned found;
    found = 0;
    for (int unsigned tag = DevTagBase; tag < DevTagLimit; tag++) begin
      line_t line;
      line = make_line(set, tag);
      if (is_devmem(line) && page_device_bias(line[LineAddrWidth-1-:PageAddrWidth])) begin
        if (found == index) begin
          return line;
        end
        found++;
      end
    end
    fail("no fresh device-bias line");
    return '0;
  endfunction

  function automatic bit directed_request(input line_t line, input opcode_e op, input data_t data,
                                          input data_t expected, input status_e status);
    bank_entry_t entry;
    if (!tag_free(0)) begin
      return 0;
    end
    entry = '0;
    entry.line_addr = line;
    entry.port = '0;
    entry.data = data;
    entry.be = (op == OP_WRITE) ? '1 : '0;
    entry.member[0].valid = 1'b1;
    entry.member[0].op = op;
    entry.member[0].tag = ReqTagWidth'(take_tag(0, line, expected, status));
    request_queue.push_back(entry);
    return 1;
  endfunction

  task automatic directed(input string phase, input line_t line, input opcode_e op,
                          input data_t data, input data_t expected, input status_e status);
    while (!directed_request(
        line, op, data, expected, status
    )) begin
      @(negedge clk);
    end
    drain(phase);
  endtask

  // a fill with poison, with an error response, or with both is poisoned in every word, so
  // reads of it answer POISON
  task automatic fill_fault_reads();
    for (int unsigned kind = 1; kind < 4; kind++) begin
      line_t line;
      line = fresh_device_line(FaultSet, kind);
      read_faults[line] = 2'(kind);
      directed($sformatf("fill fault %0d", kind), line, OP_READ, '0, '0, ST_POISON);
      directed($sformatf("fill fault %0d again", kind), line, OP_READ, '0, '0, ST_POISON);
    end
  endtask

  // flip two data bits of one word in every way of the set group of UeSet, which holds only the
  // line under test
  task automatic corrupt_word(input int unsigned set, input int unsigned word);
    localparam int unsigned Ways = Cfg.num_ways;
    for (int unsigned way = 0; way < Ways; way++) begin
      int unsigned addr;
      addr = (set >> 2) * Ways + way;
      dut.u_data_array.g_sub[0].u_ram.g_model.memory_q[addr][word*CodeWordWidth+:2] ^= 2'b11;
      dut.u_data_array.g_sub[1].u_ram.g_model.memory_q[addr][word*CodeWordWidth+:2] ^= 2'b11;
      dut.u_data_array.g_sub[2].u_ram.g_model.memory_q[addr][word*CodeWordWidth+:2] ^= 2'b11;
      dut.u_data_array.g_sub[3].u_ram.g_model.memory_q[addr][word*CodeWordWidth+:2] ^= 2'b11;
    end
  endtask

  // an uncorrectable word in a dirty line is marked poisoned, so every read answers POISON
  // until a full write of the word replaces it
  task automatic data_error_reads();
    line_t line;
    data_t value;
    line = fresh_device_line(UeSet, 0);
    value = random_data();
    current[line] = value;
    directed("dirty line", line, OP_WRITE, value, '0, ST_OK);
    // let the array's write buffer drain
    repeat (64) @(negedge clk);
    corrupt_word(UeSet, UeWord);
    directed("uncorrectable read", line, OP_READ, '0, '0, ST_POISON);
    directed("poisoned read", line, OP_READ, '0, '0, ST_POISON);
    value = random_data();
    current[line] = value;
    directed("full write", line, OP_WRITE, value, '0, ST_OK);
    directed("read after write", line, OP_READ, '0, value, ST_OK);
  endtask

  // after a device-to-host invalidate the host may change the line in device memory, and the
  // next read must see that value rather than a copy left in the cache
  task automatic update_invalidated();
    foreach (pool[index]) begin
      line_t line;
      data_t value;
      line = pool[index];
      if (is_devmem(line) && page_device_bias(line[LineAddrWidth-1-:PageAddrWidth])) begin
        // line_invalidates read every line back after its invalidate, so it may be cached again
        // and must be invalidated before the host writes it behind the cache
        line_operation(LOP_INVALIDATE, line, 0);
        if (current.exists(line) && (load_backing(line) != current[line])) begin
          fail($sformatf("line %h: device memory differs from the model after invalidate", line));
        end
        value = random_data();
        device_memory[line] = value;
        current[line] = value;
      end
    end
  endtask

  // watchdog over every outstanding request, snoop and line or range operation: a hang ends the
  // test well inside its wall-clock limit
  int operations_open;
  int unsigned operations_done;
  longint unsigned progress_cycle;
  longint unsigned progress_mark;

  always @(posedge clk) begin
    longint unsigned mark;
    bit waiting;
    mark = longint'(completed) + longint'(snoops_answered) + longint'(operations_done);
    waiting = (outstanding_total() != 0) || (request_queue.size() != 0) || snoops_open()
        || (snoop_pending.size() != 0) || (operations_open != 0) || !bank_ctrl_sweep_done;
    if (!rst_n || !waiting || (mark != progress_mark)) begin
      progress_mark  <= mark;
      progress_cycle <= cycle;
    end else if (cycle - progress_cycle > StallLimit) begin
      $display("ERROR at cycle %0d: watchdog, no progress for %0d cycles", cycle, StallLimit);
      $display("  %0d requests, %0d snoops and %0d operations open",
               outstanding_total() + request_queue.size(), snoop_pending.size(), operations_open);
      dump_outstanding();
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

endmodule
