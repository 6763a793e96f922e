// testbench helpers take int arguments and use only their low bits
/* verilator lint_off UNUSEDSIGNAL */
module tb_tag_pipe
  import ntw_pkg::*;
#(
    parameter int unsigned Build = 0
);

  localparam cfg_t Cfg = (Build == 1) ? CfgSmall : CfgLarge;
  localparam int unsigned Ways = Cfg.num_ways;
  localparam int unsigned Sets = Cfg.num_sets;
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned TagWidth = line_tag_width(Cfg);
  localparam int unsigned EntryWidth = TagWidth + StateWidth;
  localparam int unsigned CheckWidth = secded_hamming_bits(EntryWidth) + 1;
  localparam int unsigned CodeWidth = EntryWidth + CheckWidth;
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned PageSetLow = LineOffsetWidth - BankBits;
  localparam int unsigned PageTagShift = SetIdxWidth + BankBits
      - (PageOffsetWidth - LineOffsetWidth);

  typedef enum int {
    CLEAN,
    SINGLE,
    DOUBLE
  } corruption_e;

  typedef struct {
    bit valid;
    int set;
    logic [TagWidth-1:0] tag;
    line_state_e state[Ways];
    logic [TagWidth-1:0] way_tag[Ways];
    corruption_e corruption[Ways];
    logic [Ways-2:0] plru;
  } lookup_t;

  logic clk;
  logic rst_n;
  logic sweep_done;
  logic s1_valid;
  logic [SetIdxWidth-1:0] s1_set;
  logic [TagWidth-1:0] s1_tag;
  logic s2_valid;
  line_state_e [Ways-1:0] s2_way_state;
  logic [Ways-1:0][TagWidth-1:0] s2_way_tag;
  logic [Ways-1:0] s2_way_ce;
  logic [Ways-1:0] s2_way_ue;
  logic [Ways-1:0][CheckWidth-1:0] s2_way_syndrome;
  logic s2_hit;
  logic [WayIdxWidth-1:0] s2_hit_way;
  line_state_e s2_hit_state;
  logic s2_error_valid;
  logic s2_error_uncorrectable;
  logic [WayIdxWidth-1:0] s2_error_way;
  logic [CheckWidth-1:0] s2_error_syndrome;
  logic [Ways-1:0] s2_pending_ways;
  logic flip_protect;
  logic [PageAddrWidth-1:0] flip_page;
  logic [Ways-1:0] s2_protect_ways;
  logic s2_victim_valid;
  logic [WayIdxWidth-1:0] s2_victim_way;
  logic [TagWidth-1:0] s2_victim_tag;
  line_state_e s2_victim_state;
  logic s2_touch_valid;
  logic [WayIdxWidth-1:0] s2_touch_way;
  logic wr_valid;
  logic [SetIdxWidth-1:0] wr_set;
  logic [WayIdxWidth-1:0] wr_way;
  logic [TagWidth-1:0] wr_tag;
  line_state_e wr_state;

  ntw_tag_pipe #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .s1_valid(s1_valid),
      .s1_set(s1_set),
      .s1_tag(s1_tag),
      .s2_valid(s2_valid),
      .s2_way_state(s2_way_state),
      .s2_way_tag(s2_way_tag),
      .s2_way_ce(s2_way_ce),
      .s2_way_ue(s2_way_ue),
      .s2_way_syndrome(s2_way_syndrome),
      .s2_hit(s2_hit),
      .s2_hit_way(s2_hit_way),
      .s2_hit_state(s2_hit_state),
      .s2_error_valid(s2_error_valid),
      .s2_error_uncorrectable(s2_error_uncorrectable),
      .s2_error_way(s2_error_way),
      .s2_error_syndrome(s2_error_syndrome),
      .flip_protect(flip_protect),
      .flip_page(flip_page),
      .s2_protect_ways(s2_protect_ways),
      .s2_pending_ways(s2_pending_ways),
      .s2_victim_valid(s2_victim_valid),
      .s2_victim_way(s2_victim_way),
      .s2_victim_tag(s2_victim_tag),
      .s2_victim_state(s2_victim_state),
      .s2_touch_valid(s2_touch_valid),
      .s2_touch_way(s2_touch_way),
      .wr_valid(wr_valid),
      .wr_set(wr_set),
      .wr_way(wr_way),
      .wr_tag(wr_tag),
      .wr_state(wr_state)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // reference state
  line_state_e truth_state[Sets][Ways];
  logic [TagWidth-1:0] truth_tag[Sets][Ways];
  corruption_e corruption[Sets][Ways];
  int last_write[Sets][Ways];
  int corrupt_from[Sets][Ways];
  int corrupt_until[Sets][Ways];
  int scrub_set;
  int scrub_way;
  int scrub_cycle;
  corruption_e scrub_kind;
  int report_set;
  int report_way;
  logic [Ways-2:0] plru[Sets];
  lookup_t at_s2;
  int cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned hits;
  int unsigned bypassed;
  int unsigned singles;
  int unsigned doubles;
  int unsigned pending_victims;
  int unsigned plru_victims;
  int unsigned corrected_hits;
  int unsigned reports;
  int unsigned shadowed;
  int unsigned protected_ways;
  bit protect_prev;
  logic [PageAddrWidth-1:0] page_prev;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // tree walk written recursively over way ranges; bit set means the victim is on the right
  function automatic int plru_pick(input logic [Ways-2:0] bits, input logic [Ways-1:0] eligible,
                                   input int node, input int low, input int size);
    int half = size / 2;
    bit left_ok = 1'b0;
    bit right_ok = 1'b0;
    if (size == 1) return low;
    for (int way = low; way < low + half; way++) left_ok |= eligible[way];
    for (int way = low + half; way < low + size; way++) right_ok |= eligible[way];
    if ((bits[node] && right_ok) || !left_ok) begin
      return plru_pick(bits, eligible, 2 * node + 2, low + half, half);
    end
    return plru_pick(bits, eligible, 2 * node + 1, low, half);
  endfunction

  function automatic logic [Ways-2:0] plru_update(input logic [Ways-2:0] bits, input int way);
    int node = 0;
    int low = 0;
    int size = Ways;
    while (size > 1) begin
      int half = size / 2;
      bit right = (way >= low + half);
      bits[node] = !right;
      node = 2 * node + 1 + int'(right);
      if (right) low += half;
      size = half;
    end
    return bits;
  endfunction

  // test-only backdoor: flip code word bits of the write stage at the tag ram's write data port,
  // a cycle after the flip is chosen
  logic [CodeWidth-1:0] inject_flip[2];
  int inject_cycle[2];
  int inject_way[2];
  bit inject_forced;

  task automatic inject_step();
    logic [Ways*CodeWidth-1:0] corrupted;
    if (inject_forced) begin
      release dut.u_tag_ram.write_data;
      inject_forced = 1'b0;
    end
    if (inject_cycle[cycle%2] == cycle) begin
      corrupted = dut.ram_write_row
          ^ ((Ways * CodeWidth)'(inject_flip[cycle%2]) << (inject_way[cycle%2] * CodeWidth));
      force dut.u_tag_ram.write_data = corrupted;
      inject_forced = 1'b1;
    end
  endtask

  task automatic idle_inputs();
    s1_valid = 1'b0;
    s1_set = '0;
    s1_tag = '0;
    s2_pending_ways = '0;
    s2_touch_valid = 1'b0;
    s2_touch_way = '0;
    wr_valid = 1'b0;
    wr_set = '0;
    wr_way = '0;
    wr_tag = '0;
    wr_state = LS_I;
  endtask

  task automatic check_s2(output int hit_way);
    int expected_hit = -1;
    int expected_report = -1;
    logic [Ways-1:0] eligible;
    logic [Ways-1:0] invalid_eligible;
    logic [Ways-1:0] expected_protect;
    int expected_victim;
    hit_way = -1;
    report_set = -1;
    check(s2_valid == at_s2.valid, "s2_valid");
    if (!at_s2.valid) begin
      check(!s2_error_valid, "error report without a lookup");
      return;
    end
    for (int way = 0; way < Ways; way++) begin
      line_state_e state = at_s2.state[way];
      if (at_s2.corruption[way] == DOUBLE) state = LS_I;
      check(s2_way_state[way] == state, $sformatf(
            "set %0d way %0d state %s expected %s",
            at_s2.set,
            way,
            s2_way_state[way].name(),
            state.name()
            ));
      if (at_s2.corruption[way] != DOUBLE) begin
        check(s2_way_tag[way] == at_s2.way_tag[way], $sformatf("way %0d tag", way));
      end
      check(s2_way_ce[way] == (at_s2.corruption[way] == SINGLE), $sformatf("way %0d ce", way));
      check(s2_way_ue[way] == (at_s2.corruption[way] == DOUBLE), $sformatf("way %0d ue", way));
      check((s2_way_syndrome[way] != '0) == (at_s2.corruption[way] != CLEAN), $sformatf(
            "way %0d syndrome", way));
      if (state != LS_I && at_s2.way_tag[way] == at_s2.tag) expected_hit = way;

      // the scrub of the lookup ahead, on this set, already fixes its way
      if (at_s2.corruption[way] != CLEAN && expected_report < 0) begin
        if (scrub_cycle == cycle - 1 && scrub_set == at_s2.set && scrub_way == way) begin
          shadowed++;
        end else begin
          expected_report = way;
        end
      end
    end

    // the hit is decided on the corrected entries
    check(s2_hit == (expected_hit >= 0), $sformatf(
          "set %0d hit %0d expected way %0d", at_s2.set, s2_hit, expected_hit));
    if (expected_hit >= 0) begin
      hits++;
      if (at_s2.corruption[expected_hit] == SINGLE) corrected_hits++;
      check(int'(s2_hit_way) == expected_hit, "hit way");
      check(s2_hit_state == at_s2.state[expected_hit], "hit state");
      hit_way = expected_hit;
    end

    // one error reported per lookup, and that way is scrubbed
    check(s2_error_valid == (expected_report >= 0), $sformatf(
          "set %0d error report %0d expected way %0d", at_s2.set, s2_error_valid,
          expected_report));
    if (expected_report >= 0) begin
      reports++;
      check(int'(s2_error_way) == expected_report, $sformatf(
            "error way %0d expected %0d", s2_error_way, expected_report));
      check(s2_error_uncorrectable == (at_s2.corruption[expected_report] == DOUBLE),
            "error kind");
      check(s2_error_syndrome == s2_way_syndrome[expected_report] && s2_error_syndrome != '0,
            "error syndrome");
      report_set = at_s2.set;
      report_way = expected_report;
    end
    // the flip page takes effect a cycle after it is driven
    expected_protect = '0;
    for (int way = 0; way < Ways; way++) begin
      expected_protect[way] = protect_prev
          && ((at_s2.set >> PageSetLow) == int'(page_prev[SetIdxWidth-PageSetLow-1:0]))
          && at_s2.state[way] != LS_I && at_s2.corruption[way] != DOUBLE
          && at_s2.way_tag[way] == TagWidth'(page_prev >> PageTagShift);
    end
    check(s2_protect_ways == expected_protect, $sformatf(
          "set %0d protected ways %b expected %b", at_s2.set, s2_protect_ways, expected_protect));
    protected_ways += $countones(expected_protect);
    eligible = ~(s2_pending_ways | expected_protect);
    invalid_eligible = '0;
    for (int way = 0; way < Ways; way++) begin
      invalid_eligible[way] = eligible[way] && (at_s2.state[way] == LS_I
                                                || at_s2.corruption[way] == DOUBLE);
    end
    expected_victim = -1;
    for (int way = Ways - 1; way >= 0; way--) if (invalid_eligible[way]) expected_victim = way;
    if (expected_victim < 0 && eligible != '0) begin
      expected_victim = plru_pick(at_s2.plru, eligible, 0, 0, Ways);
      plru_victims++;
      if ((s2_pending_ways | expected_protect) != '0) pending_victims++;
    end
    check(s2_victim_valid == (eligible != '0), "victim valid");
    if (eligible != '0) begin
      check(int'(s2_victim_way) == expected_victim, $sformatf(
            "set %0d victim %0d expected %0d pending %b",
            at_s2.set,
            s2_victim_way,
            expected_victim,
            s2_pending_ways
            ));
      if (at_s2.corruption[expected_victim] != DOUBLE) begin
        check(s2_victim_tag == at_s2.way_tag[expected_victim], "victim tag");
      end
      check(
          s2_victim_state == ((at_s2.corruption[expected_victim] == DOUBLE) ? LS_I
                                : at_s2.state[expected_victim]),
          "victim state");
    end
  endtask

  // one cycle of traffic over the first set_span sets
  task automatic traffic_cycle(input int set_span, input int write_percent,
                               input int inject_percent);
    int hit_way;
    int set;
    int way;
    bit valid_tag;
    logic [TagWidth-1:0] tag;
    inject_step();

    // flip page: moved only while protection was off in the last cycle, as the tracker does
    protect_prev = flip_protect;
    page_prev = flip_page;
    if (!protect_prev && $urandom_range(3) == 0) begin
      flip_page = (PageAddrWidth'($urandom_range(2 * Ways)) << PageTagShift)
          | PageAddrWidth'($urandom_range(set_span - 1) >> PageSetLow);
    end
    if ($urandom_range(15) == 0) flip_protect = !flip_protect;

    // s2 side: pending ways and touch for the lookup now in s2
    if (at_s2.valid) begin
      s2_pending_ways = ($urandom_range(3) == 0) ? Ways'({$urandom}) : '0;
      // hide the invalid ways at times so that the tree walk decides
      if ($urandom_range(1) == 0) begin
        for (int other = 0; other < Ways; other++) begin
          if (at_s2.state[other] == LS_I || at_s2.corruption[other] == DOUBLE)
            s2_pending_ways[other] = 1'b1;
        end
      end
      if ($urandom_range(15) == 0) s2_pending_ways = '1;
    end
    #1;
    check_s2(hit_way);
    if (report_set >= 0) begin
      corrupt_until[report_set][report_way] = cycle + 1;
      scrub_kind = corruption[report_set][report_way];
      if (scrub_kind == DOUBLE) begin
        truth_state[report_set][report_way] = LS_I;
        truth_tag[report_set][report_way] = '0;
      end
      corruption[report_set][report_way] = CLEAN;
      scrub_set = report_set;
      scrub_way = report_way;
      scrub_cycle = cycle;
    end
    if (at_s2.valid && $urandom_range(3) != 0) begin
      s2_touch_valid = 1'b1;
      s2_touch_way   = WayIdxWidth'((hit_way >= 0) ? hit_way : $urandom_range(Ways - 1));
    end

    // state write, never a second valid copy of a tag in one set
    if ($urandom_range(99) < write_percent) begin
      set = $urandom_range(set_span - 1);
      // a write beside a scrub goes to the lookup's set, as the bank's writes do
      if (report_set >= 0) set = report_set;
      way = $urandom_range(Ways - 1);
      tag = TagWidth'($urandom_range(2 * Ways));
      if ($urandom_range(7) == 0) tag = {$urandom};
      valid_tag = 1'b1;
      for (int other = 0; other < Ways; other++) begin
        if (other != way && truth_state[set][other] != LS_I && truth_tag[set][other] == tag)
          valid_tag = 1'b0;
      end
      wr_valid = 1'b1;
      wr_set = SetIdxWidth'(set);
      wr_way = WayIdxWidth'(way);
      wr_tag = tag;
      wr_state = valid_tag ? line_state_e'($urandom_range(5)) : LS_I;
      truth_state[set][way] = wr_state;
      truth_tag[set][way] = tag;
      corruption[set][way] = CLEAN;
      corrupt_until[set][way] = cycle;
      last_write[set][way] = cycle;
      // the flipped code word reaches the ram three cycles on, from the macro input stage; the
      // bypass covers it until then
      if ($urandom_range(99) < inject_percent) begin
        int first = $urandom_range(CodeWidth - 1);
        int second = (first + 1 + $urandom_range(CodeWidth - 2)) % CodeWidth;
        inject_flip[(cycle+1)%2] = '0;
        inject_flip[(cycle+1)%2][first] = 1'b1;
        inject_cycle[(cycle+1)%2] = cycle + 1;
        inject_way[(cycle+1)%2] = way;
        corrupt_from[set][way] = cycle + 3;
        corrupt_until[set][way] = 1 << 30;
        if ($urandom_range(1) == 0) begin
          corruption[set][way] = SINGLE;
          singles++;
        end else begin
          inject_flip[(cycle+1)%2][second] = 1'b1;
          corruption[set][way] = DOUBLE;
          doubles++;
        end
      end
    end

    // lookup, seeing every write up to this one and every touch before this cycle
    at_s2.valid = 1'b0;
    if ($urandom_range(9) != 0) begin
      set = $urandom_range(set_span - 1);
      s1_valid = 1'b1;
      s1_set = SetIdxWidth'(set);
      s1_tag = TagWidth'($urandom_range(2 * Ways));
      // aim at a way with a single error now and then, so that corrected entries hit
      for (int other = 0; other < Ways; other++) begin
        if (corruption[set][other] == SINGLE && cycle >= corrupt_from[set][other]
            && cycle < corrupt_until[set][other] && $urandom_range(1) == 0) begin
          s1_tag = truth_tag[set][other];
        end
      end
      at_s2.valid = 1'b1;
      at_s2.set = set;
      at_s2.tag = s1_tag;
      at_s2.plru = plru[set];
      for (int other = 0; other < Ways; other++) begin
        at_s2.state[other] = truth_state[set][other];
        at_s2.way_tag[other] = truth_tag[set][other];
        at_s2.corruption[other] = (cycle >= corrupt_from[set][other]
                                   && cycle < corrupt_until[set][other]) ? corruption[set][other]
                                                                         : CLEAN;
        // a lookup beside the scrub still reads the old code word
        if (cycle == scrub_cycle && set == scrub_set && other == scrub_way
            && last_write[set][other] != cycle) begin
          at_s2.corruption[other] = scrub_kind;
        end
        if (last_write[set][other] >= cycle - 1) bypassed++;
      end
    end
    if (s2_touch_valid) begin
      plru[int'(dut.s2_set_q)] = plru_update(plru[int'(dut.s2_set_q)], int'(s2_touch_way));
    end
    @(negedge clk);
    cycle++;
    idle_inputs();
  endtask

  initial begin
    int sweep_cycles;
    checks = 0;
    errors = 0;
    cycle = 0;
    hits = 0;
    bypassed = 0;
    singles = 0;
    doubles = 0;
    pending_victims = 0;
    plru_victims = 0;
    corrected_hits = 0;
    reports = 0;
    shadowed = 0;
    protected_ways = 0;
    protect_prev = 1'b0;
    page_prev = '0;
    flip_protect = 1'b0;
    flip_page = '0;
    scrub_cycle = -10;
    scrub_kind = CLEAN;
    scrub_set = -1;
    scrub_way = -1;
    report_set = -1;
    at_s2.valid = 1'b0;
    for (int set = 0; set < Sets; set++) begin
      plru[set] = '0;
      for (int way = 0; way < Ways; way++) begin
        truth_state[set][way] = LS_I;
        truth_tag[set][way] = '0;
        corruption[set][way] = CLEAN;
        last_write[set][way] = -10;
        corrupt_from[set][way] = 0;
        corrupt_until[set][way] = 0;
      end
    end
    idle_inputs();

    // the array starts from random contents, and the sweep must clear them
    inject_cycle = '{-1, -1};
    inject_forced = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    sweep_cycles = 0;
    while (!sweep_done && sweep_cycles < 4 * Sets) begin
      @(negedge clk);
      sweep_cycles++;
    end
    check(sweep_cycles == Sets, $sformatf("sweep took %0d cycles", sweep_cycles));
    repeat (5) begin
      @(negedge clk);
      check(sweep_done, "sweep_done dropped");
    end

    // every set reads invalid after the sweep
    for (int set = 0; set <= Sets; set++) begin
      #1;
      if (set > 0) begin
        int hit_way;
        check_s2(hit_way);
      end
      at_s2.valid = 1'b0;
      if (set < Sets) begin
        s1_valid = 1'b1;
        s1_set = SetIdxWidth'(set);
        s1_tag = '0;
        at_s2.valid = 1'b1;
        at_s2.set = set;
        at_s2.tag = '0;
        at_s2.plru = plru[set];
        for (int way = 0; way < Ways; way++) begin
          at_s2.state[way] = LS_I;
          at_s2.way_tag[way] = '0;
          at_s2.corruption[way] = CLEAN;
        end
      end
      @(negedge clk);
      cycle++;
      idle_inputs();
    end

    // hot sets for bypass and replacement, then errors, then every set
    repeat (20000) traffic_cycle(2, 60, 0);
    repeat (20000) traffic_cycle(8, 40, 3);
    repeat (20000) traffic_cycle(Sets, 50, 1);
    traffic_cycle(Sets, 0, 0);

    $display("RESULT build %0d ways %0d checks %0d hits %0d bypassed ways %0d", Build, Ways,
             checks, hits, bypassed);
    $display("RESULT single %0d double %0d plru victims %0d with pending ways %0d", singles,
             doubles, plru_victims, pending_victims);
    $display("RESULT corrected hits %0d error reports %0d reports left to a scrub %0d",
             corrected_hits, reports, shadowed);
    $display("RESULT protected ways %0d", protected_ways);
    if (errors == 0 && checks > 0 && hits > 1000 && bypassed > 1000 && singles > 10
        && doubles > 10 && pending_victims > 1000 && corrected_hits > 10 && reports > 10
        && shadowed > 0 && protected_ways > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
