module ntw_devmem_port
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter int unsigned ManagerId = 0,
    localparam int unsigned GroupBanks = Cfg.num_banks / Cfg.num_axi
) (
    input logic clk,
    input logic rst_n,

    // banks of this group
    input logic [GroupBanks-1:0] bank_mem_rd_valid,
    output logic [GroupBanks-1:0] mem_bank_rd_ready,
    input mem_rd_req_t [GroupBanks-1:0] bank_mem_rd,
    output logic [GroupBanks-1:0] mem_bank_rd_valid,
    output mem_rd_rsp_t [GroupBanks-1:0] mem_bank_rd,
    input logic [GroupBanks-1:0] bank_mem_wr_valid,
    output logic [GroupBanks-1:0] mem_bank_wr_ready,
    input mem_wr_req_t [GroupBanks-1:0] bank_mem_wr,
    output logic [GroupBanks-1:0] mem_bank_wr_rsp_valid,
    output mem_wr_rsp_t [GroupBanks-1:0] mem_bank_wr_rsp,

    // bias table traffic, used on manager 0 only
    input logic bias_mem_rd_valid,
    output logic mem_bias_rd_ready,
    input mem_rd_req_t bias_mem_rd,
    output logic mem_bias_rd_valid,
    output mem_rd_rsp_t mem_bias_rd,
    input logic bias_mem_wr_valid,
    output logic mem_bias_wr_ready,
    input mem_wr_req_t bias_mem_wr,
    output logic mem_bias_wr_rsp_valid,
    output mem_wr_rsp_t mem_bias_wr_rsp,

    // write errors for the log
    output logic mem_ctrl_err_valid,
    output err_rec_t mem_ctrl_err,

    // AXI4 manager
    output logic axi_aw_valid,
    input logic axi_aw_ready,
    output axi_ax_t axi_aw,
    output logic axi_w_valid,
    input logic axi_w_ready,
    output axi_w_t axi_w,
    input logic axi_b_valid,
    output logic axi_b_ready,
    input axi_b_t axi_b,
    output logic axi_ar_valid,
    input logic axi_ar_ready,
    output axi_ax_t axi_ar,
    input logic axi_r_valid,
    output logic axi_r_ready,
    input axi_r_t axi_r
);

  localparam int unsigned Sources = GroupBanks + 1;
  localparam int unsigned BiasSource = GroupBanks;
  localparam int unsigned SourceWidth = $clog2(Sources);
  localparam int unsigned ReadLimit = Cfg.axi_reads;
  localparam int unsigned ReadCountWidth = $clog2(Cfg.axi_reads + 1);
  localparam logic HasBias = (ManagerId == 0);
  localparam logic [7:0] BeatLen = 8'd0;
  localparam logic [2:0] BeatSize = 3'd6;
  localparam logic [1:0] BurstIncr = 2'b01;

  function automatic logic [BankIdWidth-1:0] global_bank(input logic from_bias,
                                                         input logic [1:0] bank);
    return from_bias ? '0 : BankIdWidth'(ManagerId * GroupBanks) + BankIdWidth'(bank);
  endfunction

  // ports open one cycle after reset so nothing is taken while in reset
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // read sources
  logic [Sources-1:0] read_request;
  mem_rd_req_t read_source[Sources];

  always_comb begin
    for (int unsigned bank = 0; bank < GroupBanks; bank++) begin
      read_request[bank] = bank_mem_rd_valid[bank];
      read_source[bank]  = bank_mem_rd[bank];
    end
    read_request[BiasSource] = HasBias && bias_mem_rd_valid;
    read_source[BiasSource]  = bias_mem_rd;
  end

  // read commands of each source
  axi_ax_t [Sources-1:0] read_command;

  always_comb begin
    for (int unsigned source = 0; source < Sources; source++) begin
      read_command[source].id.from_bias = (source == BiasSource);
      read_command[source].id.bank = (source == BiasSource) ? '0 : 2'(source);
      read_command[source].id.index = read_source[source].index;
      read_command[source].addr = {read_source[source].line_addr, LineOffsetWidth'(0)};
      read_command[source].len = BeatLen;
      read_command[source].size = BeatSize;
      read_command[source].burst = BurstIncr;
    end
  end

  // read arbitration into the AR output register
  logic [ReadCountWidth-1:0] reads_q;
  logic read_room;
  logic ar_load;
  logic [Sources-1:0] read_ready;
  axi_ax_t unused_read_next;
  logic r_fire;

  // a read counts from the AR register load to the R transfer
  assign read_room = (reads_q != ReadCountWidth'(ReadLimit));

  ntw_rr_arb_reg #(
      .T(axi_ax_t),
      .Width(Sources)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .enable(active_q && read_room),
      .in_valid(read_request),
      .in_ready(read_ready),
      .in_data(read_command),
      .load(ar_load),
      .load_data(unused_read_next),
      .out_valid(axi_ar_valid),
      .out_ready(axi_ar_ready),
      .out_data(axi_ar)
  );

  assign mem_bank_rd_ready = read_ready[GroupBanks-1:0];
  assign mem_bias_rd_ready = read_ready[BiasSource];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (ar_load != r_fire) begin
      reads_q <= ar_load ? reads_q + 1'b1 : reads_q - 1'b1;
    end
  end

  // read data routing register; the banks never refuse a fill
  logic   r_valid_q;
  // rlast is always 1 on single beats and is checked only in the checker
  /* verilator lint_off UNUSEDSIGNAL */
  axi_r_t r_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   r_error;

  assign axi_r_ready = active_q;
  assign r_fire = axi_r_valid && axi_r_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      r_q <= axi_r;
    end
  end

  assign r_error = (r_q.resp == AXI_SLVERR) || (r_q.resp == AXI_DECERR);

  // read records for the error log
  logic r_log;
  logic r_poison_log;

  assign r_log = r_valid_q && r_error;
  assign r_poison_log = r_valid_q && r_q.id.from_bias && r_q.user && !r_error;

  always_comb begin
    for (int unsigned bank = 0; bank < GroupBanks; bank++) begin
      mem_bank_rd_valid[bank]  = r_valid_q && !r_q.id.from_bias && (r_q.id.bank == 2'(bank));
      mem_bank_rd[bank].index  = r_q.id.index;
      mem_bank_rd[bank].data   = r_q.data;
      mem_bank_rd[bank].poison = r_q.user || r_error;
      mem_bank_rd[bank].error  = r_error;
    end
    mem_bias_rd_valid  = HasBias && r_valid_q && r_q.id.from_bias;
    mem_bias_rd.index  = r_q.id.index;
    mem_bias_rd.data   = r_q.data;
    mem_bias_rd.poison = r_q.user || r_error;
    mem_bias_rd.error  = r_error;
  end

  // write sources
  logic [Sources-1:0] write_request;
  mem_wr_req_t write_source[Sources];

  always_comb begin
    for (int unsigned bank = 0; bank < GroupBanks; bank++) begin
      write_request[bank] = bank_mem_wr_valid[bank];
      write_source[bank]  = bank_mem_wr[bank];
    end
    write_request[BiasSource] = HasBias && bias_mem_wr_valid;
    write_source[BiasSource]  = bias_mem_wr;
  end

  // write arbitration into the AW and W output registers, presented together
  logic aw_valid_q;
  logic w_valid_q;
  axi_ax_t aw_q;
  axi_w_t w_q;
  logic write_free;
  logic write_load;
  logic [Sources-1:0] write_grant;
  logic [SourceWidth-1:0] write_winner;

  assign write_free   = (!aw_valid_q || axi_aw_ready) && (!w_valid_q || axi_w_ready);
  assign write_load   = active_q && write_free && (write_request != '0);
  assign write_winner = SourceWidth'(onehot_index(OnehotWidth'(write_grant)));

  ntw_rr_arb #(
      .Width(Sources)
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(write_request),
      .advance(write_load),
      .grant(write_grant)
  );

  always_comb begin
    for (int unsigned bank = 0; bank < GroupBanks; bank++) begin
      mem_bank_wr_ready[bank] = write_load && write_grant[bank];
    end
    mem_bias_wr_ready = write_load && write_grant[BiasSource];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      if (write_load) begin
        aw_valid_q <= 1'b1;
        w_valid_q  <= 1'b1;
      end else begin
        if (axi_aw_ready) begin
          aw_valid_q <= 1'b0;
        end
        if (axi_w_ready) begin
          w_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      aw_q.id.from_bias <= (write_winner == SourceWidth'(BiasSource));
      aw_q.id.bank <= (write_winner == SourceWidth'(BiasSource)) ? '0 : 2'(write_winner);
      aw_q.id.index <= write_source[write_winner].index;
      aw_q.addr <= {write_source[write_winner].line_addr, LineOffsetWidth'(0)};
      aw_q.len <= BeatLen;
      aw_q.size <= BeatSize;
      aw_q.burst <= BurstIncr;
      w_q.data <= write_source[write_winner].data;
      w_q.strb <= '1;
      w_q.last <= 1'b1;
      w_q.user <= write_source[write_winner].poison;
    end
  end

  assign axi_aw_valid = aw_valid_q;
  assign axi_aw = aw_q;
  assign axi_w_valid = w_valid_q;
  assign axi_w = w_q;

  // write response routing register
  logic   b_valid_q;
  axi_b_t b_q;
  logic   b_error;
  logic   b_hold;
  logic   b_advance;
  logic   b_fire;

  assign b_error = (b_q.resp == AXI_SLVERR) || (b_q.resp == AXI_DECERR);

  // a read record takes the log port first, and the write response waits a cycle
  assign b_hold = b_valid_q && b_error && (r_log || r_poison_log);
  assign b_advance = b_valid_q && !b_hold;
  assign axi_b_ready = active_q && (!b_valid_q || b_advance);
  assign b_fire = axi_b_valid && axi_b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      if (b_fire) begin
        b_valid_q <= 1'b1;
      end else if (b_advance) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      b_q <= axi_b;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < GroupBanks; bank++) begin
      mem_bank_wr_rsp_valid[bank] = b_advance && !b_q.id.from_bias && (b_q.id.bank == 2'(bank));
      mem_bank_wr_rsp[bank].index = b_q.id.index;
      mem_bank_wr_rsp[bank].error = b_error;
    end
    mem_bias_wr_rsp_valid = HasBias && b_advance && b_q.id.from_bias;
    mem_bias_wr_rsp.index = b_q.id.index;
    mem_bias_wr_rsp.error = b_error;
  end

  // error log: read errors, poisoned table reads, then write errors
  axi_id_t   log_id;
  axi_resp_e log_resp;

  always_comb begin
    mem_ctrl_err_valid = r_log || r_poison_log || (b_advance && b_error);
    log_id = (r_log || r_poison_log) ? r_q.id : b_q.id;
    log_resp = (r_log || r_poison_log) ? r_q.resp : b_q.resp;
    mem_ctrl_err = '0;
    mem_ctrl_err.kind = r_log ? ERR_AXI_READ : (r_poison_log ? ERR_POISON_IN : ERR_AXI_WRITE);
    mem_ctrl_err.bank = global_bank(log_id.from_bias, log_id.bank);
    mem_ctrl_err.set = SetIdxWidth'(log_id.index);
    mem_ctrl_err.way = WayIdxWidth'(log_id.from_bias);
    mem_ctrl_err.syndrome = EccWidth'(log_resp);
  end

endmodule
