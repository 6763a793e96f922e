module ntw_ram_1p #(
  parameter int unsigned Width = 64,
  parameter int unsigned Depth = 256,
  parameter int unsigned Granule = Width,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned MaskWidth = Width / Granule
) (
  input logic clk,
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

    // behavioral model, one cycle read latency; a write returns no data
    logic [Width-1:0] memory_q[Depth];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        for (int unsigned granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin
          if (write_mask[granule_idx]) begin
            memory_q[addr][granule_idx*Granule+:Granule] <=
                write_data[granule_idx*Granule+:Granule];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data <= memory_q[addr];
      end
    end

  end
`ifdef NTW_ASAP7_MACROS
  else begin : g_macro

    logic [RowWidth-1:0] row;
    logic [MacroAddrWidth-1:0] macro_addr;

    if (Rows > 1) begin : g_rows
      assign row = addr[AddrWidth-1:MacroAddrWidth];
      assign macro_addr = addr[MacroAddrWidth-1:0];
    end else begin : g_single_row
      assign row = '0;
      assign macro_addr = MacroAddrWidth'(addr);
    end

    // the row of the last read picks the output; it needs no reset because
    // read_data is only defined in the cycle after a read
    logic [RowWidth-1:0] read_row_q;

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_row_q <= row;
      end
    end

    logic [Rows-1:0][MaskWidth-1:0][PaddedWidth-1:0] tile_read_data;

    for (genvar row_idx = 0; row_idx < Rows; row_idx++) begin : g_row
      for (genvar granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin : g_granule
        logic select;
        logic [PaddedWidth-1:0] granule_write_data;

        assign select = enable && (row == RowWidth'(row_idx))
            && (!write || write_mask[granule_idx]);
        assign granule_write_data = PaddedWidth'(write_data[granule_idx*Granule+:Granule]);

        for (genvar column_idx = 0; column_idx < Columns; column_idx++) begin : g_column
          logic [MacroBits-1:0] column_write_data;
          logic [MacroBits-1:0] column_read_data;

          assign column_write_data = granule_write_data[column_idx*MacroBits+:MacroBits];
          assign tile_read_data[row_idx][granule_idx][column_idx*MacroBits+:MacroBits] =
              column_read_data;

          if (Kind == 0) begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write),
              .addr_in(macro_addr),
              .wd_in(column_write_data),
              .rd_out(column_read_data)
            );
          end else if (Kind == 1) begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write),
              .addr_in(macro_addr),
              .wd_in(column_write_data),
              .rd_out(column_read_data)
            );
          end else begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write),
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
