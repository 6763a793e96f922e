module ntw_bank_data
  import ntw_pkg::*;
  import ntw_bank_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter type late_t = logic,
    parameter int unsigned MapBits = 2 * WordWidth + 6,
    parameter int unsigned KeyWidth = SetIdxWidth + WayIdxWidth + WordIdxWidth + 3,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned SegmentWidth = (Ports > 1) ? $clog2(Ports) : 1,
    localparam int unsigned SegmentCountWidth = $clog2(Ports + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [BankIdWidth-1:0] top_bank_id,

    // s2 work
    input late_t late_s2,
    input logic [SegmentCountWidth-1:0] segment_count_s2,

    // array read at s4
    input logic s4_rd_valid,
    input logic [DataWidth-1:0] s4_rd_data,
    input logic [WordsPerLine-1:0] s4_rd_ce,
    input logic [WordsPerLine-1:0] s4_rd_ue,
    input logic [WordsPerLine-1:0][EccWidth-1:0] s4_rd_syndrome,
    input logic [WordsPerLine-1:0] s4_rd_poison,

    // atomic alu
    input logic [Ports-1:0][MapBits-1:0] combine_prefix_map_s5,
    input logic [Ports-1:0][SegmentWidth-1:0] combine_member_segment_s5,
    input logic [Ports-1:0][MapBits-1:0] combine_segment_map_s5,
    output logic alu_valid_s5,
    output logic alu_continue_s5,
    output logic [MapBits-1:0] alu_map_s5,
    output alu_kind_e alu_kind_s5,
    output logic [KeyWidth-1:0] alu_word_key_s5,
    output logic [WordWidth-1:0] alu_word_s5,
    output logic alu_poison_s5,
    output logic [WordWidth-1:0] alu_cas_compare_s5,
    output logic [WordWidth-1:0] alu_cas_swap_s5,
    output logic alu_size64_s5,
    output logic alu_half_s5,
    output logic [WordWidth/2-1:0] alu_fadd_operand_s5,
    output logic [Ports-1:0] alu_member_valid_s6,
    output logic [Ports-1:0][MapBits-1:0] prefix_map_s6_q,
    input logic [WordWidth-1:0] alu_result_s6,
    input logic alu_result_poison_s6,
    input logic alu_write_s6,
    input logic [Ports-1:0][WordWidth-1:0] alu_reply_s7,
    input logic alu_start_poison_s6,
    input logic alu_poison_s7,
    input logic alu_fadd_done_valid,
    input logic [KeyWidth-1:0] alu_fadd_done_key,
    input logic [WordWidth-1:0] alu_fadd_done_word,
    input logic alu_fadd_done_poison,

    // fill pass line before and after its chain
    output logic [DataWidth-1:0] data_chain_base_s5,
    output logic [WordsPerLine-1:0] data_chain_base_poison_s5,
    input logic [WordsPerLine-1:0] chain_data_write_mask_s6,
    input logic [DataWidth-1:0] chain_data_write_s6,
    input logic [WordsPerLine-1:0] chain_data_write_poison_s6,

    // array write at s6
    output line_write_t write_s6,
    output logic displaced_write_valid,

    // victim data to the eviction buffer
    output logic evict_data_valid_s6,
    output logic [EvictIdWidth-1:0] evict_data_entry_s6,
    output logic [DataWidth-1:0] evict_data_s6,
    output logic evict_data_poison_s6,

    // responses
    output logic [Ports-1:0] reply_valid_s7,
    output lane_rsp_t [Ports-1:0] reply_rsp_s7,
    output logic snoop_push_s7,
    output host_snp_rsp_t snoop_rsp_s7,

    // errors
    output logic ecc_ce_s5,
    output logic ecc_ue_s5,
    output logic bank_ctrl_err_valid,
    output err_rec_t bank_ctrl_err
);

  late_t late_s3_q;
  late_t late_s4_q;
  late_t late_s5_q;
  late_t late_s6_q;
  // the last stage uses only the reply and snoop fields
  /* verilator lint_off UNUSEDSIGNAL */
  late_t late_s7_q;
  /* verilator lint_on UNUSEDSIGNAL */
  line_write_t write_s6_q;
  line_write_t write_s7_q;

  // later segments of a group
  //
  // The issue stage leaves empty slots behind a group of several segments. Each later segment
  // takes one of them from s3 on, with the group's word and no array access, so the alu applies
  // one segment per cycle in port order.
  logic [SegmentCountWidth-1:0] follow_left_q;
  late_t follow_q;
  late_t late_s3;
  logic follow_start_s2;

  assign follow_start_s2 = late_s2.valid && late_s2.atomic && !late_s2.cas && !late_s2.fadd
      && (segment_count_s2 > 1);

  always_comb begin
    late_s3 = late_s2;
    if (follow_left_q != '0) begin
      late_s3 = follow_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_left_q <= '0;
    end else if (follow_start_s2) begin
      follow_left_q <= segment_count_s2 - 1'b1;
    end else if (follow_left_q != '0) begin
      follow_left_q <= follow_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (follow_start_s2) begin
      follow_q <= late_s2;
      follow_q.read <= 1'b0;
      follow_q.segment <= SegmentWidth'(1);
    end else if (follow_left_q != '0) begin
      follow_q.segment <= follow_q.segment + 1'b1;
    end
  end

  // s2 to s3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_s3_q <= '0;
      late_s4_q <= '0;
    end else begin
      late_s3_q <= late_s3;
      late_s4_q <= late_s3_q;
    end
  end

  // s4 to s5
  logic [DataWidth-1:0] line_s5_q;
  logic [WordsPerLine-1:0] ce_s5_q;
  logic [WordsPerLine-1:0] ue_s5_q;
  logic [WordsPerLine-1:0][EccWidth-1:0] syndrome_s5_q;
  logic [WordsPerLine-1:0] poison_s5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_s5_q <= '0;
    end else begin
      late_s5_q <= late_s4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_rd_valid) begin
      line_s5_q <= s4_rd_data;
      ce_s5_q <= s4_rd_ce;
      ue_s5_q <= s4_rd_ue;
      syndrome_s5_q <= s4_rd_syndrome;
      poison_s5_q <= s4_rd_poison;
    end
  end

  // s5 line after forwarding
  logic [DataWidth-1:0] line_s5;
  logic [WordsPerLine-1:0] poison_s5;
  logic [WordsPerLine-1:0] forwarded_s5;
  logic [WordsPerLine-1:0] ce_s5;
  logic [WordsPerLine-1:0] ue_s5;
  line_write_t write_s5;
  late_t late_s5;

  // atomic alu. The key carries a three-bit cycle count, so it never matches the alu's own
  // forwards, which are one to FaddLatency + 1 cycles old: those miss a plain write that sits
  // between two operations on a word, while the line forwarding below covers every write.
  logic [2:0] key_cycle_q;
  logic [WordIdxWidth-1:0] cas_compare_word_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_cycle_q <= '0;
    end else begin
      key_cycle_q <= key_cycle_q + 1'b1;
    end
  end

  // the compare value of a cas sits in the other half of the line
  assign cas_compare_word_s5 = late_s5_q.word ^ WordIdxWidth'(WordsPerLine / 2);

  always_ff @(posedge clk) begin
    if (late_s5_q.valid && late_s5_q.atomic) begin
      prefix_map_s6_q <= (late_s5_q.cas || late_s5_q.fadd) ? '0 : combine_prefix_map_s5;
    end
  end

  assign alu_valid_s5 = late_s5_q.valid && late_s5_q.atomic;
  assign alu_continue_s5 = alu_valid_s5 && (late_s5_q.segment != '0);
  assign alu_map_s5 = combine_segment_map_s5[late_s5_q.segment];
  assign alu_kind_s5 = late_s5_q.fadd ? ALU_FADD : (late_s5_q.cas ? ALU_CAS : ALU_MAP);
  assign alu_word_key_s5 = {late_s5_q.set, late_s5_q.way, late_s5_q.word, key_cycle_q};
  assign alu_word_s5 = line_s5[late_s5_q.word*WordWidth+:WordWidth];
  assign alu_poison_s5 = poison_s5[late_s5_q.word] || ue_s5[late_s5_q.word];
  assign alu_cas_compare_s5 = late_s5_q.data[cas_compare_word_s5*WordWidth+:WordWidth];
  assign alu_cas_swap_s5 = late_s5_q.data[late_s5_q.word*WordWidth+:WordWidth];
  assign alu_size64_s5 = late_s5_q.lead_size64;
  assign alu_half_s5 = late_s5_q.lead_half;
  assign alu_fadd_operand_s5 = late_s5_q.lead_half
      ? late_s5_q.data[late_s5_q.word*WordWidth+WordWidth/2+:WordWidth/2]
      : late_s5_q.data[late_s5_q.word*WordWidth+:WordWidth/2];
  assign alu_member_valid_s6 = (late_s6_q.valid && late_s6_q.atomic) ? late_s6_q.ports : '0;

  // s6 line write with the alu word merged in, or an fp32 sum in its reserved slot. A scrub in
  // that slot waits in the displaced register for a free cycle and is forwarded until then.
  logic [SetIdxWidth-1:0] fadd_set;
  logic [WayIdxWidth-1:0] fadd_way;
  logic [WordIdxWidth-1:0] fadd_word;
  // the cycle count in the key only keeps the alu's forwards from matching
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] fadd_cycle;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {fadd_set, fadd_way, fadd_word, fadd_cycle} = alu_fadd_done_key;

  line_write_t op_write_s6;
  logic displaced_valid_q;
  line_write_t displaced_q;
  logic [WordsPerLine-1:0] displaced_mask_next;

  always_comb begin
    op_write_s6 = write_s6_q;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      if (chain_data_write_mask_s6[word]) begin
        op_write_s6.valid = 1'b1;
        op_write_s6.mask[word] = 1'b1;
        op_write_s6.data[word*WordWidth+:WordWidth] = chain_data_write_s6[word*WordWidth+:WordWidth];
        op_write_s6.poison[word] = chain_data_write_poison_s6[word];
      end
    end
    if (late_s6_q.valid && late_s6_q.atomic && alu_write_s6) begin
      op_write_s6.valid = 1'b1;
      op_write_s6.mask[late_s6_q.word] = 1'b1;
      op_write_s6.data[late_s6_q.word*WordWidth+:WordWidth] = alu_result_s6;
      op_write_s6.poison[late_s6_q.word] = alu_result_poison_s6;
    end
  end

  always_comb begin
    write_s6 = op_write_s6;
    if (!op_write_s6.valid && displaced_valid_q) begin
      write_s6 = displaced_q;
      write_s6.valid = 1'b1;
    end
    if (alu_fadd_done_valid) begin
      write_s6 = '0;
      write_s6.valid = 1'b1;
      write_s6.set = fadd_set;
      write_s6.way = fadd_way;
      write_s6.mask[fadd_word] = 1'b1;
      write_s6.data[fadd_word*WordWidth+:WordWidth] = alu_fadd_done_word;
      write_s6.poison[fadd_word] = alu_fadd_done_poison;
    end
  end

  // newer writes to the displaced words replace them
  assign displaced_mask_next = ((write_s6.set == displaced_q.set)
      && (write_s6.way == displaced_q.way) && write_s6.valid)
      ? (displaced_q.mask & ~write_s6.mask) : displaced_q.mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      displaced_valid_q <= 1'b0;
    end else if (alu_fadd_done_valid && op_write_s6.valid) begin
      displaced_valid_q <= 1'b1;
    end else if (displaced_valid_q && !op_write_s6.valid && !alu_fadd_done_valid) begin
      displaced_valid_q <= 1'b0;
    end else if (displaced_valid_q) begin
      displaced_valid_q <= (displaced_mask_next != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (alu_fadd_done_valid && op_write_s6.valid) begin
      displaced_q <= op_write_s6;
    end else if (displaced_valid_q) begin
      displaced_q.mask <= displaced_mask_next;
    end
  end

  assign displaced_write_valid = displaced_valid_q;

  // s5: writes made after the array read are forwarded here, newest last

  always_comb begin
    line_s5 = line_s5_q;
    poison_s5 = poison_s5_q;
    forwarded_s5 = '0;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      if (displaced_valid_q && (displaced_q.set == late_s5_q.set)
          && (displaced_q.way == late_s5_q.way) && displaced_q.mask[word]) begin
        line_s5[word*WordWidth+:WordWidth] = displaced_q.data[word*WordWidth+:WordWidth];
        poison_s5[word] = displaced_q.poison[word];
        forwarded_s5[word] = 1'b1;
      end
      if (write_s7_q.valid && (write_s7_q.set == late_s5_q.set)
          && (write_s7_q.way == late_s5_q.way) && write_s7_q.mask[word]) begin
        line_s5[word*WordWidth+:WordWidth] = write_s7_q.data[word*WordWidth+:WordWidth];
        poison_s5[word] = write_s7_q.poison[word];
        forwarded_s5[word] = 1'b1;
      end
      if (write_s6.valid && (write_s6.set == late_s5_q.set)
          && (write_s6.way == late_s5_q.way) && write_s6.mask[word]) begin
        line_s5[word*WordWidth+:WordWidth] = write_s6.data[word*WordWidth+:WordWidth];
        poison_s5[word] = write_s6.poison[word];
        forwarded_s5[word] = 1'b1;
      end
    end
  end

  // a fill without data keeps the copy in the array, and its chain starts from that
  assign data_chain_base_s5 = late_s5_q.fill ? late_s5_q.data : line_s5;
  assign data_chain_base_poison_s5 = late_s5_q.fill ? {WordsPerLine{late_s5_q.poison}}
                                                    : (poison_s5 | ue_s5);

  assign ce_s5 = (late_s5_q.valid && late_s5_q.read) ? (ce_s5_q & ~forwarded_s5) : '0;
  assign ue_s5 = (late_s5_q.valid && late_s5_q.read) ? (ue_s5_q & ~forwarded_s5) : '0;

  // s5 results: the line written at s6 and the data carried to the reply
  logic [7:0] word_be;
  logic [WordsPerLine-1:0] partial_poison_s5;

  always_comb begin
    word_be = '0;
    partial_poison_s5 = '0;
    write_s5 = '0;
    write_s5.set = late_s5_q.set;
    write_s5.way = late_s5_q.way;
    write_s5.data = line_s5;
    late_s5 = late_s5_q;
    late_s5.data = '0;
    late_s5.poison = 1'b0;

    // each segment answers its own members
    if (late_s5_q.atomic && !late_s5_q.cas && !late_s5_q.fadd) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (combine_member_segment_s5[port] != late_s5_q.segment) begin
          late_s5.ports[port] = 1'b0;
        end
      end
    end

    // scrub corrected words and mark uncorrectable ones poisoned
    if (late_s5_q.read) begin
      write_s5.mask   = ce_s5 | ue_s5;
      write_s5.poison = poison_s5 | ue_s5;
    end

    if (late_s5_q.write) begin
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        word_be = late_s5_q.be[word*8+:8];
        // a poisoned word with only some bytes enabled keeps its data and poison
        partial_poison_s5[word] = (word_be != '0) && (word_be != '1)
            && (poison_s5[word] || ue_s5[word]);
        for (int unsigned byte_idx = 0; byte_idx < 8; byte_idx++) begin
          if (word_be[byte_idx] && !partial_poison_s5[word]) begin
            write_s5.data[word*WordWidth+byte_idx*8+:8] =
                late_s5_q.data[word*WordWidth+byte_idx*8+:8];
          end
        end
        if (word_be != '0) begin
          write_s5.mask[word] = 1'b1;
        end
        if (word_be == '1) begin
          write_s5.poison[word] = 1'b0;
        end
      end
    end

    if (late_s5_q.fill) begin
      write_s5.mask   = '1;
      write_s5.data   = late_s5_q.data;
      write_s5.poison = {WordsPerLine{late_s5_q.poison}};
    end

    write_s5.valid = late_s5_q.valid && (write_s5.mask != '0);

    // reply, victim and snoop data
    if (late_s5_q.reply && !late_s5_q.write && !late_s5_q.error) begin
      late_s5.data   = line_s5;
      late_s5.poison = ((poison_s5 | ue_s5) != '0);
    end

    // reads merged into a fill see the line as it arrived, before its chain
    if (late_s5_q.reply && late_s5_q.fill) begin
      late_s5.data   = late_s5_q.data;
      late_s5.poison = late_s5_q.poison;
    end
    if (late_s5_q.reply && late_s5_q.write) begin
      late_s5.poison = (partial_poison_s5 != '0);
    end
    if (late_s5_q.evict || (late_s5_q.snoop && late_s5_q.read)) begin
      late_s5.data   = line_s5;
      late_s5.poison = ((poison_s5 | ue_s5) != '0);
    end
    if (late_s5_q.snoop && !late_s5_q.read) begin
      late_s5.data   = late_s5_q.data;
      late_s5.poison = late_s5_q.poison;
    end
  end

  // s5 to s7
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_s6_q  <= '0;
      late_s7_q  <= '0;
      write_s6_q <= '0;
      write_s7_q <= '0;
    end else begin
      late_s6_q  <= late_s5;
      late_s7_q  <= late_s6_q;
      write_s6_q <= write_s5;
      write_s7_q <= write_s6;
    end
  end

  assign evict_data_valid_s6 = late_s6_q.valid && late_s6_q.evict;
  assign evict_data_entry_s6 = late_s6_q.evict_entry;
  assign evict_data_s6 = late_s6_q.data;
  assign evict_data_poison_s6 = late_s6_q.poison;

  // every reply of a group that started on a poisoned word is POISON, even after a constant
  // segment has cleared the poison, so the poison seen by the first segment is kept
  logic group_poison_q;
  logic reply_poison_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_poison_q <= 1'b0;
    end else if (late_s6_q.valid && late_s6_q.atomic && (late_s6_q.segment == '0)) begin
      group_poison_q <= alu_start_poison_s6;
    end
  end

  assign reply_poison_s7 = (late_s7_q.segment == '0) ? alu_poison_s7 : group_poison_q;

  // s7: responses
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      reply_valid_s7[port] = late_s7_q.valid && late_s7_q.reply && late_s7_q.ports[port];
      reply_rsp_s7[port].tag = late_s7_q.members[port].tag;
      reply_rsp_s7[port].data = late_s7_q.data;
      if (late_s7_q.atomic) begin
        reply_rsp_s7[port].data = '0;
        if (late_s7_q.members[port].size64) begin
          reply_rsp_s7[port].data[late_s7_q.word*WordWidth+:WordWidth] = alu_reply_s7[port];
        end else if (late_s7_q.members[port].half) begin
          reply_rsp_s7[port].data[late_s7_q.word*WordWidth+WordWidth/2+:WordWidth/2] =
              alu_reply_s7[port][WordWidth-1:WordWidth/2];
        end else begin
          reply_rsp_s7[port].data[late_s7_q.word*WordWidth+:WordWidth/2] =
              alu_reply_s7[port][WordWidth/2-1:0];
        end
      end
      if (late_s7_q.error) begin
        reply_rsp_s7[port].status = ST_ERROR;
      end else if (late_s7_q.atomic ? reply_poison_s7 : late_s7_q.poison) begin
        reply_rsp_s7[port].status = ST_POISON;
      end else begin
        reply_rsp_s7[port].status = ST_OK;
      end
    end
  end

  assign snoop_push_s7 = late_s7_q.valid && late_s7_q.snoop;

  always_comb begin
    snoop_rsp_s7 = late_s7_q.snoop_rsp;
    snoop_rsp_s7.data = late_s7_q.data;
    snoop_rsp_s7.poison = late_s7_q.poison && late_s7_q.snoop_rsp.has_data;
  end

  // error records: data errors and poison received with a fill, never both in one pass
  logic [WordIdxWidth-1:0] err_word_s5;
  err_rec_t data_err_rec_s5;
  logic poison_in_s5;
  err_rec_t poison_rec_s5;

  assign ecc_ce_s5 = (ce_s5 != '0);
  assign ecc_ue_s5 = (ue_s5 != '0);

  always_comb begin
    err_word_s5 = '0;
    for (int word = int'(WordsPerLine) - 1; word >= 0; word--) begin
      if (ce_s5[word] || ue_s5[word]) begin
        err_word_s5 = WordIdxWidth'(word);
      end
    end
    data_err_rec_s5 = '0;
    data_err_rec_s5.kind = (ue_s5 != '0) ? ERR_DATA_UE : ERR_DATA_CE;
    data_err_rec_s5.bank = top_bank_id;
    data_err_rec_s5.set = late_s5_q.set;
    data_err_rec_s5.way = late_s5_q.way;
    data_err_rec_s5.word = err_word_s5;
    data_err_rec_s5.syndrome = syndrome_s5_q[err_word_s5];
  end

  assign poison_in_s5 = late_s5_q.valid && late_s5_q.fill && late_s5_q.poison_in;

  always_comb begin
    poison_rec_s5 = '0;
    poison_rec_s5.kind = ERR_POISON_IN;
    poison_rec_s5.bank = top_bank_id;
    poison_rec_s5.set = late_s5_q.set;
    poison_rec_s5.way = late_s5_q.way;
  end

  assign bank_ctrl_err_valid = ((ce_s5 | ue_s5) != '0) || poison_in_s5;
  assign bank_ctrl_err = ((ce_s5 | ue_s5) != '0) ? data_err_rec_s5 : poison_rec_s5;

endmodule
