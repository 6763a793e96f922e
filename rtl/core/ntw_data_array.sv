module ntw_data_array
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter int unsigned WbDepth = 8,
    parameter int unsigned WbHoldMargin = 6
) (
    input logic clk,
    input logic rst_n,

    // set and way fields are sized for the largest build, so smaller builds leave upper bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    // s1 operation, whose sub-array is known a cycle ahead of its s2 access
    input logic s1_op_valid,
    input logic [SetIdxWidth-1:0] s1_set,

    // s2 operation and read request
    input logic s2_op_valid,
    input logic s2_rd_valid,
    input logic [SetIdxWidth-1:0] s2_rd_set,
    input logic [WayIdxWidth-1:0] s2_rd_way,

    // s4 read data
    output logic s4_rd_valid,
    output logic [DataWidth-1:0] s4_rd_data,
    output logic [WordsPerLine-1:0] s4_rd_ce,
    output logic [WordsPerLine-1:0] s4_rd_ue,
    output logic [WordsPerLine-1:0][EccWidth-1:0] s4_rd_syndrome,
    output logic [WordsPerLine-1:0] s4_rd_poison,

    // write, full 64-bit words only
    input logic wr_valid,
    input logic [SetIdxWidth-1:0] wr_set,
    input logic [WayIdxWidth-1:0] wr_way,
    input logic [WordsPerLine-1:0] wr_word_mask,
    input logic [DataWidth-1:0] wr_data,
    input logic [WordsPerLine-1:0] wr_poison,
    output logic wb_almost_full
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Ways = Cfg.num_ways;
  localparam int unsigned Sets = Cfg.num_sets;
  // below four sets every set has a sub-array of its own
  localparam int unsigned MaxSubArrays = 4;
  localparam int unsigned SubArrays = (Sets < MaxSubArrays) ? Sets : MaxSubArrays;
  localparam int unsigned SubWidth = $clog2(SubArrays);
  localparam int unsigned SubIdxWidth = (SubArrays > 1) ? SubWidth : 1;
  localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned SubDepth = (Sets / SubArrays) * Ways;
  localparam int unsigned SubAddrWidth = (SubDepth > 1) ? $clog2(SubDepth) : 1;
  localparam int unsigned LineCodeWidth = WordsPerLine * CodeWordWidth;
  localparam int unsigned CountWidth = $clog2(WbDepth + 1);

  // Poisoned words store the check bits of their data XORed with this pattern. Its
  // syndrome has the overall parity bit set and Hamming part 127, above every code
  // position (at most 71), so no single-bit error gives it and no double-bit error
  // (parity clear) does either.
  localparam logic [EccWidth-1:0] PoisonPattern = 8'h7f;
  localparam logic [EccWidth-1:0] PoisonSyndrome = 8'hff;

  typedef logic [WordsPerLine-1:0][CodeWordWidth-1:0] line_code_t;

  function automatic logic [SubAddrWidth-1:0] sub_addr(input logic [SetWidth-1:0] set,
                                                       input logic [WayWidth-1:0] way);
    return SubAddrWidth'((32'(set) >> SubWidth) * Ways + 32'(way));
  endfunction

  function automatic logic [SubIdxWidth-1:0] sub_of(input logic [SetWidth-1:0] set);
    return SubIdxWidth'(32'(set) & (SubArrays - 1));
  endfunction

  // request fields that the configuration uses
  logic [SetWidth-1:0] rd_set_index;
  logic [WayWidth-1:0] rd_way_index;
  logic [SetWidth-1:0] wr_set_index;
  logic [WayWidth-1:0] wr_way_index;

  assign rd_set_index = s2_rd_set[SetWidth-1:0];
  assign rd_way_index = s2_rd_way[WayWidth-1:0];
  assign wr_set_index = wr_set[SetWidth-1:0];
  assign wr_way_index = wr_way[WayWidth-1:0];

  // staged write
  //
  // A write is registered before it takes a buffer entry or a sub-array, so the sub-array
  // choice below is made from registers and the write's own timing stays out of it.
  logic staged_valid_q;
  logic [SetWidth-1:0] staged_set_q;
  logic [WayWidth-1:0] staged_way_q;
  logic [WordsPerLine-1:0] staged_mask_q;
  logic [WordsPerLine-1:0] staged_poison_q;
  logic [DataWidth-1:0] staged_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid_q <= 1'b0;
    end else begin
      staged_valid_q <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      staged_set_q <= wr_set_index;
      staged_way_q <= wr_way_index;
      staged_mask_q <= wr_word_mask;
      staged_poison_q <= wr_poison;
      staged_data_q <= wr_data;
    end
  end

  // staged write encode
  line_code_t staged_code;

  for (genvar word_idx = 0; word_idx < WordsPerLine; word_idx++) begin : g_encode
    logic [EccWidth-1:0] check;

    ntw_secded_enc #(
        .Width(WordWidth)
    ) u_enc (
        .data (staged_data_q[word_idx*WordWidth+:WordWidth]),
        .check(check)
    );

    assign staged_code[word_idx] = {
      check ^ (staged_poison_q[word_idx] ? PoisonPattern : '0),
      staged_data_q[word_idx*WordWidth+:WordWidth]
    };
  end

  // s3 read stage
  logic s3_valid_q;
  logic [SetWidth-1:0] s3_set_q;
  logic [WayWidth-1:0] s3_way_q;
  logic [SubIdxWidth-1:0] s3_sub;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_rd_valid;
    end
  end

  // the read address is taken for every s2 operation, because the read valid waits for the s2
  // decision and would otherwise be the load enable of these flops
  always_ff @(posedge clk) begin
    if (s2_op_valid) begin
      s3_set_q <= rd_set_index;
      s3_way_q <= rd_way_index;
    end
  end

  assign s3_sub = sub_of(s3_set_q);

  // write buffer, at most one entry per line
  logic [WbDepth-1:0] wb_valid_q;
  logic [WbDepth-1:0][SetWidth-1:0] wb_set_q;
  logic [WbDepth-1:0][WayWidth-1:0] wb_way_q;
  logic [WbDepth-1:0][WordsPerLine-1:0] wb_mask_q;
  logic [WbDepth-1:0][WordsPerLine-1:0] wb_poison_q;
  line_code_t [WbDepth-1:0] wb_code_q;

  logic [WbDepth-1:0] wr_match;
  logic wr_merge;
  logic [SubArrays-1:0] sub_slot;
  logic [SubArrays-1:0][WbDepth-1:0] drain_select;
  logic [SubArrays-1:0] drain_ready;
  logic [SubArrays-1:0] drain_valid;
  logic [SubArrays-1:0] through_valid;
  logic [WbDepth-1:0] draining;
  logic [WbDepth-1:0] entry_free;
  logic [WbDepth-1:0] alloc_select;
  logic wr_alloc;
  logic wr_through;

  always_comb begin
    for (int unsigned entry_idx = 0; entry_idx < WbDepth; entry_idx++) begin
      wr_match[entry_idx] = wb_valid_q[entry_idx] && (wb_set_q[entry_idx] == staged_set_q)
                         && (wb_way_q[entry_idx] == staged_way_q);
    end
  end

  assign wr_merge = staged_valid_q && (wr_match != '0);

  // Sub-array use for the next cycle is chosen in s2: the s2 operation first, then the lowest
  // entry of that sub-array, then the staged write. An entry that the staged write merges into
  // stays. The s2 operation takes its sub-array and reads it whether or not it asked for a read,
  // because the read valid waits for the tag hit and would otherwise reach every macro input.
  always_comb begin
    drain_select  = '0;
    drain_ready   = '0;
    drain_valid   = '0;
    through_valid = '0;
    for (int unsigned sub_idx = 0; sub_idx < SubArrays; sub_idx++) begin
      sub_slot[sub_idx] = s2_op_valid && (sub_of(rd_set_index) == SubIdxWidth'(sub_idx));
      for (int entry_idx = int'(WbDepth) - 1; entry_idx >= 0; entry_idx--) begin
        if (wb_valid_q[entry_idx] && (sub_of(wb_set_q[entry_idx]) == SubIdxWidth'(sub_idx))
            && !(staged_valid_q && wr_match[entry_idx])) begin
          drain_select[sub_idx] = '0;
          drain_select[sub_idx][entry_idx] = 1'b1;
        end
      end
      drain_ready[sub_idx] = (drain_select[sub_idx] != '0);
      drain_valid[sub_idx] = drain_ready[sub_idx] && !sub_slot[sub_idx];
      through_valid[sub_idx] = staged_valid_q && !wr_merge && !sub_slot[sub_idx]
                            && !drain_ready[sub_idx]
                            && (sub_of(staged_set_q) == SubIdxWidth'(sub_idx));
    end
  end

  assign wr_through = (through_valid != '0);

  always_comb begin
    draining = '0;
    for (int unsigned sub_idx = 0; sub_idx < SubArrays; sub_idx++) begin
      if (drain_valid[sub_idx]) begin
        draining |= drain_select[sub_idx];
      end
    end
  end

  // a draining entry is not reused in the same cycle; the hold leaves a free one
  assign entry_free = ~wb_valid_q;
  assign wr_alloc   = staged_valid_q && !wr_merge && !wr_through;

  always_comb begin
    alloc_select = '0;
    for (int entry_idx = int'(WbDepth) - 1; entry_idx >= 0; entry_idx--) begin
      if (entry_free[entry_idx]) begin
        alloc_select = '0;
        alloc_select[entry_idx] = 1'b1;
      end
    end
    if (!wr_alloc) begin
      alloc_select = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= '0;
    end else begin
      wb_valid_q <= (wb_valid_q & ~draining) | alloc_select;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry_idx = 0; entry_idx < WbDepth; entry_idx++) begin
      if (alloc_select[entry_idx]) begin
        wb_set_q[entry_idx] <= staged_set_q;
        wb_way_q[entry_idx] <= staged_way_q;
        wb_mask_q[entry_idx] <= staged_mask_q;
        wb_poison_q[entry_idx] <= staged_poison_q;
        wb_code_q[entry_idx] <= staged_code;
      end else if (staged_valid_q && wr_match[entry_idx]) begin
        wb_mask_q[entry_idx] <= wb_mask_q[entry_idx] | staged_mask_q;
        for (int unsigned word_idx = 0; word_idx < WordsPerLine; word_idx++) begin
          if (staged_mask_q[word_idx]) begin
            wb_poison_q[entry_idx][word_idx] <= staged_poison_q[word_idx];
            wb_code_q[entry_idx][word_idx]   <= staged_code[word_idx];
          end
        end
      end
    end
  end

  // s0 hold
  //
  // The hold is a flop that bounds the entries held after next cycle's staged write and
  // drains, with next cycle's s2 sub-array taken from the s1 operation. A staged write that does
  // not merge takes an entry only when that read blocks it. Otherwise it writes through or takes
  // the place of the entry that drains from its sub-array, which is then not counted as a drain.
  logic [SetWidth-1:0] s1_set_index;
  logic [WbDepth-1:0] entry_stays;
  logic [WbDepth-1:0] wb_valid_next;
  logic [SubArrays-1:0] next_sub_slot;
  logic [SubArrays-1:0] next_sub_entry;
  logic [SubArrays-1:0] next_sub_write;
  logic [CountWidth-1:0] next_count;
  logic [CountWidth-1:0] next_drains;
  logic next_merge;
  logic next_alloc;
  logic wb_hold_q;

  assign s1_set_index  = s1_set[SetWidth-1:0];
  assign entry_stays   = wb_valid_q & ~draining;
  assign wb_valid_next = entry_stays | alloc_select;

  always_comb begin
    next_count = '0;
    for (int unsigned entry_idx = 0; entry_idx < WbDepth; entry_idx++) begin
      next_count += CountWidth'(wb_valid_next[entry_idx]);
    end
    for (int unsigned sub_idx = 0; sub_idx < SubArrays; sub_idx++) begin
      next_sub_slot[sub_idx]  = s1_op_valid && (sub_of(s1_set_index) == SubIdxWidth'(sub_idx));
      next_sub_write[sub_idx] = wr_valid && (sub_of(wr_set_index) == SubIdxWidth'(sub_idx));
      next_sub_entry[sub_idx] = wr_alloc && (sub_of(staged_set_q) == SubIdxWidth'(sub_idx));
      for (int unsigned entry_idx = 0; entry_idx < WbDepth; entry_idx++) begin
        if (entry_stays[entry_idx] && (sub_of(wb_set_q[entry_idx]) == SubIdxWidth'(sub_idx))) begin
          next_sub_entry[sub_idx] = 1'b1;
        end
      end
    end
    next_merge = wr_alloc && (staged_set_q == wr_set_index) && (staged_way_q == wr_way_index);
    for (int unsigned entry_idx = 0; entry_idx < WbDepth; entry_idx++) begin
      if (entry_stays[entry_idx] && (wb_set_q[entry_idx] == wr_set_index)
          && (wb_way_q[entry_idx] == wr_way_index)) begin
        next_merge = 1'b1;
      end
    end
    next_alloc  = ((next_sub_write & next_sub_slot) != '0) && !next_merge;
    next_drains = '0;
    for (int unsigned sub_idx = 0; sub_idx < SubArrays; sub_idx++) begin
      next_drains += CountWidth'(next_sub_entry[sub_idx] && !next_sub_slot[sub_idx]
                                 && !next_sub_write[sub_idx]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_hold_q <= 1'b0;
    end else begin
      wb_hold_q <= (32'(next_count) + 32'(next_alloc))
          >= (32'(next_drains) + WbDepth - WbHoldMargin);
    end
  end

  assign wb_almost_full = wb_hold_q;

  // sub-arrays, with their inputs registered at the end of s2 and the access in s3
  logic [SubArrays-1:0][LineCodeWidth-1:0] sub_read_data;

  for (genvar sub_idx = 0; sub_idx < SubArrays; sub_idx++) begin : g_sub
    logic enable;
    logic [SubAddrWidth-1:0] addr;
    logic [WordsPerLine-1:0] write_mask;
    line_code_t write_code;
    line_code_t drain_code;
    logic [SetWidth-1:0] drain_set;
    logic [WayWidth-1:0] drain_way;
    logic [WordsPerLine-1:0] drain_mask;

    // one-hot select of the draining entry
    always_comb begin
      drain_code = '0;
      drain_set  = '0;
      drain_way  = '0;
      drain_mask = '0;
      for (int unsigned entry_idx = 0; entry_idx < WbDepth; entry_idx++) begin
        if (drain_select[sub_idx][entry_idx]) begin
          drain_code |= wb_code_q[entry_idx];
          drain_set |= wb_set_q[entry_idx];
          drain_way |= wb_way_q[entry_idx];
          drain_mask |= wb_mask_q[entry_idx];
        end
      end
    end

    assign enable = sub_slot[sub_idx] || drain_valid[sub_idx] || through_valid[sub_idx];

    always_comb begin
      if (sub_slot[sub_idx]) begin
        addr = sub_addr(rd_set_index, rd_way_index);
      end else if (drain_ready[sub_idx]) begin
        addr = sub_addr(drain_set, drain_way);
      end else begin
        addr = sub_addr(staged_set_q, staged_way_q);
      end
    end

    assign write_mask = drain_ready[sub_idx] ? drain_mask : staged_mask_q;
    assign write_code = drain_ready[sub_idx] ? drain_code : staged_code;

    ntw_ram_1p #(
        .Width    (LineCodeWidth),
        .Depth    (SubDepth),
        .Granule  (CodeWordWidth),
        .InputRegs(1'b1)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .enable(enable),
        .write(!sub_slot[sub_idx]),
        .addr(addr),
        .write_mask(write_mask),
        .write_data(write_code),
        .read_data(sub_read_data[sub_idx])
    );
  end

  // s3 forwarding from the buffer, the staged write and the write arriving this cycle, newest
  // last; every write not yet in the sub-array when the s3 access is made is among them
  localparam int unsigned LateWrites = 2;

  logic [WordsPerLine-1:0] s3_fwd_mask;
  logic [WordsPerLine-1:0] s3_fwd_poison;
  logic [DataWidth-1:0] s3_fwd_data;
  logic [LateWrites-1:0] late_hit;
  logic [LateWrites-1:0][WordsPerLine-1:0] late_mask;
  logic [LateWrites-1:0][WordsPerLine-1:0] late_poison;
  logic [LateWrites-1:0][DataWidth-1:0] late_data;

  // the staged write, then the write arriving this cycle
  assign late_hit[0] = staged_valid_q && (staged_set_q == s3_set_q) && (staged_way_q == s3_way_q);
  assign late_hit[1] = wr_valid && (wr_set_index == s3_set_q) && (wr_way_index == s3_way_q);
  assign late_mask   = {wr_word_mask, staged_mask_q};
  assign late_poison = {wr_poison, staged_poison_q};
  assign late_data   = {wr_data, staged_data_q};

  always_comb begin
    s3_fwd_mask   = '0;
    s3_fwd_poison = '0;
    s3_fwd_data   = '0;
    for (int unsigned entry_idx = 0; entry_idx < WbDepth; entry_idx++) begin
      if (wb_valid_q[entry_idx] && (wb_set_q[entry_idx] == s3_set_q)
          && (wb_way_q[entry_idx] == s3_way_q)) begin
        s3_fwd_mask |= wb_mask_q[entry_idx];
        s3_fwd_poison |= wb_poison_q[entry_idx];
        for (int unsigned word_idx = 0; word_idx < WordsPerLine; word_idx++) begin
          s3_fwd_data[word_idx*WordWidth+:WordWidth] |=
              wb_code_q[entry_idx][word_idx][WordWidth-1:0];
        end
      end
    end
    for (int unsigned late = 0; late < LateWrites; late++) begin
      if (late_hit[late]) begin
        for (int unsigned word_idx = 0; word_idx < WordsPerLine; word_idx++) begin
          if (late_mask[late][word_idx]) begin
            s3_fwd_mask[word_idx] = 1'b1;
            s3_fwd_poison[word_idx] = late_poison[late][word_idx];
            s3_fwd_data[word_idx*WordWidth+:WordWidth] =
                late_data[late][word_idx*WordWidth+:WordWidth];
          end
        end
      end
    end
  end

  // s3 to s4
  logic s4_valid_q;
  logic [SubIdxWidth-1:0] s4_sub_q;
  logic [WordsPerLine-1:0] s4_fwd_mask_q;
  logic [WordsPerLine-1:0] s4_fwd_poison_q;
  logic [DataWidth-1:0] s4_fwd_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_sub_q <= s3_sub;
      s4_fwd_mask_q <= s3_fwd_mask;
      s4_fwd_poison_q <= s3_fwd_poison;
      s4_fwd_data_q <= s3_fwd_data;
    end
  end

  // s4 decode
  line_code_t s4_code;

  assign s4_code = sub_read_data[s4_sub_q];
  assign s4_rd_valid = s4_valid_q;

  for (genvar word_idx = 0; word_idx < WordsPerLine; word_idx++) begin : g_decode
    logic [WordWidth-1:0] corrected;
    logic [EccWidth-1:0] syndrome;
    logic ce;
    logic ue;
    logic poison;
    logic forwarded;

    ntw_secded_dec #(
        .Width(WordWidth)
    ) u_dec (
        .data(s4_code[word_idx][WordWidth-1:0]),
        .check(s4_code[word_idx][CodeWordWidth-1:WordWidth]),
        .data_corrected(corrected),
        .syndrome(syndrome),
        .error_correctable(ce),
        .error_uncorrectable(ue)
    );

    assign forwarded = s4_fwd_mask_q[word_idx];
    assign poison = (syndrome == PoisonSyndrome);
    assign s4_rd_data[word_idx*WordWidth+:WordWidth] =
        forwarded ? s4_fwd_data_q[word_idx*WordWidth+:WordWidth] : corrected;
    assign s4_rd_poison[word_idx] = forwarded ? s4_fwd_poison_q[word_idx] : poison;
    assign s4_rd_ce[word_idx] = s4_valid_q && !forwarded && !poison && ce;
    assign s4_rd_ue[word_idx] = s4_valid_q && !forwarded && !poison && ue;
    assign s4_rd_syndrome[word_idx] = forwarded ? '0 : syndrome;
  end

endmodule
