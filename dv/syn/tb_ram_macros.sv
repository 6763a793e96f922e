module tb_ram_macros;

  localparam int unsigned Cycles = 20000;

  // data sub-array of the large build
  localparam int unsigned DataWidth = 576;
  localparam int unsigned DataDepth = 1024;
  localparam int unsigned DataGranule = 72;
  localparam int unsigned DataMaskWidth = DataWidth / DataGranule;
  localparam int unsigned DataAddrWidth = $clog2(DataDepth);

  // tag array of the large build and an MSHR line buffer
  localparam int unsigned TagWidth = 672;
  localparam int unsigned TagDepth = 256;
  localparam int unsigned TagGranule = 42;
  localparam int unsigned TagMaskWidth = TagWidth / TagGranule;
  localparam int unsigned TagAddrWidth = $clog2(TagDepth);
  localparam int unsigned BufferWidth = 512;
  localparam int unsigned BufferDepth = 24;
  localparam int unsigned BufferAddrWidth = $clog2(BufferDepth);

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic data_enable;
  logic data_write;
  logic [DataAddrWidth-1:0] data_addr;
  logic [DataMaskWidth-1:0] data_write_mask;
  logic [DataWidth-1:0] data_write_data;
  logic [DataWidth-1:0] data_read_data;
  logic [DataWidth-1:0] staged_read_data;
  logic staged_rst_n;

  logic tag_read_enable;
  logic [TagAddrWidth-1:0] tag_read_addr;
  logic [TagWidth-1:0] tag_read_data;
  logic tag_write_enable;
  logic [TagAddrWidth-1:0] tag_write_addr;
  logic [TagMaskWidth-1:0] tag_write_mask;
  logic [TagWidth-1:0] tag_write_data;
  logic [TagWidth-1:0] staged_tag_read_data;

  logic buffer_read_enable;
  logic [BufferAddrWidth-1:0] buffer_read_addr;
  logic [BufferWidth-1:0] buffer_read_data;
  logic buffer_write_enable;
  logic [BufferAddrWidth-1:0] buffer_write_addr;
  logic [BufferWidth-1:0] buffer_write_data;

  ntw_ram_1p #(
    .Width(DataWidth),
    .Depth(DataDepth),
    .Granule(DataGranule)
  ) u_data (
    .clk(clk),
    .rst_n(1'b1),
    .enable(data_enable),
    .write(data_write),
    .addr(data_addr),
    .write_mask(data_write_mask),
    .write_data(data_write_data),
    .read_data(data_read_data)
  );

  // the same sub-array with registered inputs, one cycle later
  ntw_ram_1p #(
    .Width(DataWidth),
    .Depth(DataDepth),
    .Granule(DataGranule),
    .InputRegs(1'b1)
  ) u_data_staged (
    .clk(clk),
    .rst_n(staged_rst_n),
    .enable(data_enable),
    .write(data_write),
    .addr(data_addr),
    .write_mask(data_write_mask),
    .write_data(data_write_data),
    .read_data(staged_read_data)
  );

  ntw_ram_1r1w #(
    .Width(TagWidth),
    .Depth(TagDepth),
    .Granule(TagGranule)
  ) u_tag (
    .clk(clk),
    .rst_n(1'b1),
    .read_enable(tag_read_enable),
    .read_addr(tag_read_addr),
    .read_data(tag_read_data),
    .write_enable(tag_write_enable),
    .write_addr(tag_write_addr),
    .write_mask(tag_write_mask),
    .write_data(tag_write_data)
  );

  // the same tag array with registered write inputs, written one cycle later
  ntw_ram_1r1w #(
    .Width(TagWidth),
    .Depth(TagDepth),
    .Granule(TagGranule),
    .WriteInputRegs(1'b1)
  ) u_tag_staged (
    .clk(clk),
    .rst_n(staged_rst_n),
    .read_enable(tag_read_enable),
    .read_addr(tag_read_addr),
    .read_data(staged_tag_read_data),
    .write_enable(tag_write_enable),
    .write_addr(tag_write_addr),
    .write_mask(tag_write_mask),
    .write_data(tag_write_data)
  );

  ntw_ram_1r1w #(
    .Width(BufferWidth),
    .Depth(BufferDepth)
  ) u_buffer (
    .clk(clk),
    .rst_n(1'b1),
    .read_enable(buffer_read_enable),
    .read_addr(buffer_read_addr),
    .read_data(buffer_read_data),
    .write_enable(buffer_write_enable),
    .write_addr(buffer_write_addr),
    .write_mask(1'b1),
    .write_data(buffer_write_data)
  );

  // reference contents and a known-written flag per granule
  logic [DataWidth-1:0] data_model[DataDepth];
  logic [DataMaskWidth-1:0] data_known[DataDepth];
  logic [TagWidth-1:0] tag_model[TagDepth];
  logic [TagMaskWidth-1:0] tag_known[TagDepth];
  logic [TagWidth-1:0] staged_tag_model[TagDepth];
  logic [TagMaskWidth-1:0] staged_tag_known[TagDepth];
  logic [BufferWidth-1:0] buffer_model[BufferDepth];
  logic buffer_known[BufferDepth];

  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int unsigned word_idx = 0; word_idx < 32; word_idx++) begin
      bits[word_idx*32+:32] = $urandom();
    end
    return bits;
  endfunction

  int unsigned errors = 0;
  int unsigned data_checks = 0;
  int unsigned tag_checks = 0;
  int unsigned buffer_checks = 0;
  int unsigned staged_checks = 0;
  bit staged_pending = 1'b0;
  logic [DataWidth-1:0] staged_expect;
  logic [DataMaskWidth-1:0] staged_known;
  int unsigned staged_tag_checks = 0;
  bit staged_tag_write = 1'b0;
  logic [TagAddrWidth-1:0] staged_tag_addr;
  logic [TagMaskWidth-1:0] staged_tag_mask;
  logic [TagWidth-1:0] staged_tag_data;

  initial begin
    void'($urandom(32'd7));
    staged_rst_n = 1'b0;
    #1 staged_rst_n = 1'b1;
    for (int unsigned index = 0; index < DataDepth; index++) data_known[index] = '0;
    for (int unsigned index = 0; index < TagDepth; index++) tag_known[index] = '0;
    for (int unsigned index = 0; index < TagDepth; index++) staged_tag_known[index] = '0;
    for (int unsigned index = 0; index < BufferDepth; index++) buffer_known[index] = 1'b0;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // stimulus, on a small address window so reads find written data
      data_enable = ($urandom_range(3) != 0);
      data_write = 1'($urandom_range(1));
      data_addr = DataAddrWidth'($urandom_range(63) * 17);
      data_write_mask = DataMaskWidth'($urandom());
      data_write_data = DataWidth'(random_bits());
      tag_read_enable = 1'($urandom_range(1));
      tag_read_addr = TagAddrWidth'($urandom_range(31) * 9);
      tag_write_enable = 1'($urandom_range(1));
      tag_write_addr = TagAddrWidth'($urandom_range(31) * 9);
      tag_write_mask = TagMaskWidth'($urandom());
      tag_write_data = TagWidth'(random_bits());
      buffer_read_enable = 1'($urandom_range(1));
      buffer_read_addr = BufferAddrWidth'($urandom_range(BufferDepth - 1));
      buffer_write_enable = 1'($urandom_range(1));
      buffer_write_addr = BufferAddrWidth'($urandom_range(BufferDepth - 1));
      buffer_write_data = BufferWidth'(random_bits());

      @(posedge clk);
      #1;

      // the registered-input copy returns the read of the previous cycle
      if (staged_pending) begin
        staged_checks++;
        for (int unsigned granule_idx = 0; granule_idx < DataMaskWidth; granule_idx++) begin
          if (staged_known[granule_idx]
              && staged_read_data[granule_idx*DataGranule+:DataGranule]
              !== staged_expect[granule_idx*DataGranule+:DataGranule]) begin
            errors++;
            $display("staged data mismatch at cycle %0d granule %0d", cycle, granule_idx);
          end
        end
      end
      staged_pending = data_enable && !data_write;
      staged_expect = data_model[data_addr];
      staged_known = data_known[data_addr];

      // each read is compared with the contents from before this edge
      if (data_enable && !data_write) begin
        data_checks++;
        for (int unsigned granule_idx = 0; granule_idx < DataMaskWidth; granule_idx++) begin
          if (data_known[data_addr][granule_idx]
              && data_read_data[granule_idx*DataGranule+:DataGranule]
              !== data_model[data_addr][granule_idx*DataGranule+:DataGranule]) begin
            errors++;
            $display("data mismatch at cycle %0d granule %0d", cycle, granule_idx);
          end
        end
      end
      if (tag_read_enable) begin
        tag_checks++;
        for (int unsigned granule_idx = 0; granule_idx < TagMaskWidth; granule_idx++) begin
          if (tag_known[tag_read_addr][granule_idx]
              && tag_read_data[granule_idx*TagGranule+:TagGranule]
              !== tag_model[tag_read_addr][granule_idx*TagGranule+:TagGranule]) begin
            errors++;
            $display("tag mismatch at cycle %0d granule %0d", cycle, granule_idx);
          end
        end
      end
      if (tag_read_enable) begin
        staged_tag_checks++;
        for (int unsigned granule_idx = 0; granule_idx < TagMaskWidth; granule_idx++) begin
          if (staged_tag_known[tag_read_addr][granule_idx]
              && staged_tag_read_data[granule_idx*TagGranule+:TagGranule]
              !== staged_tag_model[tag_read_addr][granule_idx*TagGranule+:TagGranule]) begin
            errors++;
            $display("staged tag mismatch at cycle %0d granule %0d", cycle, granule_idx);
          end
        end
      end
      if (buffer_read_enable && buffer_known[buffer_read_addr]) begin
        buffer_checks++;
        if (buffer_read_data !== buffer_model[buffer_read_addr]) begin
          errors++;
          $display("buffer mismatch at cycle %0d", cycle);
        end
      end

      // reference update
      if (data_enable && data_write) begin
        for (int unsigned granule_idx = 0; granule_idx < DataMaskWidth; granule_idx++) begin
          if (data_write_mask[granule_idx]) begin
            data_model[data_addr][granule_idx*DataGranule+:DataGranule] =
                data_write_data[granule_idx*DataGranule+:DataGranule];
            data_known[data_addr][granule_idx] = 1'b1;
          end
        end
      end
      if (tag_write_enable) begin
        for (int unsigned granule_idx = 0; granule_idx < TagMaskWidth; granule_idx++) begin
          if (tag_write_mask[granule_idx]) begin
            tag_model[tag_write_addr][granule_idx*TagGranule+:TagGranule] =
                tag_write_data[granule_idx*TagGranule+:TagGranule];
            tag_known[tag_write_addr][granule_idx] = 1'b1;
          end
        end
      end
      // the registered-input copy writes at this edge what the previous cycle presented
      if (staged_tag_write) begin
        for (int unsigned granule_idx = 0; granule_idx < TagMaskWidth; granule_idx++) begin
          if (staged_tag_mask[granule_idx]) begin
            staged_tag_model[staged_tag_addr][granule_idx*TagGranule+:TagGranule] =
                staged_tag_data[granule_idx*TagGranule+:TagGranule];
            staged_tag_known[staged_tag_addr][granule_idx] = 1'b1;
          end
        end
      end
      staged_tag_write = tag_write_enable;
      staged_tag_addr = tag_write_addr;
      staged_tag_mask = tag_write_mask;
      staged_tag_data = tag_write_data;
      if (buffer_write_enable) begin
        buffer_model[buffer_write_addr] = buffer_write_data;
        buffer_known[buffer_write_addr] = 1'b1;
      end
    end

    $write("ram check: %0d data, %0d staged data, %0d tag, %0d staged tag, ", data_checks,
           staged_checks, tag_checks, staged_tag_checks);
    $display("%0d buffer reads compared, %0d errors", buffer_checks, errors);
    if (errors != 0 || data_checks == 0 || staged_checks == 0 || tag_checks == 0
        || staged_tag_checks == 0 || buffer_checks == 0) begin
      $fatal(1, "ram check failed");
    end
    $finish;
  end

endmodule
