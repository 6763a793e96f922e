module ntw_ram_1r1w #(
  parameter int unsigned Width = 64,
  parameter int unsigned Depth = 256,
  parameter int unsigned Granule = Width,
  parameter bit WriteInputRegs = 1'b0,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned MaskWidth = Width / Granule
) (
  input logic clk,
  // only the write input registers are reset
  /* verilator lint_off UNUSEDSIGNAL */
  input logic rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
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
    logic ram_write_enable;
    logic [AddrWidth-1:0] ram_write_addr;
    logic [MaskWidth-1:0] ram_write_mask;
    logic [Width-1:0] ram_write_data;

    if (WriteInputRegs) begin : g_write_regs
      logic write_enable_q;
      logic [AddrWidth-1:0] write_addr_q;
      logic [MaskWidth-1:0] write_mask_q;
      logic [Width-1:0] write_data_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_enable_q <= 1'b0;
        end else begin
          write_enable_q <= write_enable;
        end
      end

      always_ff @(posedge clk) begin
        if (write_enable) begin
          write_addr_q <= write_addr;
          write_mask_q <= write_mask;
        end
      end

      for (genvar granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin : g_granule
        always_ff @(posedge clk) begin
          if (write_enable && write_mask[granule_idx]) begin
            write_data_q[granule_idx*Granule+:Granule] <= write_data[granule_idx*Granule+:Granule];
          end
        end
      end

      assign ram_write_enable = write_enable_q;
      assign ram_write_addr = write_addr_q;
      assign ram_write_mask = write_mask_q;
      assign ram_write_data = write_data_q;
    end else begin : g_direct
      assign ram_write_enable = write_enable;
      assign ram_write_addr = write_addr;
      assign ram_write_mask = write_mask;
      assign ram_write_data = write_data;
    end

    always_ff @(posedge clk) begin
      if (ram_write_enable) begin
        for (int unsigned granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin
          if (ram_write_mask[granule_idx]) begin
            memory_q[ram_write_addr][granule_idx*Granule+:Granule] <=
                ram_write_data[granule_idx*Granule+:Granule];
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

    function automatic logic [RowWidth-1:0] row_of(input logic [AddrWidth-1:0] address);
      if (Rows > 1) begin
        return RowWidth'(address >> MacroAddrWidth);
      end
      return '0;
    endfunction

    // bit mask
    logic [PaddedWidth-1:0] padded_write_mask;

    always_comb begin
      padded_write_mask = '0;
      for (int unsigned granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin
        padded_write_mask[granule_idx*Granule+:Granule] = {Granule{write_mask[granule_idx]}};
      end
    end

    // macro write inputs per tile
    logic [Rows-1:0][Columns-1:0] tile_write;
    logic [Rows-1:0][Columns-1:0][MacroBits-1:0] tile_write_mask;
    logic [Columns-1:0][MacroAddrWidth-1:0] column_write_addr;
    logic [PaddedWidth-1:0] macro_write_data;

    if (WriteInputRegs) begin : g_write_regs
      logic [Width-1:0] write_data_q;

      for (genvar granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin : g_granule
        always_ff @(posedge clk) begin
          if (write_enable && write_mask[granule_idx]) begin
            write_data_q[granule_idx*Granule+:Granule] <= write_data[granule_idx*Granule+:Granule];
          end
        end
      end

      for (genvar column_idx = 0; column_idx < Columns; column_idx++) begin : g_column
        logic [MacroAddrWidth-1:0] addr_q;

        // Each column keeps its own copy of the address, and each tile its own write and mask
        // flops, so that no flop drives more than one column of macros. The keep attribute stops
        // synthesis from merging the copies back into one net that reaches every macro.
        (* keep *)
        always_ff @(posedge clk) begin
          if (write_enable) begin
            addr_q <= MacroAddrWidth'(write_addr);
          end
        end

        for (genvar row_idx = 0; row_idx < Rows; row_idx++) begin : g_row
          logic write_q;
          logic [MacroBits-1:0] mask_q;

          (* keep *)
          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              write_q <= 1'b0;
            end else begin
              write_q <= write_enable && (row_of(write_addr) == RowWidth'(row_idx))
                  && (padded_write_mask[column_idx*MacroBits+:MacroBits] != '0);
            end
          end

          (* keep *)
          always_ff @(posedge clk) begin
            if (write_enable) begin
              mask_q <= padded_write_mask[column_idx*MacroBits+:MacroBits];
            end
          end

          assign tile_write[row_idx][column_idx] = write_q;
          assign tile_write_mask[row_idx][column_idx] = mask_q;
        end

        assign column_write_addr[column_idx] = addr_q;
      end

      assign macro_write_data = PaddedWidth'(write_data_q);
    end else begin : g_direct
      for (genvar column_idx = 0; column_idx < Columns; column_idx++) begin : g_column
        for (genvar row_idx = 0; row_idx < Rows; row_idx++) begin : g_row
          assign tile_write[row_idx][column_idx] = write_enable
              && (row_of(write_addr) == RowWidth'(row_idx));
          assign tile_write_mask[row_idx][column_idx] =
              padded_write_mask[column_idx*MacroBits+:MacroBits];
        end

        assign column_write_addr[column_idx] = MacroAddrWidth'(write_addr);
      end

      assign macro_write_data = PaddedWidth'(write_data);
    end

    // the row of the last read picks the output; it needs no reset because
    // read_data is only defined in the cycle after a read
    logic [RowWidth-1:0] read_row_q;
    logic [MacroAddrWidth-1:0] macro_read_addr;

    assign macro_read_addr = MacroAddrWidth'(read_addr);

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= row_of(read_addr);
      end
    end

    logic [Rows-1:0][PaddedWidth-1:0] tile_read_data;

    for (genvar row_idx = 0; row_idx < Rows; row_idx++) begin : g_row
      logic row_read;

      assign row_read = read_enable && (row_of(read_addr) == RowWidth'(row_idx));

      for (genvar column_idx = 0; column_idx < Columns; column_idx++) begin : g_column
        logic [MacroBits-1:0] column_write_data;
        logic [MacroBits-1:0] column_read_data;

        assign column_write_data = macro_write_data[column_idx*MacroBits+:MacroBits];
        assign tile_read_data[row_idx][column_idx*MacroBits+:MacroBits] = column_read_data;

        if (Kind == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(row_read),
            .raddr_in(macro_read_addr),
            .rdata_out(column_read_data),
            .wen_in(tile_write[row_idx][column_idx]),
            .waddr_in(column_write_addr[column_idx]),
            .wmask_in(tile_write_mask[row_idx][column_idx]),
            .wdata_in(column_write_data)
          );
        end else if (Kind == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(row_read),
            .raddr_in(macro_read_addr),
            .rdata_out(column_read_data),
            .wen_in(tile_write[row_idx][column_idx]),
            .waddr_in(column_write_addr[column_idx]),
            .wmask_in(tile_write_mask[row_idx][column_idx]),
            .wdata_in(column_write_data)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(row_read),
            .raddr_in(macro_read_addr),
            .rdata_out(column_read_data),
            .wen_in(tile_write[row_idx][column_idx]),
            .waddr_in(column_write_addr[column_idx]),
            .wmask_in(tile_write_mask[row_idx][column_idx]),
            .wdata_in(column_write_data)
          );
        end
      end
    end

    assign read_data = tile_read_data[read_row_q][Width-1:0];

  end
`endif

endmodule
