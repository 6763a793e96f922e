module ntw_ctrl_counters
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter int unsigned Counters = 24,
    localparam int unsigned GroupSizeWidth = 4,
    localparam int unsigned CounterWidth = 64
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_counters_clear,

    // events
    input logic [Cfg.num_ports-1:0] router_ctrl_read,
    input logic [Cfg.num_ports-1:0] router_ctrl_write,
    input logic [Cfg.num_ports-1:0] router_ctrl_atomic,
    input logic [Cfg.num_ports-1:0][GroupSizeWidth-1:0] router_ctrl_group_size,
    input bank_events_t [Cfg.num_banks-1:0] bank_ctrl_events,
    input logic host_ctrl_event_message,
    input logic host_ctrl_event_snoop,
    input logic bias_ctrl_event_flip,
    input logic bias_ctrl_event_flip_abort,

    output logic [Counters-1:0][CounterWidth-1:0] counters_ctrl_value
);

  localparam int unsigned IncrementWidth = $clog2(2 * MaxBanks + 1);
  localparam int unsigned GroupSizes = 8;
  localparam int unsigned ChainBins = 5;

  // counter numbers, as laid out in the register map
  localparam int unsigned CntRead = 0;
  localparam int unsigned CntWrite = 1;
  localparam int unsigned CntAtomic = 2;
  localparam int unsigned CntHit = 3;
  localparam int unsigned CntMiss = 4;
  localparam int unsigned CntHostMessage = 5;
  localparam int unsigned CntSnoop = 6;
  localparam int unsigned CntFlip = 7;
  localparam int unsigned CntEccCorrected = 8;
  localparam int unsigned CntEccUncorrected = 9;
  localparam int unsigned CntFlipAbort = 10;
  localparam int unsigned CntGroupFirst = 11;
  localparam int unsigned CntChainFirst = CntGroupFirst + GroupSizes;

  if (Counters != CntChainFirst + ChainBins) begin : g_count_check
    $error("counter count does not match the register map");
  end

  // event register
  logic [Cfg.num_ports-1:0] read_q;
  logic [Cfg.num_ports-1:0] write_q;
  logic [Cfg.num_ports-1:0] atomic_q;
  logic [Cfg.num_ports-1:0][GroupSizeWidth-1:0] group_size_q;
  logic [Cfg.num_banks-1:0] hit_q;
  logic [Cfg.num_banks-1:0] miss_q;
  logic [Cfg.num_banks-1:0] ecc_ce_q;
  logic [Cfg.num_banks-1:0] ecc_ue_q;
  logic [Cfg.num_banks-1:0] tag_ce_q;
  logic [Cfg.num_banks-1:0] tag_ue_q;
  logic [Cfg.num_banks-1:0] chain_valid_q;
  logic [Cfg.num_banks-1:0][5:0] chain_length_q;
  logic message_q;
  logic snoop_q;
  logic flip_q;
  logic flip_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      write_q <= '0;
      atomic_q <= '0;
      group_size_q <= '0;
      hit_q <= '0;
      miss_q <= '0;
      ecc_ce_q <= '0;
      ecc_ue_q <= '0;
      tag_ce_q <= '0;
      tag_ue_q <= '0;
      chain_valid_q <= '0;
      chain_length_q <= '0;
      message_q <= 1'b0;
      snoop_q <= 1'b0;
      flip_q <= 1'b0;
      flip_abort_q <= 1'b0;
    end else begin
      read_q <= router_ctrl_read;
      write_q <= router_ctrl_write;
      atomic_q <= router_ctrl_atomic;
      group_size_q <= router_ctrl_group_size;
      for (int unsigned bank = 0; bank < Cfg.num_banks; bank++) begin
        hit_q[bank] <= bank_ctrl_events[bank].hit;
        miss_q[bank] <= bank_ctrl_events[bank].miss;
        ecc_ce_q[bank] <= bank_ctrl_events[bank].ecc_ce;
        ecc_ue_q[bank] <= bank_ctrl_events[bank].ecc_ue;
        tag_ce_q[bank] <= bank_ctrl_events[bank].tag_ce;
        tag_ue_q[bank] <= bank_ctrl_events[bank].tag_ue;
        chain_valid_q[bank] <= bank_ctrl_events[bank].chain_valid;
        chain_length_q[bank] <= bank_ctrl_events[bank].chain_length;
      end
      message_q <= host_ctrl_event_message;
      snoop_q <= host_ctrl_event_snoop;
      flip_q <= bias_ctrl_event_flip;
      flip_abort_q <= bias_ctrl_event_flip_abort;
    end
  end

  // the chain histogram bins are 1, 2 to 3, 4 to 7, 8 to 15 and 16 or more
  function automatic logic [ChainBins-1:0] chain_bin(input logic [5:0] length);
    logic [ChainBins-1:0] bin;
    bin = '0;
    if (length >= 6'd16) begin
      bin[4] = 1'b1;
    end else if (length >= 6'd8) begin
      bin[3] = 1'b1;
    end else if (length >= 6'd4) begin
      bin[2] = 1'b1;
    end else if (length >= 6'd2) begin
      bin[1] = 1'b1;
    end else if (length == 6'd1) begin
      bin[0] = 1'b1;
    end
    return bin;
  endfunction

  // increments per cycle
  logic [Counters-1:0][IncrementWidth-1:0] increment;

  always_comb begin
    increment = '0;
    for (int unsigned port = 0; port < Cfg.num_ports; port++) begin
      increment[CntRead] += IncrementWidth'(read_q[port]);
      increment[CntWrite] += IncrementWidth'(write_q[port]);
      increment[CntAtomic] += IncrementWidth'(atomic_q[port]);
      for (int unsigned size = 1; size <= GroupSizes; size++) begin
        if (group_size_q[port] == GroupSizeWidth'(size)) begin
          increment[CntGroupFirst+size-1] += 1'b1;
        end
      end
    end
    for (int unsigned bank = 0; bank < Cfg.num_banks; bank++) begin
      increment[CntHit] += IncrementWidth'(hit_q[bank]);
      increment[CntMiss] += IncrementWidth'(miss_q[bank]);
      increment[CntEccCorrected] += IncrementWidth'(ecc_ce_q[bank]);
      increment[CntEccUncorrected] += IncrementWidth'(ecc_ue_q[bank]);
      increment[CntEccCorrected] += IncrementWidth'(tag_ce_q[bank]);
      increment[CntEccUncorrected] += IncrementWidth'(tag_ue_q[bank]);
      for (int unsigned bin = 0; bin < ChainBins; bin++) begin
        if (chain_valid_q[bank] && chain_bin(chain_length_q[bank]) [bin]) begin
          increment[CntChainFirst+bin] += 1'b1;
        end
      end
    end
    increment[CntHostMessage] = IncrementWidth'(message_q);
    increment[CntSnoop] = IncrementWidth'(snoop_q);
    increment[CntFlip] = IncrementWidth'(flip_q);
    increment[CntFlipAbort] = IncrementWidth'(flip_abort_q);
  end

  // counters
  logic [Counters-1:0][CounterWidth-1:0] value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q <= '0;
    end else begin
      for (int unsigned counter = 0; counter < Counters; counter++) begin
        if (ctrl_counters_clear) begin
          value_q[counter] <= '0;
        end else if (increment[counter] != '0) begin
          value_q[counter] <= value_q[counter] + CounterWidth'(increment[counter]);
        end
      end
    end
  end

  assign counters_ctrl_value = value_q;

endmodule
