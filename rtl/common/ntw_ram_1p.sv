module ntw_ram_1p #(
  parameter int unsigned Width = 64,
  parameter int unsigned Depth = 256,
  parameter int unsigned Granule = Width,
  parameter bit InputRegs = 1'b0,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned MaskWidth = Width / Granule
) (
  input logic clk,
  // only the input registers are reset
  /* verilator lint_off UNUSEDSIGNAL */
  input logic rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic enable,
  input logic write,
  input logic [AddrWidth-1:0] addr,
  input logic [MaskWidth-1:0] write_mask,
  input logic [Width-1:0] write_data,
  output logic [Width-1:0] read_data
);

`ifdef NTW_ASAP7_MACROS
  // candidate macros
  //
  // The macros have no write mask, so every mask granule gets its own
  // columns of macros and only the written granules are enabled. The
  // footprints are in 0.01 um2 and include the 2 um placement halo.
  localparam int unsigned Kinds = 3;
  localparam int unsigned KindWords[Kinds] = '{256, 2048, 256};
  localparam int unsigned KindBits[Kinds] = '{32, 39, 256};
  localparam int unsigned KindFootprint[Kinds] = '{56_856, 415_070, 327_800};

  function automatic int unsigned tile_count(input int unsigned words, input int unsigned bits);
    return ((Depth + words - 1) / words) * MaskWidth * ((Granule + bits - 1) / bits);
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < Kinds; kind++) begin
      if (tile_count(KindWords[kind], KindBits[kind]) * KindFootprint[kind]
          < tile_count(KindWords[best], KindBits[best]) * KindFootprint[best]) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = best_kind();
  localparam int unsigned MacroWords = KindWords[Kind];
  localparam int unsigned MacroBits = KindBits[Kind];
  localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
  localparam int unsigned Rows = (Depth + MacroWords - 1) / MacroWords;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned Columns = (Granule + MacroBits - 1) / MacroBits;
  localparam int unsigned PaddedWidth = Columns * MacroBits;

  // arrays the flow can still build from flops stay behavioral
  localparam bit UseMacros = Width * Depth > 4096;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_model

    // behavioral model, one cycle read latency after the input registers; a write returns no data
    logic [Width-1:0] memory_q[Depth];
    logic ram_enable;
    logic ram_write;
    logic [AddrWidth-1:0] ram_addr;
    logic [MaskWidth-1:0] ram_write_mask;
    logic [Width-1:0] ram_write_data;

    if (InputRegs) begin : g_input_regs
      logic enable_q;
      logic write_q;
      logic [AddrWidth-1:0] addr_q;
      logic [MaskWidth-1:0] write_mask_q;
      logic [Width-1:0] write_data_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          enable_q <= 1'b0;
        end else begin
          enable_q <= enable;
        end
      end

      always_ff @(posedge clk) begin
        if (enable) begin
          write_q <= write;
          addr_q  <= addr;
        end
      end

      always_ff @(posedge clk) begin
        if (enable && write) begin
          write_mask_q <= write_mask;
          write_data_q <= write_data;
        end
      end

      assign ram_enable = enable_q;
      assign ram_write = write_q;
      assign ram_addr = addr_q;
      assign ram_write_mask = write_mask_q;
      assign ram_write_data = write_data_q;
    end else begin : g_direct
      assign ram_enable = enable;
      assign ram_write = write;
      assign ram_addr = addr;
      assign ram_write_mask = write_mask;
      assign ram_write_data = write_data;
    end

    always_ff @(posedge clk) begin
      if (ram_enable && ram_write) begin
        for (int unsigned granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin
          if (ram_write_mask[granule_idx]) begin
            memory_q[ram_addr][granule_idx*Granule+:Granule] <=
                ram_write_data[granule_idx*Granule+:Granule];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (ram_enable && !ram_write) begin
        read_data <= memory_q[ram_addr];
      end
    end

  end
`ifdef NTW_ASAP7_MACROS
  else begin : g_macro

    // macro inputs per granule, and the select per row and granule
    logic [MaskWidth-1:0][AddrWidth-1:0] granule_addr;
    logic [MaskWidth-1:0] granule_write;
    logic [MaskWidth-1:0][Granule-1:0] granule_write_data;
    logic [Rows-1:0][MaskWidth-1:0] tile_select;
    logic read_issue;
    logic [RowWidth-1:0] read_row;

    function automatic logic [RowWidth-1:0] row_of(input logic [AddrWidth-1:0] address);
      if (Rows > 1) begin
        return RowWidth'(address >> MacroAddrWidth);
      end
      return '0;
    endfunction

    if (InputRegs) begin : g_input_regs
      logic enable_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          enable_q <= 1'b0;
        end else begin
          enable_q <= enable;
        end
      end

      for (genvar granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin : g_granule
        logic [AddrWidth-1:0] addr_q;
        logic write_q;
        logic [Granule-1:0] write_data_q;

        // Each granule keeps its own copy of the address and write flops, so that one flop drives
        // at most Rows * Columns macros. The keep attribute stops synthesis from merging the
        // copies back into one net that reaches every macro of the array.
        (* keep *)
        always_ff @(posedge clk) begin
          if (enable) begin
            addr_q  <= addr;
            write_q <= write;
          end
        end

        always_ff @(posedge clk) begin
          if (enable && write && write_mask[granule_idx]) begin
            write_data_q <= write_data[granule_idx*Granule+:Granule];
          end
        end

        for (genvar row_idx = 0; row_idx < Rows; row_idx++) begin : g_row
          logic select_q;

          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              select_q <= 1'b0;
            end else begin
              select_q <= enable && (row_of(addr) == RowWidth'(row_idx))
                  && (!write || write_mask[granule_idx]);
            end
          end

          assign tile_select[row_idx][granule_idx] = select_q;
        end

        assign granule_addr[granule_idx] = addr_q;
        assign granule_write[granule_idx] = write_q;
        assign granule_write_data[granule_idx] = write_data_q;
      end

      assign read_issue = enable_q && !granule_write[0];
      assign read_row = row_of(granule_addr[0]);
    end else begin : g_direct
      for (genvar granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin : g_granule
        for (genvar row_idx = 0; row_idx < Rows; row_idx++) begin : g_row
          assign tile_select[row_idx][granule_idx] = enable
              && (row_of(addr) == RowWidth'(row_idx)) && (!write || write_mask[granule_idx]);
        end

        assign granule_addr[granule_idx] = addr;
        assign granule_write[granule_idx] = write;
        assign granule_write_data[granule_idx] = write_data[granule_idx*Granule+:Granule];
      end

      assign read_issue = enable && !write;
      assign read_row = row_of(addr);
    end

    // the row of the last read picks the output; it needs no reset because
    // read_data is only defined in the cycle after a read
    logic [RowWidth-1:0] read_row_q;

    always_ff @(posedge clk) begin
      if (read_issue) begin
        read_row_q <= read_row;
      end
    end

    logic [Rows-1:0][MaskWidth-1:0][PaddedWidth-1:0] tile_read_data;

    for (genvar row_idx = 0; row_idx < Rows; row_idx++) begin : g_row
      for (genvar granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin : g_granule
        logic select;
        logic write_enable;
        logic [MacroAddrWidth-1:0] macro_addr;
        logic [PaddedWidth-1:0] padded_write_data;

        assign select = tile_select[row_idx][granule_idx];
        assign write_enable = granule_write[granule_idx];
        assign macro_addr = MacroAddrWidth'(granule_addr[granule_idx]);
        assign padded_write_data = PaddedWidth'(granule_write_data[granule_idx]);

        for (genvar column_idx = 0; column_idx < Columns; column_idx++) begin : g_column
          logic [MacroBits-1:0] column_write_data;
          logic [MacroBits-1:0] column_read_data;

          assign column_write_data = padded_write_data[column_idx*MacroBits+:MacroBits];
          assign tile_read_data[row_idx][granule_idx][column_idx*MacroBits+:MacroBits] =
              column_read_data;

          if (Kind == 0) begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write_enable),
              .addr_in(macro_addr),
              .wd_in(column_write_data),
              .rd_out(column_read_data)
            );
          end else if (Kind == 1) begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write_enable),
              .addr_in(macro_addr),
              .wd_in(column_write_data),
              .rd_out(column_read_data)
            );
          end else begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write_enable),
              .addr_in(macro_addr),
              .wd_in(column_write_data),
              .rd_out(column_read_data)
            );
          end
        end
      end
    end

    always_comb begin
      for (int unsigned granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin
        read_data[granule_idx*Granule+:Granule] =
            tile_read_data[read_row_q][granule_idx][Granule-1:0];
      end
    end

  end
`endif

endmodule
