package ntw_tb_pkg;
  import ntw_pkg::*;

  typedef logic [DataWidth-1:0] line_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [WordWidth-1:0] word_t;

  // check bookkeeping shared by every model
  int unsigned checks_run;
  int unsigned errors_seen;
  longint unsigned cycle = 0;

  function automatic void check(input bit ok, input string what);
    checks_run++;
    if (!ok) begin
      errors_seen++;
      if (errors_seen <= 40) begin
        $display("ERROR [%0d] %s", cycle, what);
      end
    end
  endfunction

  function automatic void fail(input string what);
    check(1'b0, what);
  endfunction

  function automatic word_t mix64(input word_t value);
    /*verilator no_inline_task*/
    word_t z;
    z = value + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  // contents of a line never written: a hash of address and memory
  function automatic line_t pattern_line(input line_addr_t line_addr, input bit host_side);
    /*verilator no_inline_task*/
    line_t value;
    for (int word = 0; word < WordsPerLine; word++) begin
      value[WordWidth*word+:WordWidth] = mix64({21'(host_side), line_addr, 1'b0} ^ 64'(word));
    end
    return value;
  endfunction

  // backing store of one memory, with a poison flag per line
  class line_store;
    bit host_side;
    line_t contents[line_addr_t];
    bit poisoned[line_addr_t];

    function new(bit host_side_in);
      host_side = host_side_in;
    endfunction

    function line_t read(line_addr_t line_addr);
      if (contents.exists(line_addr)) begin
        return contents[line_addr];
      end
      return pattern_line(line_addr, host_side);
    endfunction

    function void write(line_addr_t line_addr, line_t data, logic [ByteEnWidth-1:0] strobe);
      line_t value;
      value = read(line_addr);
      for (int b = 0; b < ByteEnWidth; b++) begin
        if (strobe[b]) begin
          value[8*b+:8] = data[8*b+:8];
        end
      end
      contents[line_addr] = value;
    endfunction

    function bit is_poisoned(line_addr_t line_addr);
      return poisoned.exists(line_addr) && poisoned[line_addr];
    endfunction

    function void set_poison(line_addr_t line_addr, bit value);
      poisoned[line_addr] = value;
    endfunction
  endclass

  line_store device_store;
  line_store host_store;

  // fp32 sums precomputed outside the simulator, keyed by {x, v}
  logic [31:0] fadd_table[logic [63:0]];

  function automatic bit fadd_lookup(input logic [31:0] x, input logic [31:0] v,
                                     output logic [31:0] sum);
    if (!fadd_table.exists({x, v})) begin
      sum = '0;
      return 1'b0;
    end
    sum = fadd_table[{x, v}];
    return 1'b1;
  endfunction

  // one atomic on a 64-bit word; offset is the byte offset within the word
  function automatic bit atomic_word(input opcode_e op, input bit size64,
                                     input int unsigned offset, input word_t old_word,
                                     input word_t operand, input word_t compare,
                                     output word_t new_word, output word_t old_value);
    int unsigned shift;
    word_t x;
    word_t v;
    word_t c;
    word_t result;
    word_t mask;
    bit known;

    known = 1'b1;
    shift = size64 ? 0 : (offset % 8) * 8;
    mask = size64 ? '1 : 64'hFFFF_FFFF;
    x = (old_word >> shift) & mask;
    v = operand & mask;
    c = compare & mask;
    result = x;
    unique case (op)
      OP_LOAD: result = x;
      OP_STORE, OP_SWAP: result = v;
      OP_ADD: result = (x + v) & mask;
      OP_AND: result = x & v;
      OP_OR: result = x | v;
      OP_XOR: result = x ^ v;
      OP_SMIN, OP_SMAX: begin
        bit less;
        if (size64) begin
          less = $signed(x) < $signed(v);
        end else begin
          less = $signed(x[31:0]) < $signed(v[31:0]);
        end
        result = ((op == OP_SMIN) == less) ? x : v;
      end
      OP_UMIN: result = (x < v) ? x : v;
      OP_UMAX: result = (x > v) ? x : v;
      OP_CAS: result = (x == c) ? v : x;
      OP_FADD: begin
        logic [31:0] sum;
        known = fadd_lookup(x[31:0], v[31:0], sum);
        result = 64'(sum);
      end
      default: result = x;
    endcase
    new_word = (old_word & ~(mask << shift)) | ((result & mask) << shift);
    old_value = x;
    return known;
  endfunction

  function automatic bit is_combinable_op(input opcode_e op);
    /*verilator no_inline_task*/
    return op inside {OP_LOAD, OP_STORE, OP_SWAP, OP_ADD, OP_AND, OP_OR, OP_XOR,
                      OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX};
  endfunction

  function automatic bit request_is_error(input req_t request);
    /*verilator no_inline_task*/
    if (request.op == OP_RSVD) return 1'b1;
    if (request.op inside {OP_READ, OP_WRITE}) return 1'b0;
    if (request.op == OP_FADD && request.size64) return 1'b1;
    if (request.size64) return request.addr[2:0] != 0;
    return request.addr[1:0] != 0;
  endfunction

  // the operand and the compare value in the request's data field
  function automatic word_t operand_of(input req_t request);
    /*verilator no_inline_task*/
    int unsigned offset;
    offset = request.addr[5:0];
    return request.size64 ? request.data[8*offset+:64] : 64'(request.data[8*offset+:32]);
  endfunction

  function automatic word_t compare_of(input req_t request);
    /*verilator no_inline_task*/
    int unsigned offset;
    offset = request.addr[5:0] ^ 6'd32;
    return request.size64 ? request.data[8*offset+:64] : 64'(request.data[8*offset+:32]);
  endfunction

  typedef struct {
    status_e status;
    line_t data;
    bit known;
  } expect_t;

  // segment keys of the poison rule; a 32-bit store or swap has none of its own
  typedef enum int {
    KEY_NONE,
    KEY_ADD64,
    KEY_ADD32,
    KEY_BOOLEAN,
    KEY_SCLAMP64,
    KEY_SCLAMP32,
    KEY_UCLAMP64,
    KEY_UCLAMP32
  } segment_key_e;

  typedef struct {
    opcode_e op;
    bit size64;
    int unsigned offset;
    word_t operand;
  } word_op_t;

  function automatic word_op_t word_op_of(input req_t request);
    /*verilator no_inline_task*/
    word_op_t entry;
    entry.op = request.op;
    entry.size64 = request.size64;
    entry.offset = request.addr[2:0];
    entry.operand = operand_of(request);
    return entry;
  endfunction

  function automatic segment_key_e key_of(input word_op_t entry);
    /*verilator no_inline_task*/
    unique case (entry.op)
      OP_ADD: return entry.size64 ? KEY_ADD64 : KEY_ADD32;
      OP_AND, OP_OR, OP_XOR: return KEY_BOOLEAN;
      OP_SMIN, OP_SMAX: return entry.size64 ? KEY_SCLAMP64 : KEY_SCLAMP32;
      OP_UMIN, OP_UMAX: return entry.size64 ? KEY_UCLAMP64 : KEY_UCLAMP32;
      default: return KEY_NONE;
    endcase
  endfunction

  function automatic bit is_narrow_store(input word_op_t entry);
    /*verilator no_inline_task*/
    return !entry.size64 && entry.op inside {OP_STORE, OP_SWAP};
  endfunction

  // whether a member fits a segment with this key, or with no key yet and a 32-bit store in it
  function automatic bit fits_segment(input word_op_t entry, input segment_key_e key,
                                      input bit has_narrow_store);
    /*verilator no_inline_task*/
    segment_key_e own;
    own = key_of(entry);
    if (is_narrow_store(entry)) return key inside {KEY_NONE, KEY_BOOLEAN, KEY_ADD32, KEY_SCLAMP32,
                                                   KEY_UCLAMP32};
    if (own == KEY_NONE) return 1'b1;
    if (key == KEY_NONE) return !has_narrow_store || own inside {KEY_BOOLEAN, KEY_ADD32,
                                                               KEY_SCLAMP32, KEY_UCLAMP32};
    return own == key;
  endfunction

  function automatic word_t run_ops(input word_op_t ops[$], input word_t start);
    word_t value;
    word_t next;
    word_t old_value;
    value = start;
    foreach (ops[i]) begin
      void'(atomic_word(ops[i].op, ops[i].size64, ops[i].offset, value, ops[i].operand, '0, next,
                        old_value));
      value = next;
    end
    return value;
  endfunction

  // a composed map is constant when two probes that differ in every lane and bit it keys on
  // give one result: add maps are x + a, boolean maps act per bit and clamps are monotone
  function automatic bit segment_constant(input word_op_t ops[$], input segment_key_e key);
    word_t low;
    word_t high;
    unique case (key)
      KEY_ADD64: begin low = 64'd0; high = 64'd1; end
      KEY_ADD32: begin low = 64'd0; high = 64'h0000_0001_0000_0001; end
      KEY_SCLAMP64: begin low = 64'h8000_0000_0000_0000; high = 64'h7FFF_FFFF_FFFF_FFFF; end
      KEY_SCLAMP32: begin low = 64'h8000_0000_8000_0000; high = 64'h7FFF_FFFF_7FFF_FFFF; end
      default: begin low = 64'd0; high = '1; end
    endcase
    foreach (ops[i]) if (ops[i].op inside {OP_CAS, OP_FADD}) return 1'b0;
    return run_ops(ops, low) == run_ops(ops, high);
  endfunction

  function automatic bit single_is_constant(input req_t request);
    word_op_t ops[$];
    if (!is_combinable_op(request.op)) return 1'b0;
    ops.push_back(word_op_of(request));
    return segment_constant(ops, key_of(ops[0]));
  endfunction

  // a group or chain on a poisoned word, in its order: the value from the last constant
  // segment on, or cleared = 0 when no segment is constant and the word keeps its poison
  function automatic word_t poisoned_group_value(input word_op_t ops[$], input word_t old_word,
                                                 output bit cleared, output int unsigned segments);
    word_op_t current[$];
    segment_key_e key;
    bit narrow;
    int last_constant_start;
    int start;
    cleared = 1'b0;
    segments = 0;
    last_constant_start = -1;
    start = 0;
    key = KEY_NONE;
    narrow = 1'b0;
    for (int i = 0; i <= ops.size(); i++) begin
      bit close;
      close = i == ops.size() || !fits_segment(ops[i], key, narrow);
      if (close && current.size() != 0) begin
        segments++;
        if (segment_constant(current, key)) last_constant_start = start;
        current.delete();
        key = KEY_NONE;
        narrow = 1'b0;
        start = i;
      end
      if (i < ops.size()) begin
        current.push_back(ops[i]);
        if (key == KEY_NONE) key = key_of(ops[i]);
        if (is_narrow_store(ops[i])) narrow = 1'b1;
      end
    end
    if (last_constant_start < 0) return old_word;
    cleared = 1'b1;
    begin
      word_op_t tail[$];
      for (int i = last_constant_start; i < ops.size(); i++) tail.push_back(ops[i]);
      return run_ops(tail, old_word);
    end
  endfunction

  // snoop response data against the line the model expects at the snoop's point
  function automatic bit snoop_line_matches(input line_t seen, input line_t expected,
                                            input string what);
    if (seen !== expected) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        if (seen[64*w+:64] !== expected[64*w+:64]) begin
          $display("  word %0d seen %h expected %h", w, seen[64*w+:64], expected[64*w+:64]);
        end
      end
    end
    check(seen === expected, $sformatf("%s: snoop response data differs from the model", what));
    return seen === expected;
  endfunction

  // transaction-level reference model of the memory seen at the request ports
  class ref_model;
    line_t contents[line_addr_t];
    logic [WordsPerLine-1:0] poison[line_addr_t];
    logic [AddrWidth-1:0] devmem_base;
    logic [AddrWidth-1:0] devmem_size;

    function bit is_device(line_addr_t line_addr);
      logic [AddrWidth-1:0] addr;
      addr = {line_addr, 6'b0};
      return devmem_size != 0 && addr >= devmem_base && addr - devmem_base < devmem_size;
    endfunction

    function line_t read(line_addr_t line_addr);
      if (contents.exists(line_addr)) return contents[line_addr];
      return is_device(line_addr) ? device_store.read(line_addr) : host_store.read(line_addr);
    endfunction

    function logic [WordsPerLine-1:0] poison_of(line_addr_t line_addr);
      if (poison.exists(line_addr)) return poison[line_addr];
      if (is_device(line_addr)) return device_store.is_poisoned(line_addr) ? '1 : '0;
      return host_store.is_poisoned(line_addr) ? '1 : '0;
    endfunction

    // after a reset the memories hold the truth again
    function void forget_cache();
      contents.delete();
      poison.delete();
    endfunction

    function void set_line(line_addr_t line_addr, line_t data, logic [WordsPerLine-1:0] poison_bits);
      contents[line_addr] = data;
      poison[line_addr] = poison_bits;
    endfunction

    function expect_t apply(req_t request);
      expect_t result;
      line_addr_t line_addr;
      line_t line;
      logic [WordsPerLine-1:0] poison_bits;
      int unsigned offset;
      int unsigned word;
      word_t new_word;
      word_t old_value;

      result.status = ST_OK;
      result.data = '0;
      result.known = 1'b1;
      if (request_is_error(request)) begin
        result.status = ST_ERROR;
        return result;
      end

      line_addr = request.addr[AddrWidth-1:LineOffsetWidth];
      line = read(line_addr);
      poison_bits = poison_of(line_addr);
      offset = request.addr[5:0];
      word = offset / 8;

      if (request.op == OP_READ) begin
        result.data = line;
        if (poison_bits != 0) result.status = ST_POISON;
        return result;
      end

      if (request.op == OP_WRITE) begin
        // a partly enabled poisoned word stays poisoned and unchanged
        for (int w = 0; w < WordsPerLine; w++) begin
          logic [7:0] enables;
          enables = request.be[8*w+:8];
          if (poison_bits[w] && enables != 8'hFF) begin
            if (enables != 0) result.status = ST_POISON;
          end else begin
            for (int b = 0; b < 8; b++) begin
              if (enables[b]) line[64*w+8*b+:8] = request.data[64*w+8*b+:8];
            end
            if (enables == 8'hFF) poison_bits[w] = 1'b0;
          end
        end
        set_line(line_addr, line, poison_bits);
        return result;
      end

      result.known = atomic_word(request.op, request.size64, offset % 8,
                                 line[WordWidth*word+:WordWidth], operand_of(request),
                                 compare_of(request), new_word, old_value);
      if (poison_bits[word]) begin
        // a single atomic whose map is constant over the word clears poison
        result.status = ST_POISON;
        if (single_is_constant(request)) begin
          line[WordWidth*word+:WordWidth] = new_word;
          poison_bits[word] = 1'b0;
          set_line(line_addr, line, poison_bits);
        end
        return result;
      end
      if (request.size64) begin
        result.data[8*offset+:64] = old_value;
      end else begin
        result.data[8*offset+:32] = old_value[31:0];
      end
      line[WordWidth*word+:WordWidth] = new_word;
      set_line(line_addr, line, poison_bits);
      return result;
    endfunction
  endclass

  // snoop answer against the model's line; with no data the memory copy must be current
  function automatic string snoop_answer_error(ref_model model, line_addr_t line_addr, bit has_data,
                                               line_t data, bit data_poison);
    line_t expected;
    line_t memory;
    bit memory_poison;
    expected = model.read(line_addr);
    if (has_data) begin
      if (data !== expected) return $sformatf("snoop data of line %h differs from the model", line_addr);
      if (data_poison != (model.poison_of(line_addr) != 0)) begin
        return $sformatf("snoop data of line %h has poison %0d", line_addr, data_poison);
      end
      return "";
    end
    memory = model.is_device(line_addr) ? device_store.read(line_addr) : host_store.read(line_addr);
    memory_poison = model.is_device(line_addr) ? device_store.is_poisoned(line_addr)
                                               : host_store.is_poisoned(line_addr);
    if (memory !== expected || memory_poison != (model.poison_of(line_addr) != 0)) begin
      return $sformatf("snoop of line %h answered without data while memory holds a stale copy", line_addr);
    end
    return "";
  endfunction

  typedef logic [PageAddrWidth-1:0] page_addr_t;

  typedef enum int {
    FLIP_END_DONE,
    FLIP_END_ABORTED,
    FLIP_END_EITHER
  } flip_end_e;

  // page bias, command flip outcomes and the flip counters
  class flip_model;
    bit device_bias[page_addr_t];
    bit snoop_flip_open[page_addr_t];
    bit busy;
    bit to_device;
    page_addr_t page;
    bit needed[int];
    bit acquired_all;
    bit must_abort;
    bit may_abort;
    string abort_cause;
    longint unsigned flips;
    longint unsigned aborts;

    function new();
      clear();
    endfunction

    function void clear();
      device_bias.delete();
      snoop_flip_open.delete();
      busy = 1'b0;
      needed.delete();
      flips = 0;
      aborts = 0;
    endfunction

    function bit bias_of(page_addr_t which);
      return device_bias.exists(which) && device_bias[which];
    endfunction

    function void set_bias(page_addr_t which, bit value);
      device_bias[which] = value;
    endfunction

    // held lists the lines the host records as held writable at the GO write
    function void start(page_addr_t which, bit to_device_in, bit held[LinesPerPage],
                        int unsigned snoops_open);
      busy = 1'b1;
      page = which;
      to_device = to_device_in;
      needed.delete();
      for (int i = 0; i < LinesPerPage; i++) if (!held[i]) needed[i] = 1'b1;
      acquired_all = 1'b0;
      must_abort = 1'b0;
      may_abort = 1'b0;
      abort_cause = "";
      if (to_device && !bias_of(which) && snoops_open != 0) begin
        must_abort = 1'b1;
        abort_cause = "a snoop to the page was open at the GO write";
      end
    endfunction

    function bit in_page(line_addr_t line_addr);
      return line_addr[LineAddrWidth-1:PageOffsetWidth-LineOffsetWidth] == page;
    endfunction

    function bit acquiring();
      return busy && to_device && !bias_of(page);
    endfunction

    // a grant of a line of the page while it is acquired
    function void note_grant(line_addr_t line_addr, bit writable);
      if (!acquiring() || !in_page(line_addr) || !writable) return;
      needed.delete(int'(line_addr[PageOffsetWidth-LineOffsetWidth-1:0]));
      if (needed.size() == 0) acquired_all = 1'b1;
    endfunction

    // a snoop answered, or a held line lost, while the flip runs
    function void note_loss(line_addr_t line_addr, string cause);
      if (!acquiring() || !in_page(line_addr)) return;
      if (!acquired_all) begin
        if (!must_abort) abort_cause = cause;
        must_abort = 1'b1;
      end else begin
        may_abort = 1'b1;
      end
    endfunction

    // a snoop transferred before the end whose answer came after the last grant
    function void note_late_snoop(line_addr_t line_addr);
      if (acquiring() && in_page(line_addr)) may_abort = 1'b1;
    endfunction

    function flip_end_e expected_end();
      if (!acquiring()) return FLIP_END_DONE;
      if (must_abort) return FLIP_END_ABORTED;
      if (may_abort) return FLIP_END_EITHER;
      return FLIP_END_DONE;
    endfunction

    // the status read when BUSY fell; returns the reasons it differs
    function string finish(logic [31:0] status);
      string why;
      flip_end_e expected;
      bit aborted;
      why = "";
      expected = expected_end();
      aborted = status[3];
      if (status[0] || !status[1] || status[2]) why = $sformatf(" status %b", status[3:0]);
      if (expected == FLIP_END_DONE && aborted) why = {why, " ABORTED set with no cause"};
      if (expected == FLIP_END_ABORTED && !aborted) why = {why, " not ABORTED after ", abort_cause};
      if (aborted && !(to_device && !bias_of(page))) why = {why, " ABORTED on a flip that cannot abort"};
      flips++;
      if (aborted) aborts++;
      else device_bias[page] = to_device;
      busy = 1'b0;
      return why;
    endfunction

    // a snoop whose bias check finds a device-bias page flips it to host bias
    function void note_device_snoop(page_addr_t which);
      if (!bias_of(which) || snoop_flip_open.exists(which)) return;
      snoop_flip_open[which] = 1'b1;
    endfunction

    // snoop-started flips end once their walks are done
    function int unsigned snoop_flips_open();
      return snoop_flip_open.size();
    endfunction

    function void end_snoop_flips();
      foreach (snoop_flip_open[which]) begin
        device_bias[which] = 1'b0;
        flips++;
      end
      snoop_flip_open.delete();
    endfunction
  endclass

  // one atomic seen at a port, with the old value it returned
  typedef struct {
    opcode_e op;
    bit size64;
    int unsigned offset;
    word_t operand;
    word_t compare;
    word_t observed;
    status_e status;
    longint unsigned accepted;
  } observed_op_t;

  // finds one serial order per word that explains every returned old value and the final value
  class order_checker;
    observed_op_t ops[MaxPorts][$];
    int unsigned num_ports;
    longint unsigned node_limit;
    longint unsigned nodes;
    // the longest prefix the last search placed, to report where it ran out
    int unsigned deepest;
    word_t deepest_value;
    int unsigned deepest_position[MaxPorts];

    function new(int unsigned ports);
      num_ports = ports;
      node_limit = 64'd4_000_000;
    endfunction

    function void clear();
      for (int p = 0; p < MaxPorts; p++) ops[p].delete();
    endfunction

    // replies are kept in the port's issue order, since a port's responses return in any order
    function void record(int unsigned port, req_t request, status_e status, line_t data,
                         longint unsigned accepted);
      observed_op_t entry;
      int unsigned position;
      entry.op = request.op;
      entry.size64 = request.size64;
      entry.offset = request.addr[2:0];
      entry.operand = operand_of(request);
      entry.compare = compare_of(request);
      entry.observed = request.size64 ? data[8*request.addr[5:0]+:64]
                                      : 64'(data[8*request.addr[5:0]+:32]);
      entry.status = status;
      entry.accepted = accepted;
      position = ops[port].size();
      while (position > 0 && ops[port][position-1].accepted > accepted) position--;
      ops[port].insert(position, entry);
    endfunction

    function int unsigned total();
      int unsigned count;
      count = 0;
      for (int p = 0; p < num_ports; p++) count += ops[p].size();
      return count;
    endfunction

    function bit explains(observed_op_t entry, word_t value, output word_t next);
      word_t old_value;
      void'(atomic_word(entry.op, entry.size64, entry.offset, value, entry.operand,
                        entry.compare, next, old_value));
      return old_value == entry.observed;
    endfunction

    // a value some port's next reply can explain, or the final value once every op is placed
    function bit viable(int unsigned position[MaxPorts], word_t value, int unsigned placed,
                        int unsigned goal, word_t final_value);
      word_t next;
      if (placed == goal) return value == final_value;
      for (int p = 0; p < num_ports; p++) begin
        if (position[p] < ops[p].size() && explains(ops[p][position[p]], value, next)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function word_t state_key(int unsigned position[MaxPorts], word_t value);
      word_t key;
      key = mix64(value);
      for (int p = 0; p < num_ports; p++) key = mix64(key ^ 64'(position[p]) ^ (64'(p) << 40));
      return key;
    endfunction

    // depth-first search with forced steps for ops that leave the word unchanged
    function bit search(word_t initial_value, word_t final_value, output string why);
      int unsigned position[MaxPorts];
      int unsigned frame_port[$];
      word_t frame_value[$];
      bit frame_forced[$];
      bit visited[word_t];
      word_t value;
      word_t next;
      int unsigned goal;
      int unsigned try_from;
      bit expand_only;
      bit stepped;

      for (int p = 0; p < MaxPorts; p++) position[p] = 0;
      for (int p = 0; p < num_ports; p++) begin
        foreach (ops[p][i]) begin
          if (ops[p][i].status != ST_OK) begin
            why = $sformatf("port %0d op %0d has status %0d", p, i, ops[p][i].status);
            return 1'b0;
          end
        end
      end
      goal = total();
      value = initial_value;
      nodes = 0;
      deepest = 0;
      deepest_value = initial_value;
      deepest_position = position;
      try_from = 0;
      expand_only = 1'b0;

      forever begin
        nodes++;
        if (nodes > node_limit) begin
          why = $sformatf("search undecided after %0d nodes", nodes);
          return 1'b0;
        end

        stepped = 1'b0;
        if (frame_port.size() > deepest) begin
          deepest = frame_port.size();
          deepest_value = value;
          deepest_position = position;
        end
        if (!expand_only) begin
          word_t key;
          if (frame_port.size() == goal && value == final_value) begin
            why = "";
            return 1'b1;
          end
          key = state_key(position, value);
          if (frame_port.size() == goal || visited.exists(key)) begin
            stepped = 1'b0;
          end else begin
            visited[key] = 1'b1;
            for (int p = 0; p < num_ports && !stepped; p++) begin
              if (position[p] < ops[p].size() && explains(ops[p][position[p]], value, next)
                  && next == value) begin
                frame_port.push_back(p);
                frame_value.push_back(value);
                frame_forced.push_back(1'b1);
                position[p]++;
                stepped = 1'b1;
              end
            end
            try_from = 0;
            expand_only = !stepped;
          end
          if (stepped) continue;
        end

        if (expand_only) begin
          for (int p = try_from; p < num_ports && !stepped; p++) begin
            bit fits;
            fits = position[p] < ops[p].size() && explains(ops[p][position[p]], value, next);
            if (fits) begin
              position[p]++;
              fits = viable(position, next, frame_port.size() + 1, goal, final_value);
              position[p]--;
            end
            if (fits) begin
              frame_port.push_back(p);
              frame_value.push_back(value);
              frame_forced.push_back(1'b0);
              position[p]++;
              value = next;
              stepped = 1'b1;
            end
          end
          expand_only = 1'b0;
          if (stepped) continue;
        end

        // back up to the last frame with an untried alternative
        begin
          bit resumed;
          resumed = 1'b0;
          while (frame_port.size() != 0 && !resumed) begin
            int unsigned port;
            bit forced;
            port = frame_port.pop_back();
            value = frame_value.pop_back();
            forced = frame_forced.pop_back();
            position[port]--;
            if (!forced) begin
              try_from = port + 1;
              expand_only = 1'b1;
              resumed = 1'b1;
            end
          end
          if (!resumed) begin
            why = $sformatf("no serial order explains the %0d replies and final value %h",
                            goal, final_value);
            return 1'b0;
          end
        end
      end
      return 1'b0;
    endfunction
  endclass

  // counters as the register map defines them, from the requests the ports accepted
  class counter_model;
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned atomics;
    longint unsigned entries;
    longint unsigned group[MaxPorts+1];
    longint unsigned ecc_ce;
    longint unsigned ecc_ue;
    longint unsigned flips;
    longint unsigned open_cycle;
    int unsigned open_words[logic [AddrWidth-1:0]];

    function new();
      clear();
    endfunction

    function void clear();
      reads = 0;
      writes = 0;
      atomics = 0;
      entries = 0;
      foreach (group[n]) group[n] = 0;
      ecc_ce = 0;
      ecc_ue = 0;
      flips = 0;
      open_cycle = '1;
      open_words.delete();
    endfunction

    // same-word combinable atomics accepted in one cycle form one bank queue entry
    function void close_cycle();
      foreach (open_words[word]) begin
        int unsigned size;
        size = open_words[word];
        if (size > MaxPorts) size = MaxPorts;
        group[size]++;
        entries++;
      end
      open_words.delete();
    endfunction

    function void note_request(req_t request, longint unsigned when);
      if (when != open_cycle) close_cycle();
      open_cycle = when;
      if (request_is_error(request)) return;
      if (request.op == OP_READ) begin
        reads++;
        entries++;
      end else if (request.op == OP_WRITE) begin
        writes++;
        entries++;
      end else begin
        atomics++;
        if (is_combinable_op(request.op)) begin
          logic [AddrWidth-1:0] word;
          word = {request.addr[AddrWidth-1:3], 3'b0};
          if (open_words.exists(word)) open_words[word]++;
          else open_words[word] = 1;
        end else begin
          entries++;
        end
      end
    endfunction

    function longint unsigned combinable();
      longint unsigned total;
      total = 0;
      for (int n = 1; n <= MaxPorts; n++) total += 64'(n) * group[n];
      return total;
    endfunction
  endclass

  // chain histogram bucket of a fill with the given number of chained atomics
  function automatic int chain_bucket(input int unsigned length);
    /*verilator no_inline_task*/
    if (length == 0) return -1;
    if (length == 1) return 0;
    if (length < 4) return 1;
    if (length < 8) return 2;
    if (length < 16) return 3;
    return 4;
  endfunction

  // one expected error record; a field with its known bit clear is not compared
  typedef struct {
    err_type_e kind;
    int unsigned bank;
    int unsigned set;
    int unsigned way;
    int unsigned word;
    int unsigned syndrome;
    bit bank_known;
    bit set_known;
    bit way_known;
    bit word_known;
    bit syndrome_known;
  } err_expect_t;

  // the error log: a FIFO of 16 records that drops on full and sets the overflow flag
  class err_log_model;
    localparam int unsigned Depth = 16;
    err_expect_t records[$];
    bit overflow;

    function void clear();
      records.delete();
      overflow = 1'b0;
    endfunction

    function void push(err_expect_t record);
      if (records.size() >= Depth) overflow = 1'b1;
      else records.push_back(record);
    endfunction

    // compares one read record, returns the reasons it differs
    function string compare(logic [31:0] record0, logic [31:0] record1);
      err_expect_t head;
      string why;
      why = "";
      if (records.size() == 0) begin
        if (record0 != 0 || record1 != 0) why = $sformatf("log should be empty, reads %h %h", record0, record1);
        return why;
      end
      head = records[0];
      if (!record0[31]) why = {why, " VALID clear"};
      if (record0[2:0] != head.kind) why = {why, $sformatf(" TYPE %0d, expected %0d", record0[2:0], head.kind)};
      if (head.bank_known && record0[7:4] != 4'(head.bank)) begin
        why = {why, $sformatf(" BANK %0d, expected %0d", record0[7:4], head.bank)};
      end
      if (head.way_known && record0[11:8] != 4'(head.way)) begin
        why = {why, $sformatf(" WAY %0d, expected %0d", record0[11:8], head.way)};
      end
      if (head.word_known && record0[14:12] != 3'(head.word)) begin
        why = {why, $sformatf(" WORD %0d, expected %0d", record0[14:12], head.word)};
      end
      if (head.set_known && record0[23:16] != 8'(head.set)) begin
        why = {why, $sformatf(" SET %0d, expected %0d", record0[23:16], head.set)};
      end
      if (head.syndrome_known && record1[7:0] != 8'(head.syndrome)) begin
        why = {why, $sformatf(" SYNDROME %h, expected %h", record1[7:0], head.syndrome)};
      end
      return why;
    endfunction

    function void pop();
      if (records.size() != 0) void'(records.pop_front());
    endfunction
  endclass

endpackage
