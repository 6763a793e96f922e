module tb_common;
  import ntw_pkg::*;

  localparam int unsigned FifoDepth = 5;
  localparam int unsigned ArbWidth = 5;

  logic clk;
  logic rst_n;
  int unsigned checks;
  int unsigned errors;

  // secded at two widths
  logic [63:0] word_data;
  logic [7:0] word_check;
  logic [63:0] word_received;
  logic [7:0] check_received;
  logic [63:0] word_corrected;
  logic [7:0] word_syndrome;
  logic word_ce;
  logic word_ue;

  ntw_secded_enc #(
    .Width(64)
  ) u_enc64 (
    .data(word_data),
    .check(word_check)
  );

  ntw_secded_dec #(
    .Width(64)
  ) u_dec64 (
    .data(word_received),
    .check(check_received),
    .data_corrected(word_corrected),
    .syndrome(word_syndrome),
    .error_correctable(word_ce),
    .error_uncorrectable(word_ue)
  );

  logic [34:0] tag_data;
  logic [6:0] tag_check;
  logic [34:0] tag_received;
  logic [6:0] tag_check_received;
  logic [34:0] tag_corrected;
  logic [6:0] tag_syndrome;
  logic tag_ce;
  logic tag_ue;

  ntw_secded_enc #(
    .Width(35)
  ) u_enc35 (
    .data(tag_data),
    .check(tag_check)
  );

  ntw_secded_dec #(
    .Width(35)
  ) u_dec35 (
    .data(tag_received),
    .check(tag_check_received),
    .data_corrected(tag_corrected),
    .syndrome(tag_syndrome),
    .error_correctable(tag_ce),
    .error_uncorrectable(tag_ue)
  );

  // fifo against a queue
  logic fifo_push_valid;
  logic fifo_push_ready;
  logic [15:0] fifo_push_data;
  logic fifo_pop_valid;
  logic fifo_pop_ready;
  logic [15:0] fifo_pop_data;
  logic [2:0] fifo_count;

  ntw_fifo #(
    .T(logic [15:0]),
    .Depth(FifoDepth)
  ) u_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(fifo_push_valid),
    .push_ready(fifo_push_ready),
    .push_data(fifo_push_data),
    .pop_valid(fifo_pop_valid),
    .pop_ready(fifo_pop_ready),
    .pop_data(fifo_pop_data),
    .count(fifo_count)
  );

  // arbiter fairness
  logic [ArbWidth-1:0] arb_request;
  logic [ArbWidth-1:0] arb_grant;

  ntw_rr_arb #(
    .Width(ArbWidth)
  ) u_arb (
    .clk(clk),
    .rst_n(rst_n),
    .request(arb_request),
    .advance(1'b1),
    .grant(arb_grant)
  );

  always #1 clk = !clk;

  function automatic void check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 10) $display("ERROR %s", what);
    end
  endfunction

  task automatic run_secded();
    for (int trial = 0; trial < 3000; trial++) begin
      word_data = {$urandom, $urandom};
      tag_data = 35'({$urandom, $urandom});
      #1;
      for (int flip = -1; flip < 72; flip++) begin
        {check_received, word_received} = {word_check, word_data};
        if (flip >= 0) {check_received, word_received} ^= 72'(1) << flip;
        #1;
        check(word_corrected == word_data && (word_syndrome == '0) == (flip < 0) && !word_ue && (word_ce == (flip >= 0)), "secded64 single");
      end
      for (int flip = -1; flip < 42; flip++) begin
        {tag_check_received, tag_received} = {tag_check, tag_data};
        if (flip >= 0) {tag_check_received, tag_received} ^= 42'(1) << flip;
        #1;
        check(tag_corrected == tag_data && (tag_syndrome == '0) == (flip < 0) && !tag_ue && (tag_ce == (flip >= 0)), "secded35 single");
      end
      begin
        int first = $urandom_range(71);
        int second = (first + 1 + $urandom_range(70)) % 72;
        {check_received, word_received} = {word_check, word_data} ^ (72'(1) << first) ^ (72'(1) << second);
        #1;
        check(word_ue && !word_ce, "secded64 double");
      end
    end
  endtask

  task automatic run_fifo_and_arb();
    logic [15:0] expected[$];
    int unsigned grants[ArbWidth];
    int unsigned since_grant[ArbWidth];
    for (int cycle = 0; cycle < 20000; cycle++) begin
      fifo_push_valid = ($urandom_range(3) != 0);
      fifo_push_data = 16'($urandom);
      fifo_pop_ready = ($urandom_range(2) != 0);
      arb_request = ArbWidth'($urandom) | ArbWidth'(cycle < 10000 ? 1 : 0);
      #0.5;
      check(32'(fifo_count) == expected.size(), "fifo count");
      if (fifo_pop_valid && fifo_pop_ready) begin
        check(expected.size() != 0 && fifo_pop_data == expected.pop_front(), "fifo order");
      end
      if (fifo_push_valid && fifo_push_ready) expected.push_back(fifo_push_data);
      for (int port = 0; port < ArbWidth; port++) begin
        if (arb_grant[port]) begin
          grants[port]++;
          since_grant[port] = 0;
        end else if (arb_request[port]) begin
          since_grant[port]++;
          check(since_grant[port] < ArbWidth, "arbiter starvation");
        end else begin
          since_grant[port] = 0;
        end
      end
      @(posedge clk);
      #0.1;
    end
  endtask

  initial begin
    clk = 0;
    rst_n = 0;
    checks = 0;
    errors = 0;
    fifo_push_valid = 0;
    fifo_pop_ready = 0;
    fifo_push_data = '0;
    arb_request = '0;
    run_secded();
    repeat (3) @(posedge clk);
    rst_n = 1;
    #0.1;
    run_fifo_and_arb();
    $display("checks %0d errors %0d", checks, errors);
    if (errors == 0 && checks > 100000) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
