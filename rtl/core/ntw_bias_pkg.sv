package ntw_bias_pkg;
  import ntw_pkg::*;

  // table geometry
  localparam int unsigned PageBitWidth = $clog2(BiasWordPages);
  localparam int unsigned TableWordWidth = PageAddrWidth - PageBitWidth;
  localparam int unsigned TableWordBits = 64;
  localparam int unsigned LineWords = DataWidth / TableWordBits;
  localparam int unsigned LineWordBits = $clog2(LineWords);

  // table lines with pages owed host bias, each with one bit per page of the line
  localparam int unsigned OwedLines = 4;
  localparam int unsigned LinePages = LineWords * TableWordBits;
  localparam int unsigned LinePageBits = LineWordBits + PageBitWidth;
  localparam int unsigned LineKeyWidth = TableWordWidth - LineWordBits;

  // pages under snoop-started flips
  localparam int unsigned PendingPages = 2 ** SnoopIdWidth;
  localparam int unsigned PendingCountWidth = $clog2(PendingPages + 1);

  // page offset inside the device memory window and its table coordinates
  function automatic logic [PageAddrWidth-1:0] window_page(
      input logic [PageAddrWidth-1:0] page, input logic [PageAddrWidth-1:0] devmem_page);
    return page - devmem_page;
  endfunction

  function automatic logic [TableWordWidth-1:0] word_of(
      input logic [PageAddrWidth-1:0] page, input logic [PageAddrWidth-1:0] devmem_page);
    return window_page(page, devmem_page) [PageAddrWidth-1:PageBitWidth];
  endfunction

  function automatic logic [PageBitWidth-1:0] bit_of(input logic [PageAddrWidth-1:0] page,
                                                     input logic [PageAddrWidth-1:0] devmem_page);
    return window_page(page, devmem_page) [PageBitWidth-1:0];
  endfunction

  function automatic logic [LineKeyWidth-1:0] line_key_of(
      input logic [PageAddrWidth-1:0] page, input logic [PageAddrWidth-1:0] devmem_page);
    return window_page(page, devmem_page) [PageAddrWidth-1:LinePageBits];
  endfunction

  function automatic logic [LinePageBits-1:0] line_page_of(
      input logic [PageAddrWidth-1:0] page, input logic [PageAddrWidth-1:0] devmem_page);
    return window_page(page, devmem_page) [LinePageBits-1:0];
  endfunction

  function automatic logic page_pending(
      input logic [PendingPages-1:0] pending_valid,
      input logic [PendingPages-1:0][PageAddrWidth-1:0] pending_page,
      input logic [PageAddrWidth-1:0] page);
    logic hit;
    hit = 1'b0;
    for (int unsigned slot = 0; slot < PendingPages; slot++) begin
      hit |= pending_valid[slot] && (pending_page[slot] == page);
    end
    return hit;
  endfunction

  // misses to a page flipping to host bias wait for the table write
  function automatic logic page_flipping(
      input logic command_flipping, input logic command_to_device,
      input logic [PageAddrWidth-1:0] command_page, input logic [PageAddrWidth-1:0] page);
    return command_flipping && !command_to_device && (page == command_page);
  endfunction

endpackage
