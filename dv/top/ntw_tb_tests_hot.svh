  // a line raced by every port against a range operation
  localparam int unsigned RaceWindow = 96;
  // passes whose burst starts up to this many cycles ahead of the range command
  localparam int unsigned RaceLead = 64;
  localparam int unsigned RaceBurst = 6;
  localparam int unsigned RaceSet = 1;

  task automatic range_wait(string what);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      apb_read(RegRangeStatus, status);
      polls++;
    end while (status[0] && polls < RangePolls);
    check(!status[0], $sformatf("range %s still busy after %0d polls", what, polls));
    apb_read(RegIrqStatus, status);
    check(status[1], $sformatf("IRQ_STATUS.RANGE_DONE clear after range %s", what));
    apb_write(RegIrqStatus, 32'h2);
  endtask

  // each port owns one 64-bit word of the line, so every reply has one reference value
  function automatic void race_burst(logic [AddrWidth-1:0] line_base, int unsigned step);
    for (int unsigned p = 0; p < Ports; p++) begin
      logic [AddrWidth-1:0] word_addr;
      logic [WordsPerLine-1:0] own_word;
      logic [ByteEnWidth-1:0] own_bytes;
      word_addr = line_base + 48'(8 * (p % WordsPerLine));
      own_word = '0;
      own_word[p%WordsPerLine] = 1'b1;
      own_bytes = '0;
      own_bytes[8*(p%WordsPerLine)+:8] = 8'hFF;
      for (int unsigned k = 0; k < RaceBurst; k++) begin
        unique case ((k + step + p) % RaceBurst)
          0: send(p, make_read(line_base), MODE_PREDICT, 0, own_word);
          1: send(p, make_atomic(OP_LOAD, 1'b0, word_addr + 4, '0));
          2: send(p, make_atomic(OP_ADD, 1'b1, word_addr, 64'($urandom)));
          3: send(p, make_write(line_base, random_line(), own_bytes));
          4: send(p, make_atomic(OP_CAS, 1'b0, word_addr, 64'($urandom % 2), 64'($urandom % 2)));
          default: send(p, make_atomic(OP_UMAX, 1'b1, word_addr + 0, {$urandom, $urandom}));
        endcase
      end
    end
  endfunction

  // hits, writes and atomics to one line, started one cycle later in each pass, against a
  // range invalidate or flush of that line; the first passes send the burst ahead of the
  // range command, so that it ends before the range operation takes the line
  task automatic test_hot_range_race();
    longint unsigned fetched_again[2][3];
    longint unsigned passes;
    start_test();
    u_host.exclusive_pct = 50;
    passes = 0;
    for (int c = 0; c < 3; c++) begin
      logic [AddrWidth-1:0] line_base;
      line_base = set_addr(class_e'(c), 1 + c, RaceSet, 2);
      for (int invalidate = 0; invalidate < 2; invalidate++) begin
        fetched_again[invalidate][c] = 0;
        for (int unsigned delay = 0; delay < RaceWindow; delay++) begin
          longint unsigned fetches_before;

          // clean or dirty copy in the cache
          if (delay % 2 == 0) send(0, make_write(line_base, random_line(), '1));
          send(1 % Ports, make_read(line_base));
          drain();

          fetches_before = u_host.requests_seen - u_host.writebacks_seen + axi_read_beats();
          fork
            begin
              if (delay < RaceLead) wait_cycles(RaceLead - delay);
              range_start(line_base, line_base + 64, invalidate[0]);
            end
            begin
              if (delay > RaceLead) wait_cycles(delay - RaceLead);
              race_burst(line_base, delay);
            end
          join
          range_wait(invalidate ? "invalidate" : "flush");
          drain();
          if (u_host.requests_seen - u_host.writebacks_seen + axi_read_beats() != fetches_before) begin
            fetched_again[invalidate][c]++;
          end
          passes++;
        end
        $display("class %0d range %s: line fetched again during the race in %0d of %0d passes", c,
                 invalidate ? "invalidate" : "flush", fetched_again[invalidate][c], RaceWindow);
      end
    end

    // the invalidate has to have taken the line in some passes and not in others
    for (int c = 0; c < 3; c++) begin
      check(fetched_again[1][c] != 0 && fetched_again[1][c] != RaceWindow,
            $sformatf("class %0d: the race window does not straddle the invalidate (%0d of %0d passes refetched)",
                      c, fetched_again[1][c], RaceWindow));
    end

    wait_snoops();
    range_op(HostBase, DevBase + DevSize, 1'b1);
    check(store_mismatches(HostBase, DevBase + DevSize, "final") == 0,
          "memory after the final invalidate differs from the model");
    read_back();
    $display("%0d race passes", passes);
    minimum_checks = passes * Ports * RaceBurst;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "hot_range_race") begin
      test_matched = 1'b1;
      test_hot_range_race();
      test_done = 1'b1;
    end
  end
