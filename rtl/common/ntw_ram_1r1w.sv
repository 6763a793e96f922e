module ntw_ram_1r1w #(
  parameter int unsigned Width = 64,
  parameter int unsigned Depth = 256,
  parameter int unsigned Granule = Width,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned MaskWidth = Width / Granule
) (
  input logic clk,
  input logic read_enable,
  input logic [AddrWidth-1:0] read_addr,
  output logic [Width-1:0] read_data,
  input logic write_enable,
  input logic [AddrWidth-1:0] write_addr,
  input logic [MaskWidth-1:0] write_mask,
  input logic [Width-1:0] write_data
);

`ifdef NTW_ASAP7_MACROS
  // candidate macros
  //
  // The register files have a bit write mask, so granules share macros and
  // the granule mask is widened to bits. The footprints are in 0.01 um2 and
  // include the 2 um placement halo.
  localparam int unsigned Kinds = 3;
  localparam int unsigned KindWords[Kinds] = '{32, 64, 128};
  localparam int unsigned KindBits[Kinds] = '{46, 64, 64};
  localparam int unsigned KindFootprint[Kinds] = '{20_966, 39_552, 46_474};

  function automatic int unsigned tile_count(input int unsigned words, input int unsigned bits);
    return ((Depth + words - 1) / words) * ((Width + bits - 1) / bits);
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
  localparam int unsigned Columns = (Width + MacroBits - 1) / MacroBits;
  localparam int unsigned PaddedWidth = Columns * MacroBits;

  // arrays the flow can still build from flops stay behavioral
  localparam bit UseMacros = Width * Depth > 4096;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_model

    // behavioral model, one cycle read latency; a read and a write to one
    // address in the same cycle return the old contents
    logic [Width-1:0] memory_q[Depth];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        for (int unsigned granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin
          if (write_mask[granule_idx]) begin
            memory_q[write_addr][granule_idx*Granule+:Granule] <=
                write_data[granule_idx*Granule+:Granule];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory_q[read_addr];
      end
    end

  end
`ifdef NTW_ASAP7_MACROS
  else begin : g_macro

    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [MacroAddrWidth-1:0] macro_read_addr;
    logic [MacroAddrWidth-1:0] macro_write_addr;

    if (Rows > 1) begin : g_rows
      assign read_row = read_addr[AddrWidth-1:MacroAddrWidth];
      assign write_row = write_addr[AddrWidth-1:MacroAddrWidth];
      assign macro_read_addr = read_addr[MacroAddrWidth-1:0];
      assign macro_write_addr = write_addr[MacroAddrWidth-1:0];
    end else begin : g_single_row
      assign read_row = '0;
      assign write_row = '0;
      assign macro_read_addr = MacroAddrWidth'(read_addr);
      assign macro_write_addr = MacroAddrWidth'(write_addr);
    end

    // bit mask
    logic [PaddedWidth-1:0] padded_write_mask;
    logic [PaddedWidth-1:0] padded_write_data;

    always_comb begin
      padded_write_mask = '0;
      for (int unsigned granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin
        padded_write_mask[granule_idx*Granule+:Granule] = {Granule{write_mask[granule_idx]}};
      end
    end

    assign padded_write_data = PaddedWidth'(write_data);

    // the row of the last read picks the output; it needs no reset because
    // read_data is only defined in the cycle after a read
    logic [RowWidth-1:0] read_row_q;

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    logic [Rows-1:0][PaddedWidth-1:0] tile_read_data;

    for (genvar row_idx = 0; row_idx < Rows; row_idx++) begin : g_row
      logic row_read;
      logic row_write;

      assign row_read = read_enable && (read_row == RowWidth'(row_idx));
      assign row_write = write_enable && (write_row == RowWidth'(row_idx));

      for (genvar column_idx = 0; column_idx < Columns; column_idx++) begin : g_column
        logic [MacroBits-1:0] column_write_data;
        logic [MacroBits-1:0] column_write_mask;
        logic [MacroBits-1:0] column_read_data;

        assign column_write_data = padded_write_data[column_idx*MacroBits+:MacroBits];
        assign column_write_mask = padded_write_mask[column_idx*MacroBits+:MacroBits];
        assign tile_read_data[row_idx][column_idx*MacroBits+:MacroBits] = column_read_data;

        if (Kind == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(row_read),
            .raddr_in(macro_read_addr),
            .rdata_out(column_read_data),
            .wen_in(row_write),
            .waddr_in(macro_write_addr),
            .wmask_in(column_write_mask),
            .wdata_in(column_write_data)
          );
        end else if (Kind == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(row_read),
            .raddr_in(macro_read_addr),
            .rdata_out(column_read_data),
            .wen_in(row_write),
            .waddr_in(macro_write_addr),
            .wmask_in(column_write_mask),
            .wdata_in(column_write_data)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(row_read),
            .raddr_in(macro_read_addr),
            .rdata_out(column_read_data),
            .wen_in(row_write),
            .waddr_in(macro_write_addr),
            .wmask_in(column_write_mask),
            .wdata_in(column_write_data)
          );
        end
      end
    end

    assign read_data = tile_read_data[read_row_q][Width-1:0];

  end
`endif

endmodule
