module tb_bank_ownership;
  import ntw_pkg::*;

  localparam cfg_t Cfg = CfgSmall;
  localparam int unsigned TagWidth = line_tag_width(Cfg);
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned SetBits = line_set_bits(Cfg);
  localparam logic [BankIdWidth-1:0] Bank = BankIdWidth'(1);
  localparam logic [SetIdxWidth-1:0] Set = SetIdxWidth'(15);
  localparam logic [TagWidth-1:0] Tag = TagWidth'('h4101);
  localparam logic [SnoopIdWidth-1:0] SnoopId = SnoopIdWidth'(23);

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // checker inputs
  logic [BankIdWidth-1:0] top_bank_id;
  logic tag_wr_valid_s2;
  line_state_e tag_wr_state_s2;
  logic [SetIdxWidth-1:0] set_s2_q;
  logic walk_tag_write_s2;
  logic [TagWidth-1:0] walk_tag_s2;
  logic [TagWidth-1:0] tag_s2_q;
  logic do_hit_s2;
  logic own_s2;
  line_state_e hit_state_s2;
  logic do_upgrade_s2;
  logic do_fill_s2;
  logic do_chain_s2;
  logic do_hold_s2;
  logic do_snoop_answer_s2;
  logic hit_converted_s2;
  logic bias_bank_flip_committed;
  logic bank_host_req_valid;
  logic host_bank_req_ready;
  host_req_t bank_host_req;
  logic bank_host_wb_valid;
  logic host_bank_wb_ready;
  host_wb_t bank_host_wb;
  logic host_bank_rsp_valid;
  host_rsp_t host_bank_rsp;
  logic host_bank_snp_valid;
  logic bank_host_snp_ready;
  host_snp_t host_bank_snp;
  logic bank_host_snp_rsp_valid;
  logic host_bank_snp_rsp_ready;
  host_snp_rsp_t bank_host_snp_rsp;
  logic bank_bias_req_valid;
  logic bias_bank_req_ready;
  bias_req_t bank_bias_req;
  logic bias_bank_rsp_valid;
  bias_rsp_t bias_bank_rsp;
  logic bias_bank_op_valid;
  logic bank_bias_op_ready;
  line_op_t bias_bank_op;

  ntw_bank_formal_sva #(
      .Cfg(Cfg)
  ) u_checker (
      .*
  );

  logic [LineAddrWidth-1:0] line_addr;
  host_id_t request_id;

  assign line_addr = line_of(Bank, Set, MaxLineTagWidth'(Tag), BankBits, SetBits);
  assign request_id = '{kind: HID_MSHR, bank: Bank, index: MshrIdWidth'(5)};

  // every input idle, the handshakes ready
  task automatic idle();
    top_bank_id = Bank;
    tag_wr_valid_s2 = 1'b0;
    tag_wr_state_s2 = LS_I;
    set_s2_q = Set;
    walk_tag_write_s2 = 1'b0;
    walk_tag_s2 = Tag;
    tag_s2_q = Tag;
    do_hit_s2 = 1'b0;
    own_s2 = 1'b0;
    hit_state_s2 = LS_I;
    do_upgrade_s2 = 1'b0;
    do_fill_s2 = 1'b0;
    do_chain_s2 = 1'b0;
    do_hold_s2 = 1'b0;
    do_snoop_answer_s2 = 1'b0;
    hit_converted_s2 = 1'b0;
    bias_bank_flip_committed = 1'b0;
    bank_host_req_valid = 1'b0;
    host_bank_req_ready = 1'b1;
    bank_host_req = '0;
    bank_host_wb_valid = 1'b0;
    host_bank_wb_ready = 1'b1;
    bank_host_wb = '0;
    host_bank_rsp_valid = 1'b0;
    host_bank_rsp = '0;
    host_bank_snp_valid = 1'b0;
    bank_host_snp_ready = 1'b1;
    host_bank_snp = '0;
    bank_host_snp_rsp_valid = 1'b0;
    host_bank_snp_rsp_ready = 1'b1;
    bank_host_snp_rsp = '0;
    bank_bias_req_valid = 1'b0;
    bias_bank_req_ready = 1'b1;
    bank_bias_req = '0;
    bias_bank_rsp_valid = 1'b0;
    bias_bank_rsp = '0;
    bias_bank_op_valid = 1'b0;
    bank_bias_op_ready = 1'b1;
    bias_bank_op = '0;
  endtask

  // each message is held for one cycle from a falling edge
  task automatic next_cycle();
    @(negedge clk);
    idle();
  endtask

  task automatic upgrade();
    @(negedge clk);
    bank_host_req_valid = 1'b1;
    bank_host_req = '{op: HREQ_UPGRADE, id: request_id, line_addr: line_addr};
    next_cycle();
  endtask

  task automatic grant_e();
    @(negedge clk);
    host_bank_rsp_valid = 1'b1;
    host_bank_rsp = '{op: HRSP_GRANT_E, id: request_id, has_data: 1'b1, poison: 1'b0, data: '0};
    next_cycle();
  endtask

  task automatic snoop(snoop_op_e op);
    @(negedge clk);
    host_bank_snp_valid = 1'b1;
    host_bank_snp = '{op: op, id: SnoopId, line_addr: line_addr};
    next_cycle();
  endtask

  task automatic grant_with_snoop(snoop_op_e op);
    @(negedge clk);
    host_bank_rsp_valid = 1'b1;
    host_bank_rsp = '{op: HRSP_GRANT_E, id: request_id, has_data: 1'b1, poison: 1'b0, data: '0};
    host_bank_snp_valid = 1'b1;
    host_bank_snp = '{op: op, id: SnoopId, line_addr: line_addr};
    next_cycle();
  endtask

  task automatic answer(snoop_rsp_op_e op, logic with_data);
    @(negedge clk);
    bank_host_snp_rsp_valid = 1'b1;
    bank_host_snp_rsp = '{op: op, id: SnoopId, has_data: with_data, poison: 1'b0, data: '0};
    next_cycle();
  endtask

  // a write hit at S2 on the line held in E, written M
  task automatic write_hit();
    @(negedge clk);
    do_hit_s2 = 1'b1;
    own_s2 = 1'b1;
    hit_state_s2 = LS_E;
    tag_wr_valid_s2 = 1'b1;
    tag_wr_state_s2 = LS_M;
    $display("write hit at %0t", $time);
    next_cycle();
  endtask

  task automatic reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  string case_name;

  initial begin
    idle();
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "crossed";
    end
    reset(3);
    repeat (4) @(posedge clk);
    upgrade();
    repeat (3) @(posedge clk);
    if (case_name == "crossed") begin
      // the snoop is answered from S before the grant's fill, the answer leaves after the grant
      snoop(SNP_SHARED);
      repeat (2) @(posedge clk);
      grant_e();
      repeat (4) @(posedge clk);
      answer(SRSP_S, 1'b0);
    end else if (case_name == "crossed_inv") begin
      snoop(SNP_INV);
      grant_e();
      answer(SRSP_I, 1'b0);
    end else if (case_name == "crossed_data") begin
      // an answer with data was made after the fill, so the snoop took the line
      snoop(SNP_INV);
      grant_e();
      repeat (2) @(posedge clk);
      answer(SRSP_I, 1'b1);
    end else if (case_name == "after_grant") begin
      grant_e();
      repeat (2) @(posedge clk);
      snoop(SNP_INV);
      answer(SRSP_I, 1'b0);
    end else if (case_name == "same_cycle") begin
      // a grant and a snoop in the same cycle are taken as grant first
      grant_with_snoop(SNP_INV);
      repeat (2) @(posedge clk);
      answer(SRSP_I, 1'b0);
    end else if (case_name == "reset") begin
      grant_e();
      repeat (2) @(posedge clk);
      reset(3);
      repeat (4) @(posedge clk);
    end else begin
      $display("unknown case %s", case_name);
      $fatal(1);
    end
    repeat (3) @(posedge clk);
    write_hit();
    repeat (4) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
