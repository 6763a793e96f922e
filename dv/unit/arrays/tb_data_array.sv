// testbench helpers take int arguments and use only their low bits
/* verilator lint_off UNUSEDSIGNAL */
module tb_data_array
  import ntw_pkg::*;
#(
    parameter int unsigned Build = 0
);

  // builds 2 to 4 are the formal configuration at 4, 2 and 1 sets
  function automatic cfg_t build_cfg();
    cfg_t cfg;
    cfg = CfgLarge;
    if (Build == 1) begin
      cfg = CfgSmall;
    end else if (Build >= 2) begin
      cfg = CfgFormal;
      cfg.num_sets = 4 >> (Build - 2);
    end
    return cfg;
  endfunction

  localparam cfg_t Cfg = build_cfg();
  localparam int unsigned Ways = Cfg.num_ways;
  localparam int unsigned Sets = Cfg.num_sets;
  localparam int unsigned Lines = Sets * Ways;
  localparam int unsigned SubArrays = (Sets < 4) ? Sets : 4;
  localparam int unsigned ReadStage = 2;
  localparam int unsigned WriteStage = 6;

  typedef enum int {
    CLEAN,
    SINGLE,
    DOUBLE
  } corruption_e;

  typedef struct {
    int line;
    bit read;
    bit write;
    logic [WordsPerLine-1:0] mask;
    logic [DataWidth-1:0] data;
    logic [WordsPerLine-1:0] poison;
    logic [WordsPerLine*CodeWordWidth-1:0] flip;
  } op_t;

  typedef struct {
    int due;
    int line;
    logic [WordWidth-1:0] data[WordsPerLine];
    bit poison[WordsPerLine];
    corruption_e corruption[WordsPerLine];
  } read_expect_t;

  logic clk;
  logic rst_n;
  logic s1_op_valid;
  logic [SetIdxWidth-1:0] s1_set;
  logic s2_op_valid;
  logic s2_rd_valid;
  logic [SetIdxWidth-1:0] s2_rd_set;
  logic [WayIdxWidth-1:0] s2_rd_way;
  logic s4_rd_valid;
  logic [DataWidth-1:0] s4_rd_data;
  logic [WordsPerLine-1:0] s4_rd_ce;
  logic [WordsPerLine-1:0] s4_rd_ue;
  logic [WordsPerLine-1:0][EccWidth-1:0] s4_rd_syndrome;
  logic [WordsPerLine-1:0] s4_rd_poison;
  logic wr_valid;
  logic [SetIdxWidth-1:0] wr_set;
  logic [WayIdxWidth-1:0] wr_way;
  logic [WordsPerLine-1:0] wr_word_mask;
  logic [DataWidth-1:0] wr_data;
  logic [WordsPerLine-1:0] wr_poison;
  logic wb_almost_full;

  ntw_data_array #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s1_op_valid(s1_op_valid),
      .s1_set(s1_set),
      .s2_op_valid(s2_op_valid),
      .s2_rd_valid(s2_rd_valid),
      .s2_rd_set(s2_rd_set),
      .s2_rd_way(s2_rd_way),
      .s4_rd_valid(s4_rd_valid),
      .s4_rd_data(s4_rd_data),
      .s4_rd_ce(s4_rd_ce),
      .s4_rd_ue(s4_rd_ue),
      .s4_rd_syndrome(s4_rd_syndrome),
      .s4_rd_poison(s4_rd_poison),
      .wr_valid(wr_valid),
      .wr_set(wr_set),
      .wr_way(wr_way),
      .wr_word_mask(wr_word_mask),
      .wr_data(wr_data),
      .wr_poison(wr_poison),
      .wb_almost_full(wb_almost_full)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // reference memory
  logic [WordWidth-1:0] truth[Lines][WordsPerLine];
  bit truth_poison[Lines][WordsPerLine];
  corruption_e corruption[Lines][WordsPerLine];
  op_t pipeline[$];
  int pipeline_issue[$];
  read_expect_t reads[$];
  bit pending_valid;
  int pending_line;
  bit code_forced;
  logic [WordsPerLine*CodeWordWidth-1:0] corrupted_code;
  logic [WordsPerLine*CodeWordWidth-1:0] pending_flip;
  int cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned hold_cycles;
  int unsigned measured_cycles;
  int unsigned singles;
  int unsigned doubles;
  int unsigned poison_words;
  int unsigned forwarded_reads;
  int unsigned retenancy_cases;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int line_set(input int line);
    return line / Ways;
  endfunction

  function automatic int line_way(input int line);
    return line % Ways;
  endfunction


  task automatic check_read(input read_expect_t expected);
    check(s4_rd_valid, "s4_rd_valid missing");
    for (int word = 0; word < WordsPerLine; word++) begin
      logic [WordWidth-1:0] data = s4_rd_data[word*WordWidth+:WordWidth];
      string where = $sformatf("line %0d word %0d", expected.line, word);
      unique case (expected.corruption[word])
        CLEAN: begin
          check(s4_rd_poison[word] == expected.poison[word], {where, " poison"});
          check(!s4_rd_ce[word] && !s4_rd_ue[word], {where, " error flagged"});
          check(data == expected.data[word], $sformatf(
                "%s data %h expected %h", where, data, expected.data[word]));
          if (!expected.poison[word]) check(s4_rd_syndrome[word] == '0, {where, " syndrome"});
        end
        SINGLE: begin
          if (expected.poison[word]) begin
            // a poisoned word with one more flip still reads as poison or uncorrectable
            check(!s4_rd_ce[word] && (s4_rd_ue[word] || s4_rd_poison[word]), {
                  where, " poisoned flip"});
          end else begin
            check(s4_rd_ce[word] && !s4_rd_ue[word] && !s4_rd_poison[word], {where, " ce"});
            check(s4_rd_syndrome[word][EccWidth-1], {where, " ce syndrome"});
            check(data == expected.data[word], {where, " corrected data"});
          end
        end
        default: begin
          check(s4_rd_ue[word] && !s4_rd_ce[word] && !s4_rd_poison[word], {where, " ue"});
          check(s4_rd_syndrome[word] != '0 && !s4_rd_syndrome[word][EccWidth-1], {
                where, " ue syndrome"});
        end
      endcase
    end
  endtask

  task automatic idle_inputs();
    s1_op_valid = 1'b0;
    s1_set = '0;
    s2_op_valid = 1'b0;
    s2_rd_valid = 1'b0;
    s2_rd_set = '0;
    s2_rd_way = '0;
    wr_valid = 1'b0;
    wr_set = '0;
    wr_way = '0;
    wr_word_mask = '0;
    wr_data = '0;
    wr_poison = '0;
  endtask

  function automatic op_t random_op(input int line, input int write_percent,
                                    input int poison_percent);
    op_t op;
    op.line  = line;
    op.read  = ($urandom_range(4) != 0);
    op.write = ($urandom_range(99) < write_percent) || !op.read;
    op.mask  = WordsPerLine'($urandom);
    op.flip  = '0;
    if ($urandom_range(3) == 0) op.mask = '1;
    if (op.mask == '0) op.mask = 8'h01;
    for (int word = 0; word < WordsPerLine; word++) begin
      op.data[word*WordWidth+:WordWidth] = {$urandom, $urandom};
      op.poison[word] = ($urandom_range(99) < poison_percent);
    end
    return op;
  endfunction

  // one cycle of the bank: s0 issue unless held, reads at s2, writes at s6
  task automatic bank_cycle(input bit issue, input op_t op);
    read_expect_t expected;
    if (pending_flip != '0) begin
      corrupted_code = dut.staged_code ^ pending_flip;
      force dut.staged_code = corrupted_code;
      code_forced  = 1'b1;
      pending_flip = '0;
    end
    // write from s6
    if (pipeline.size() != 0 && pipeline_issue[0] == cycle - int'(WriteStage)) begin
      op_t done = pipeline.pop_front();
      void'(pipeline_issue.pop_front());
      if (done.write) begin
        wr_valid = 1'b1;
        wr_set = SetIdxWidth'(line_set(done.line));
        wr_way = WayIdxWidth'(line_way(done.line));
        wr_word_mask = done.mask;
        wr_data = done.data;
        wr_poison = done.poison;
        for (int word = 0; word < WordsPerLine; word++) begin
          if (done.mask[word]) begin
            truth[done.line][word] = done.data[word*WordWidth+:WordWidth];
            truth_poison[done.line][word] = done.poison[word];
            unique case ($countones(
                done.flip[word*CodeWordWidth+:CodeWordWidth]
            ))
              0: corruption[done.line][word] = CLEAN;
              1: corruption[done.line][word] = SINGLE;
              default: corruption[done.line][word] = DOUBLE;
            endcase
          end
        end
        // test-only backdoor: flip bits of the encoded write on its way into the array, in the
        // next cycle, when the write is staged and encoded
        pending_flip = done.flip;
      end
    end

    // the read issued last cycle is in s3 now and sees every write so far
    if (pending_valid) begin
      expected.due  = cycle + 1;
      expected.line = pending_line;
      for (int word = 0; word < WordsPerLine; word++) begin
        expected.data[word] = truth[pending_line][word];
        expected.poison[word] = truth_poison[pending_line][word];
        expected.corruption[word] = corruption[pending_line][word];
      end
      reads.push_back(expected);
    end
    pending_valid = 1'b0;

    // s2 operation, which reserves its sub-array, and its read; the s1 operation's set
    foreach (pipeline[idx]) begin
      if (pipeline_issue[idx] == cycle - 1) begin
        s1_op_valid = 1'b1;
        s1_set = SetIdxWidth'(line_set(pipeline[idx].line));
      end
      if (pipeline_issue[idx] == cycle - int'(ReadStage)) begin
        s2_op_valid = 1'b1;
        s2_rd_set = SetIdxWidth'(line_set(pipeline[idx].line));
        s2_rd_way = WayIdxWidth'(line_way(pipeline[idx].line));
      end
      if (pipeline_issue[idx] == cycle - int'(ReadStage) && pipeline[idx].read) begin
        s2_rd_valid = 1'b1;
        pending_valid = 1'b1;
        pending_line = pipeline[idx].line;
        foreach (pipeline[older]) begin
          if (older < idx && pipeline[older].line == pipeline[idx].line && pipeline[older].write)
            forwarded_reads++;
        end
      end
    end

    // s0 issue, held while the write buffer is nearly full
    if (issue && !wb_almost_full) begin
      pipeline.push_back(op);
      pipeline_issue.push_back(cycle);
    end
    if (issue && wb_almost_full) hold_cycles++;

    @(negedge clk);
    if (code_forced) begin
      release dut.staged_code;
      code_forced = 1'b0;
    end
    cycle++;
    idle_inputs();
    if (reads.size() != 0 && reads[0].due == cycle) begin
      check_read(reads.pop_front());
      reads_checked++;
    end else begin
      check(!s4_rd_valid, "unexpected s4_rd_valid");
    end
  endtask

  // issue that is never dropped by the hold
  task automatic issue_held(input op_t op);
    op_t none;
    none = random_op(0, 0, 0);
    while (wb_almost_full) bank_cycle(1'b0, none);
    bank_cycle(1'b1, op);
  endtask

  task automatic quiesce();
    op_t none;
    none = random_op(0, 0, 0);
    repeat (WriteStage + 12) bank_cycle(1'b0, none);
    check(dut.wb_valid_q == '0, "write buffer did not drain");
  endtask

  initial begin
    int hot_lines[8];
    int unsigned uniform_holds;
    int unsigned write_holds;
    checks = 0;
    errors = 0;
    cycle = 0;
    reads_checked = 0;
    hold_cycles = 0;
    singles = 0;
    doubles = 0;
    poison_words = 0;
    forwarded_reads = 0;
    retenancy_cases = 0;
    pending_valid = 1'b0;
    code_forced = 1'b0;
    pending_flip = '0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // every line written once through the bank path
    for (int line = 0; line < Lines; line++) begin
      automatic op_t op = random_op(line, 100, 0);
      op.read = 1'b0;
      op.mask = '1;
      issue_held(op);
    end
    quiesce();

    // hot lines: three share sub-array 0, the others spread; below 9 sets they wrap
    hot_lines = '{
        0,
        (4 * Ways + 3) % Lines,
        (8 * Ways + 5) % Lines,
        (Ways + 1) % Lines,
        (2 * Ways + 2) % Lines,
        (3 * Ways + 7) % Lines,
        (5 * Ways) % Lines,
        Ways - 1
    };
    repeat (20000) begin
      bank_cycle(1'b1, random_op(hot_lines[$urandom_range(7)], 70, 5));
    end
    quiesce();

    // distinct lines of one sub-array fill the buffer and raise the hold
    repeat (10000) begin
      automatic int set = SubArrays * $urandom_range(Sets / SubArrays - 1);
      bank_cycle(1'b1, random_op(set * Ways + $urandom_range(Ways - 1), 90, 2));
    end
    quiesce();

    // uniform random, hold measured
    uniform_holds = hold_cycles;
    repeat (20000) begin
      bank_cycle(1'b1, random_op($urandom_range(Lines - 1), 50, 1));
    end
    uniform_holds = hold_cycles - uniform_holds;
    quiesce();

    // uniform random write hits, each a read and a write of its line, hold measured
    write_holds = hold_cycles;
    repeat (20000) begin
      automatic op_t op = random_op($urandom_range(Lines - 1), 100, 0);
      op.read = 1'b1;
      bank_cycle(1'b1, op);
    end
    write_holds = hold_cycles - write_holds;
    quiesce();

    // A partial write of a line's old tenant followed at once by the full-line write of its new
    // tenant, while reads of the same sub-array keep both in the staged register and the buffer.
    // Reads at every distance behind the two writes, and one at rest, must see the new tenant.
    repeat (200) begin
      automatic int line = $urandom_range(Lines - 1);
      automatic int neighbour = ((line_set(line) + SubArrays) % Sets) * Ways
          + $urandom_range(Ways - 1);
      automatic op_t op = random_op(line, 100, 5);
      op.read = ($urandom_range(1) == 0);
      if (op.mask == '1) op.mask = 8'h5a;
      issue_held(op);
      op = random_op(line, 100, 0);
      op.read = 1'b0;
      op.mask = '1;
      issue_held(op);
      repeat ($urandom_range(12)) begin
        op = random_op(($urandom_range(1) == 0) ? line : neighbour, 0, 0);
        op.read = 1'b1;
        op.write = 1'b0;
        bank_cycle(1'b1, op);
      end
      quiesce();
      op = random_op(line, 0, 0);
      op.read = 1'b1;
      op.write = 1'b0;
      bank_cycle(1'b1, op);
      quiesce();
      retenancy_cases++;
    end

    // injected errors and poison on lines at rest
    repeat (400) begin
      automatic int  line = $urandom_range(Lines - 1);
      automatic op_t op = random_op(line, 100, 25);
      op.read = 1'b0;
      op.mask = '1;
      for (int word = 0; word < WordsPerLine; word++) begin
        automatic int kind = $urandom_range(3);
        automatic int first = $urandom_range(CodeWordWidth - 1);
        automatic int second = (first + 1 + $urandom_range(CodeWordWidth - 2)) % CodeWordWidth;
        if (op.poison[word]) poison_words++;
        if (kind == 1) begin
          op.flip[word*CodeWordWidth+first] = 1'b1;
          singles++;
        end else if (kind == 2 && !op.poison[word]) begin
          op.flip[word*CodeWordWidth+first]  = 1'b1;
          op.flip[word*CodeWordWidth+second] = 1'b1;
          doubles++;
        end
      end
      bank_cycle(1'b1, op);
      quiesce();
      op = random_op(line, 0, 0);
      op.read = 1'b1;
      op.write = 1'b0;
      bank_cycle(1'b1, op);
      // scrub by a full-line write, as the bank does after a corrected read
      op = random_op(line, 100, 0);
      op.mask = '1;
      bank_cycle(1'b1, op);
      quiesce();
    end

    $display("RESULT build %0d checks %0d reads %0d forwarded from writes in flight %0d", Build,
             checks, reads_checked, forwarded_reads);
    $display("RESULT line rewritten by a new tenant behind a partial write: %0d cases",
             retenancy_cases);
    $display("RESULT injected single %0d double %0d poisoned words %0d", singles, doubles,
             poison_words);
    $display("RESULT s0 hold %0d of 20000 cycles in uniform random traffic, %0d in all",
             uniform_holds, hold_cycles);
    $display("RESULT s0 issue rate of uniform random write hits %0.3f",
             1.0 - real'(write_holds) / 20000.0);
    check(reads.size() == 0, "reads outstanding");
    if (errors == 0 && checks > 0 && reads_checked > 10000 && singles > 100 && doubles > 100
        && poison_words > 100 && forwarded_reads > 1000 && hold_cycles > 0
        && retenancy_cases == 200) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
