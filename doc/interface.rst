====================================
Nottoway-ACC interface specification
====================================

Nottoway-ACC is a banked cache between the compute clusters, the card's device
memory (HBM) and a coherent host link. Clusters send line reads, line writes and
32- or 64-bit atomics on the request ports. Lines of host memory are held under a
MESI protocol with the host, and lines of device memory are held either for the
host (host bias) or for the device (device bias), page by page. Device memory is
reached through AXI4 managers, the host through four message channels, and
software sees the block through an APB register map.

This document specifies what is visible at the ports and registers. Field layouts
are those of the package ``ntw_pkg``, and every struct is packed with its first
field in the most significant bits.

The block has one clock (``clk``, 320 MHz) and one active-low asynchronous reset
(``rst_n``). Every port is sampled on the rising edge of ``clk``.

Builds
======

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Parameter
     - Large (``ntw_large``)
     - Small (``ntw_small``)
   * - Capacity
     - 4 MiB
     - 512 KiB
   * - Request ports
     - 8
     - 4
   * - Banks
     - 16
     - 4
   * - Ways
     - 16
     - 8
   * - Sets per bank
     - 256
     - 256
   * - MSHRs per bank
     - 24
     - 24
   * - AXI4 managers
     - 4
     - 1
   * - Bank input queue depth
     - 8
     - 16

Top-level ports
===============

Request and response ports, and the AXI4 managers, are packed arrays with one
element per port or manager. Element ``i`` of ``port_req`` is
``port_req[i]``, and it pairs with bit ``i`` of ``port_req_valid``.

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``clk``
     - in
     - logic
     - Clock
   * - ``rst_n``
     - in
     - logic
     - Asynchronous reset, active low
   * - ``port_req_valid``
     - in
     - ``[ports-1:0]``
     - Request valid, per port
   * - ``port_req_ready``
     - out
     - ``[ports-1:0]``
     - Request ready, per port
   * - ``port_req``
     - in
     - ``req_t [ports-1:0]``
     - Request payload
   * - ``port_rsp_valid``
     - out
     - ``[ports-1:0]``
     - Response valid, per port
   * - ``port_rsp_ready``
     - in
     - ``[ports-1:0]``
     - Response ready, per port
   * - ``port_rsp``
     - out
     - ``rsp_t [ports-1:0]``
     - Response payload
   * - ``host_req_valid``, ``host_req_ready``, ``host_req``
     - out, in, out
     - ``host_req_t``
     - Host link request channel, device to host
   * - ``host_wb_valid``, ``host_wb_ready``, ``host_wb``
     - out, in, out
     - ``host_wb_t``
     - Host link writeback channel, device to host
   * - ``host_rsp_valid``, ``host_rsp_ready``, ``host_rsp``
     - in, out, in
     - ``host_rsp_t``
     - Host link response channel, host to device
   * - ``host_ack_valid``, ``host_ack_ready``, ``host_ack``
     - in, out, in
     - ``host_ack_t``
     - Host link writeback acknowledge channel, host to device
   * - ``host_snp_valid``, ``host_snp_ready``, ``host_snp``
     - in, out, in
     - ``host_snp_t``
     - Host link snoop channel, host to device
   * - ``host_snp_rsp_valid``, ``host_snp_rsp_ready``, ``host_snp_rsp``
     - out, in, out
     - ``host_snp_rsp_t``
     - Host link snoop response channel, device to host
   * - ``axi_aw_valid``, ``axi_aw_ready``, ``axi_aw``
     - out, in, out
     - ``axi_ax_t [managers-1:0]``
     - AXI4 write address
   * - ``axi_w_valid``, ``axi_w_ready``, ``axi_w``
     - out, in, out
     - ``axi_w_t [managers-1:0]``
     - AXI4 write data
   * - ``axi_b_valid``, ``axi_b_ready``, ``axi_b``
     - in, out, in
     - ``axi_b_t [managers-1:0]``
     - AXI4 write response
   * - ``axi_ar_valid``, ``axi_ar_ready``, ``axi_ar``
     - out, in, out
     - ``axi_ax_t [managers-1:0]``
     - AXI4 read address
   * - ``axi_r_valid``, ``axi_r_ready``, ``axi_r``
     - in, out, in
     - ``axi_r_t [managers-1:0]``
     - AXI4 read data
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - logic
     - APB4 control
   * - ``apb_paddr``
     - in
     - ``[11:0]``
     - APB4 byte address
   * - ``apb_pwdata``, ``apb_pstrb``
     - in
     - ``[31:0]``, ``[3:0]``
     - APB4 write data and strobes
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - ``[31:0]``, logic, logic
     - APB4 read data, ready and error
   * - ``irq``
     - out
     - logic
     - Interrupt, active high, level

Every channel of the request ports, the host link and AXI4 uses the same
valid/ready handshake. A transfer happens in a cycle where valid and ready are
both high. Once valid is asserted, it stays high and the payload stays stable
until the transfer. The block never makes a ready depend combinationally on
the valid of the same channel, and never lowers a valid it has asserted before
the transfer.

Request and response ports
==========================

Request
-------

.. list-table:: ``req_t`` (639 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - [638:635]
     - Opcode, ``opcode_e``
   * - ``size64``
     - [634]
     - Atomic size: 1 for 64 bits, 0 for 32 bits. Ignored for READ and WRITE.
   * - ``addr``
     - [633:586]
     - Byte address
   * - ``tag``
     - [585:576]
     - Requester's tag, returned in the response
   * - ``data``
     - [575:64]
     - Write data or atomic operands. Byte ``b`` of the line is ``data[8b+7:8b]``.
   * - ``be``
     - [63:0]
     - Byte enables for WRITE. Bit ``b`` enables byte ``b``.

The line address is ``addr[47:6]``. Within ``data``, byte ``b`` belongs to byte
address ``{addr[47:6], b}``, so 64-bit word ``w`` of the line is
``data[64w+63:64w]`` and every value is little-endian.

.. list-table:: Opcodes (``opcode_e``)
   :header-rows: 1
   :widths: 10 12 78

   * - Code
     - Name
     - New value of the location (``x`` is the old value, ``v`` the operand)
   * - 0
     - READ
     - Unchanged. Reads the whole line.
   * - 1
     - WRITE
     - Each byte whose ``be`` bit is set takes the byte of ``data``. Any pattern
       of byte enables is allowed, including none.
   * - 2
     - LOAD
     - ``x``
   * - 3
     - STORE
     - ``v``
   * - 4
     - SWAP
     - ``v``
   * - 5
     - ADD
     - ``x + v`` modulo 2^32 or 2^64
   * - 6
     - AND
     - ``x & v``
   * - 7
     - OR
     - ``x | v``
   * - 8
     - XOR
     - ``x ^ v``
   * - 9
     - SMIN
     - Smaller of ``x`` and ``v`` as signed integers
   * - 10
     - SMAX
     - Larger of ``x`` and ``v`` as signed integers
   * - 11
     - UMIN
     - Smaller of ``x`` and ``v`` as unsigned integers
   * - 12
     - UMAX
     - Larger of ``x`` and ``v`` as unsigned integers
   * - 13
     - CAS
     - ``v`` if ``x`` equals the compare value ``c``, otherwise ``x``
   * - 14
     - FADD
     - FP32 sum ``x + v``, 32-bit only
   * - 15
     - reserved
     - Answered ERROR

READ and WRITE act on the whole line ``addr[47:6]``, and ``addr[5:0]`` is
ignored for them. Opcodes 2 to 14 are atomics. An atomic acts on the 4 bytes
(``size64`` = 0) or 8 bytes (``size64`` = 1) at byte offset ``o = addr[5:0]``
of the line. Its operand ``v`` is taken from ``data`` at the same offset, that
is ``data[8o+31:8o]`` or ``data[8o+63:8o]``. LOAD has no operand. Byte enables
are ignored for atomics.

CAS carries two values. The swap value ``v`` sits at the atomic's own offset
``o``, and the compare value ``c`` sits at offset ``o XOR 32``, in the other
half of the line. The location is written with ``v`` when ``x`` equals ``c``.

FADD adds two IEEE 754 binary32 values with round to nearest even. Subnormal
inputs and results are kept as they are, with no flush to zero. When the result
is a NaN, for any NaN input or for the sum of opposite infinities, the stored
value is the default quiet NaN ``0x7FC00000``. A zero sum of operands with
opposite signs is +0. No exception flags are reported.

The following requests are answered ERROR with no side effect:

* an atomic whose address is not a multiple of its size (``addr[1:0]`` not zero
  for 32 bits, ``addr[2:0]`` not zero for 64 bits),
* FADD with ``size64`` = 1,
* opcode 15.

Every address is legal. Addresses inside the device memory window (see
`Address placement`_) are device memory, and all others are host memory.

Response
--------

.. list-table:: ``rsp_t`` (524 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - [523:514]
     - Tag of the request
   * - ``status``
     - [513:512]
     - ``status_e``: 0 OK, 1 POISON, 2 ERROR. Code 3 is never sent.
   * - ``data``
     - [511:0]
     - Reply data, laid out as the request's ``data``

Every accepted request gets exactly one response, on the response channel of
the port that accepted it, carrying the request's tag.

.. list-table:: Reply data
   :header-rows: 1
   :widths: 20 80

   * - Request
     - ``data``
   * - READ
     - The line
   * - WRITE
     - Zero
   * - Atomic
     - The old value ``x`` at the request's own offset and width, with every
       other bit zero. For CAS, the write took place exactly when this value
       equals the compare value.
   * - Any request answered ERROR
     - Zero

The status is OK for a normal reply, ERROR for the requests listed above, and
POISON when the reply depends on a poisoned word (see `Poison`_). With POISON,
the reply data is unspecified and must not be checked.

A requester must not reuse a tag on a port until the response carrying it has
been taken. The block does not check this. A port may have any number of
requests outstanding. Responses on a port return in any order.

The request and response channels of one port are coupled. Every bank reserves
a response slot for each request before it issues it, so a port that holds
``port_rsp_ready`` low will, after some time, stop the acceptance of requests
on every port. Host snoops, fills and maintenance keep making progress while
this happens, and so do requests already issued that wait on the same line as
a request of the held port. A bank keeps at most ten responses of one port
ready on its response channel, at most six of them line READ responses. A
request of a held port that would need an eleventh, or a seventh line, waits
at the head of its bank's queue. So does a READ of a port whose READs already
hold 12 of the bank's 24 MSHRs, counting each MSHR from the READ's issue until
every response of its fill to the port is among those ten.

Ordering
--------

For each line there is one serial order in which every request to the line
takes effect, each request atomically at one point. Every reply and every
final value equal those of that serial order. The order obeys these rules:

* Requests of one port to the same line take effect in the order the port
  issued them.
* A request issued after the response of another request has been taken
  takes effect after it.
* Requests of different ports, and requests of one port to different lines,
  are otherwise unordered.
* Combinable atomics (LOAD to UMAX) from different ports to one 64-bit word
  that enter the router in the same cycle form a group of at most one request
  per port. A group takes effect in ascending port number, with nothing else
  on the word between its members. A testbench that presents such requests in
  one cycle to an idle block sees them grouped. CAS and FADD are never grouped.

Responses return in any order, and requesters match them by tag. The order
checker in the testbench must therefore search for a serial order per line that
explains every returned old value and the final value, rather than assume one.

Address placement
-----------------

The bank, set and stored tag of a line follow from its line address
``A = addr[47:6]``, with ``k = log2(banks)`` bank bits (4 for the large build,
2 for the small build) and ``s = log2(sets)`` set bits (8 in both builds).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Index
     - Function (``ntw_pkg``)
   * - Bank
     - ``bank_of``: bit ``j`` of the bank is the XOR of every bit ``A[i]`` with
       ``i mod k = j``
   * - Set
     - ``set_of``: ``A[k+s-1:k]``
   * - Tag
     - ``tag_of``: ``A[41:k+s]``, every bit above the set index

Device memory is the window from ``DEVMEM_BASE`` to ``DEVMEM_BASE +
DEVMEM_SIZE - 1``, both set in the register map. Everything else is host
memory. A device memory line is in host bias or device bias according to the
bias table (see `Bias table`_). Bank, set and class are not visible at the
request ports, but the error log reports bank and set, and tests use them to
fill a set or reach a chosen bank.

Register map
============

The registers are reached through APB4 on ``clk`` with 32-bit data and a 12-bit
byte address. ``apb_pready`` is high in every access phase, so each transfer
takes two cycles. Software must use word-aligned addresses and, for writes,
``apb_pstrb`` = ``0xF``.

``apb_pslverr`` is asserted, and the transfer has no effect, for an access to an
offset not listed below, an unaligned address, a write with another strobe
pattern, a write to a read-only register, and a command written while the
command's unit is busy (noted per register). Reserved bits read as zero and
ignore writes. Every register takes its reset value when ``rst_n`` is low.

Access types are RO (read only), RW (read and write), W1C (write one to clear),
WO (write only, reads return zero) and W1S (write one to start, reads return
zero).

Register summary
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 26 10 54

   * - Offset
     - Name
     - Access
     - Purpose
   * - 0x000
     - ``ID``
     - RO
     - Identification
   * - 0x004
     - ``BUILD``
     - RO
     - Build parameters
   * - 0x010
     - ``DEVMEM_BASE_LO``
     - RW
     - Device memory window base, bits [31:12]
   * - 0x014
     - ``DEVMEM_BASE_HI``
     - RW
     - Device memory window base, bits [47:32]
   * - 0x018
     - ``DEVMEM_SIZE_LO``
     - RW
     - Device memory window size, bits [31:12]
   * - 0x01C
     - ``DEVMEM_SIZE_HI``
     - RW
     - Device memory window size, bits [47:32]
   * - 0x020
     - ``BIAS_TABLE_BASE_LO``
     - RW
     - Bias table base, bits [31:6]
   * - 0x024
     - ``BIAS_TABLE_BASE_HI``
     - RW
     - Bias table base, bits [47:32]
   * - 0x030
     - ``RANGE_START_LO``
     - RW
     - Range start, bits [31:6]
   * - 0x034
     - ``RANGE_START_HI``
     - RW
     - Range start, bits [47:32]
   * - 0x038
     - ``RANGE_END_LO``
     - RW
     - Range end (exclusive), bits [31:6]
   * - 0x03C
     - ``RANGE_END_HI``
     - RW
     - Range end (exclusive), bits [47:32]
   * - 0x040
     - ``RANGE_CMD``
     - W1S
     - Range flush or invalidate command
   * - 0x044
     - ``RANGE_STATUS``
     - RO
     - Range operation status
   * - 0x050
     - ``FLIP_PAGE_LO``
     - RW
     - Page to flip, address bits [31:12]
   * - 0x054
     - ``FLIP_PAGE_HI``
     - RW
     - Page to flip, address bits [47:32]
   * - 0x058
     - ``FLIP_CMD``
     - W1S
     - Bias flip command
   * - 0x05C
     - ``FLIP_STATUS``
     - RO
     - Bias flip status
   * - 0x060
     - ``IRQ_STATUS``
     - RO, W1C
     - Interrupt causes
   * - 0x064
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables
   * - 0x080
     - ``ERR_STATUS``
     - RO, W1C
     - Error log fill level and overflow
   * - 0x084
     - ``ERR_RECORD0``
     - RO
     - Oldest error record, first word
   * - 0x088
     - ``ERR_RECORD1``
     - RO
     - Oldest error record, second word
   * - 0x08C
     - ``ERR_POP``
     - WO
     - Removes the oldest error record
   * - 0x0F0
     - ``CNT_CTRL``
     - W1S
     - Counter clear
   * - 0x100 to 0x154
     - event counters
     - RO
     - See `Counters`_
   * - 0x180 to 0x1BC
     - ``CNT_GROUP_1`` to ``CNT_GROUP_8``
     - RO
     - Histogram of combine group sizes
   * - 0x1C0 to 0x1E4
     - ``CNT_CHAIN_0`` to ``CNT_CHAIN_4``
     - RO
     - Histogram of MSHR chain lengths

Identification
--------------

.. list-table:: ``ID`` (0x000)
   :header-rows: 1
   :widths: 14 12 10 64

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``REVISION``
     - [7:0]
     - 0x01
     - Interface revision
   * - ``MAGIC``
     - [31:8]
     - 0x4E5457
     - The characters "NTW"

.. list-table:: ``BUILD`` (0x004)
   :header-rows: 1
   :widths: 14 12 10 64

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``PORTS``
     - [7:0]
     - build
     - Request ports (8 large, 4 small)
   * - ``BANKS``
     - [15:8]
     - build
     - Banks (16 large, 4 small)
   * - ``WAYS``
     - [23:16]
     - build
     - Ways (16 large, 8 small)
   * - ``MSHRS``
     - [31:24]
     - build
     - MSHRs per bank (24)

``BUILD`` reads 0x18101008 in the large build and 0x18080404 in the small build.

Device memory window and bias table
-----------------------------------

.. list-table:: Window and table registers
   :header-rows: 1
   :widths: 26 14 10 50

   * - Register and field
     - Bits
     - Reset
     - Meaning
   * - ``DEVMEM_BASE_LO.ADDR``
     - [31:12]
     - 0
     - Base address bits [31:12]. Bits [11:0] read as zero.
   * - ``DEVMEM_BASE_HI.ADDR``
     - [15:0]
     - 0
     - Base address bits [47:32]
   * - ``DEVMEM_SIZE_LO.SIZE``
     - [31:12]
     - 0
     - Window size bits [31:12]. Bits [11:0] read as zero.
   * - ``DEVMEM_SIZE_HI.SIZE``
     - [15:0]
     - 0
     - Window size bits [47:32]
   * - ``BIAS_TABLE_BASE_LO.ADDR``
     - [31:6]
     - 0
     - Table base address bits [31:6]. Bits [5:0] read as zero.
   * - ``BIAS_TABLE_BASE_HI.ADDR``
     - [15:0]
     - 0
     - Table base address bits [47:32]

The window is 4 KiB aligned and its size is a multiple of 4 KiB. A size of zero,
the reset value, makes every address host memory. ``DEVMEM_BASE + DEVMEM_SIZE``
must not exceed 2^48. Software writes the window and the table base before the
first request. Writing them while requests are outstanding or lines are cached
is not supported, because cached lines keep the class they were filled with.

Range flush and invalidate
--------------------------

.. list-table:: Range registers
   :header-rows: 1
   :widths: 26 14 10 50

   * - Register and field
     - Bits
     - Reset
     - Meaning
   * - ``RANGE_START_LO.ADDR``
     - [31:6]
     - 0
     - First byte address of the range, bits [31:6]
   * - ``RANGE_START_HI.ADDR``
     - [15:0]
     - 0
     - Bits [47:32]
   * - ``RANGE_END_LO.ADDR``
     - [31:6]
     - 0
     - First byte address after the range, bits [31:6]
   * - ``RANGE_END_HI.ADDR``
     - [15:0]
     - 0
     - Bits [47:32]
   * - ``RANGE_CMD.GO``
     - [0]
     - 0
     - Writing 1 starts the operation. PSLVERR while ``RANGE_STATUS.BUSY`` is 1.
   * - ``RANGE_CMD.INVALIDATE``
     - [1]
     - 0
     - Written with ``GO``: 0 flush, 1 invalidate
   * - ``RANGE_STATUS.BUSY``
     - [0]
     - 0
     - 1 from the ``GO`` write until the operation has completed

The range covers the lines whose address ``L`` satisfies ``START <= L < END``.
A range with ``END <= START`` is empty and completes at once. An operation
handles every line in the range other than a line of a page that a flip to
device bias holds (see `Bias flips and the host`_). A flush writes back every
dirty line it handles and keeps the line cached and clean. An invalidate writes
back every dirty line it handles and removes every line it handles from the
cache. Writebacks go to device memory or to the host as described in
`Host link`_ and `Device memory`_. When the operation completes,
``RANGE_STATUS.BUSY`` falls and ``IRQ_STATUS.RANGE_DONE`` is set. The operation
completes once every writeback it started has its B response or WB_ACK, or has
been dropped because a snoop took the line's data (see `Snoops`_).

Bias flips
----------

.. list-table:: Flip registers
   :header-rows: 1
   :widths: 26 14 10 50

   * - Register and field
     - Bits
     - Reset
     - Meaning
   * - ``FLIP_PAGE_LO.ADDR``
     - [31:12]
     - 0
     - Byte address of the 4 KiB page, bits [31:12]
   * - ``FLIP_PAGE_HI.ADDR``
     - [15:0]
     - 0
     - Bits [47:32]
   * - ``FLIP_CMD.GO``
     - [0]
     - 0
     - Writing 1 starts the flip. PSLVERR while ``FLIP_STATUS.BUSY`` is 1.
   * - ``FLIP_CMD.TO_DEVICE``
     - [1]
     - 0
     - Written with ``GO``: 1 host to device bias, 0 device to host bias
   * - ``FLIP_STATUS.BUSY``
     - [0]
     - 0
     - 1 from the ``GO`` write until the flip has completed
   * - ``FLIP_STATUS.DONE``
     - [1]
     - 0
     - Set when a flip completes, cleared by the next ``GO`` write
   * - ``FLIP_STATUS.REFUSED``
     - [2]
     - 0
     - Set with ``DONE`` when the page lies outside the device memory window.
       Nothing was changed. Cleared by the next ``GO`` write.
   * - ``FLIP_STATUS.ABORTED``
     - [3]
     - 0
     - Set with ``DONE`` when a flip to device bias aborts before its commit,
       or when a read of a command flip to device bias fails at its table
       probe or at its table update (``user`` = 1, or an error on both reads
       of the line, see `Responses`_). The table is not written. Cleared by the next ``GO``
       write.

One page flips per command. A flip to the bias the page already has completes
with no change. When a flip ends, ``BUSY`` falls, ``DONE`` is set and
``IRQ_STATUS.FLIP_DONE`` is set, whether it completed or aborted. ``REFUSED``
and ``ABORTED`` are never set together, and a flip to host bias never sets
``ABORTED``. A flip to device bias aborts for the causes given in `Bias flips
and the host`_, which also gives the time a flip takes, and for a failed
table read as given in `Responses`_.

Interrupt
---------

.. list-table:: ``IRQ_STATUS`` (0x060) and ``IRQ_ENABLE`` (0x064)
   :header-rows: 1
   :widths: 18 10 14 10 48

   * - Field
     - Bits
     - Access in ``IRQ_STATUS``
     - Reset
     - Cause
   * - ``ERR``
     - [0]
     - RO
     - 0
     - The error log holds a record or ``ERR_STATUS.OVERFLOW`` is set
   * - ``RANGE_DONE``
     - [1]
     - W1C
     - 0
     - A range operation has completed
   * - ``FLIP_DONE``
     - [2]
     - W1C
     - 0
     - A flip started through ``FLIP_CMD`` has ended

``IRQ_ENABLE`` has the same fields, all RW with reset value 0. ``irq`` is high
while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. A cause that is set in the
same cycle as its W1C write stays set.

Error log
---------

The error log is a FIFO of 16 records. ``ERR_RECORD0`` and ``ERR_RECORD1`` show
the oldest record, and a write of 1 to ``ERR_POP.POP`` removes it. Records that
arrive in one cycle are entered in a free order. A record that finds the log
full is dropped and sets ``ERR_STATUS.OVERFLOW``.

.. list-table:: Error log registers
   :header-rows: 1
   :widths: 26 12 10 52

   * - Register and field
     - Bits
     - Reset
     - Meaning
   * - ``ERR_STATUS.COUNT``
     - [4:0]
     - 0
     - Records held, 0 to 16 (RO)
   * - ``ERR_STATUS.OVERFLOW``
     - [8]
     - 0
     - A record was dropped because the log was full (W1C)
   * - ``ERR_RECORD0.TYPE``
     - [2:0]
     - 0
     - ``err_type_e`` of the oldest record
   * - ``ERR_RECORD0.BANK``
     - [7:4]
     - 0
     - Bank
   * - ``ERR_RECORD0.WAY``
     - [11:8]
     - 0
     - Way
   * - ``ERR_RECORD0.WORD``
     - [14:12]
     - 0
     - 64-bit word within the line
   * - ``ERR_RECORD0.SET``
     - [23:16]
     - 0
     - Set
   * - ``ERR_RECORD0.VALID``
     - [31]
     - 0
     - 1 when the log holds a record. All fields read zero when it is empty.
   * - ``ERR_RECORD1.SYNDROME``
     - [7:0]
     - 0
     - SECDED syndrome, or the type-specific value below
   * - ``ERR_POP.POP``
     - [0]
     - 0
     - Writing 1 removes the oldest record. No effect when the log is empty.

.. list-table:: Record types and fields
   :header-rows: 1
   :widths: 8 16 76

   * - Type
     - Name
     - Fields
   * - 0
     - ``DATA_CE``
     - Correctable data error. Bank, set, way, word and the data syndrome.
   * - 1
     - ``DATA_UE``
     - Uncorrectable data error. Bank, set, way, word and the data syndrome.
   * - 2
     - ``TAG_CE``
     - Correctable tag error. Bank, set, way and the tag syndrome. Word is zero.
   * - 3
     - ``TAG_UE``
     - Uncorrectable tag error. Bank, set, way and the tag syndrome. Word is
       zero.
   * - 4
     - ``AXI_WRITE``
     - Write response SLVERR or DECERR. Bank is the bank that wrote the line
       (zero for the bias tracker), set holds the AXI ID's ``index`` field,
       way bit 0 holds ``from_bias``, syndrome bits [1:0] hold BRESP.
   * - 5
     - ``AXI_READ``
     - Read response SLVERR or DECERR. Fields as for ``AXI_WRITE``, with RRESP.
   * - 6
     - ``HOST_UNEXP``
     - Unexpected host message, dropped. For a grant or WB_ACK, bank and set
       hold the ID's ``bank`` and ``{kind, index}``. For a snoop, bank and set
       are those of the snooped line. Way bit 3 is 1 for a snoop, way bit 2 is
       1 for a WB_ACK, and way bits [1:0] hold a grant's or snoop's ``op``.
   * - 7
     - ``POISON_IN``
     - Poison received with a line from device memory or the host. Bank and set
       of the line, way where it was installed, word zero.

Fields that a record type does not name read zero.

Counters
--------

Every counter is 64 bits wide, counts up from zero and wraps at 2^64. Counter
``n`` occupies two registers, the low half at its offset and the high half at
offset + 4. A read of a low half captures the matching high half, and a read of
any high half returns the value captured by the last low-half read, so software
reads the low half first. Writing 1 to ``CNT_CTRL.CLEAR`` (bit 0) sets every
counter to zero. An event in the cycle of the clear, or in one of the two
cycles before it, may or may not be counted.
Requests answered ERROR are not counted.

An event is in its count no later than the third rising edge of ``clk`` after
the cycle in which it occurs in its unit, so a read whose access phase follows
that edge returns it. Bank events and requests take three edges, because the
bank or the bank router registers the event before the counters register it
again, and host messages, snoops and flips take two. A request occurs in the
cycle the bank router takes it from its port.

.. list-table:: Event counters
   :header-rows: 1
   :widths: 12 22 66

   * - Offset
     - Name
     - Counts
   * - 0x100
     - ``CNT_READ``
     - READ requests
   * - 0x108
     - ``CNT_WRITE``
     - WRITE requests
   * - 0x110
     - ``CNT_ATOMIC``
     - Atomic requests (opcodes 2 to 14)
   * - 0x118
     - ``CNT_HIT``
     - Bank queue entries (a group counts once) that found their line in a
       state serving them
   * - 0x120
     - ``CNT_MISS``
     - Bank queue entries that did not, including those that joined an MSHR
   * - 0x128
     - ``CNT_HOST_MSG``
     - Messages sent on the host request channel. WRITEBACKs, which have a
       channel of their own, are not counted.
   * - 0x130
     - ``CNT_SNOOP``
     - Snoops transferred, including one dropped as unexpected
   * - 0x138
     - ``CNT_FLIP``
     - Page flips that ended, started by command or by a snoop, aborted flips
       included. A command refused because its page lies outside the window is
       not counted.
   * - 0x140
     - ``CNT_ECC_CE``
     - Correctable tag and data errors
   * - 0x148
     - ``CNT_ECC_UE``
     - Uncorrectable tag and data errors, not counting poison received or reads
       of words already poisoned
   * - 0x150
     - ``CNT_FLIP_ABORT``
     - Command flips to device bias that ended with ``FLIP_STATUS.ABORTED``

A queue entry that is cancelled and reissued (see `Flow control`_) is counted
once, as a hit or a miss, when it completes its lookup. Replays of parked
requests are not counted again.

.. list-table:: Combine histograms
   :header-rows: 1
   :widths: 12 22 66

   * - Offset
     - Name
     - Counts
   * - 0x180 + 8(n-1)
     - ``CNT_GROUP_n``, n = 1 to 8
     - Bank queue entries holding n combinable atomics, each counted once. A
       combinable atomic that is not grouped counts in ``CNT_GROUP_1``.
   * - 0x1C0
     - ``CNT_CHAIN_0``
     - MSHR fills that applied a chain of 1 atomic
   * - 0x1C8
     - ``CNT_CHAIN_1``
     - Chains of 2 or 3 atomics
   * - 0x1D0
     - ``CNT_CHAIN_2``
     - Chains of 4 to 7 atomics
   * - 0x1D8
     - ``CNT_CHAIN_3``
     - Chains of 8 to 15 atomics
   * - 0x1E0
     - ``CNT_CHAIN_4``
     - Chains of 16 atomics or more

The sum of n times ``CNT_GROUP_n`` over n equals the number of combinable
atomics (LOAD to UMAX) accepted and not answered ERROR. The chain length of a
fill is the number of atomics chained in its MSHR over all words of the line,
and a fill with no chained atomic is not counted.

Host link
=========

The host link carries the coherence protocol for host memory lines and for
device memory lines in host bias. It has six channels, all with the common
handshake. Writebacks and their acknowledgements travel on channels of their
own, so that a miss that evicts a dirty line can send its read request and the
victim's WRITEBACK in the same cycle, and take its grant and the WB_ACK in the
same cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 18 62

   * - Channel
     - Direction
     - Messages
   * - Request
     - device to host
     - RD_SHARED, RD_OWN, UPGRADE
   * - Writeback
     - device to host
     - WRITEBACK, with the line's data for a host memory line
   * - Response
     - host to device
     - GRANT_S, GRANT_E, GRANT_M, with or without data
   * - Writeback acknowledge
     - host to device
     - WB_ACK
   * - Snoop
     - host to device
     - SNP_INV, SNP_SHARED
   * - Snoop response
     - device to host
     - RSP_I, RSP_S

Messages
--------

.. list-table:: ``host_id_t`` (11 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - [10:9]
     - ``host_id_kind_e``: 0 MSHR, 1 eviction entry, 2 flip acquisition. Code 3
       is never sent.
   * - ``bank``
     - [8:5]
     - Bank of the MSHR or eviction entry
   * - ``index``
     - [4:0]
     - MSHR index or eviction entry within the bank

Requests carry kind 0 and writebacks kind 1. For kind 2, ``bank`` and
``index`` name a slot of the bias tracker and their values are the block's
choice. An ID is used by at most one outstanding message at a time, from the
transfer of the request or WRITEBACK to the transfer of its grant or WB_ACK.

.. list-table:: ``host_req_t`` (55 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - [54:53]
     - ``host_req_op_e``: 0 RD_SHARED, 1 RD_OWN, 2 UPGRADE. Code 3 is
       reserved and never sent.
   * - ``id``
     - [52:42]
     - ``host_id_t``, returned in the grant
   * - ``line_addr``
     - [41:0]
     - Line address (byte address bits [47:6])

.. list-table:: ``host_wb_t`` (568 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - [567:557]
     - ``host_id_t`` of the eviction entry, returned in the WB_ACK
   * - ``line_addr``
     - [556:515]
     - Line address
   * - ``has_data``
     - [514]
     - 1 when ``data`` carries the line (a host memory line)
   * - ``keep``
     - [513]
     - 1 when the device keeps the line in E
   * - ``poison``
     - [512]
     - 1 when the line carried in ``data`` holds a poisoned word
   * - ``data``
     - [511:0]
     - The line, laid out as on the request ports. Unspecified when
       ``has_data`` is 0.

.. list-table:: ``host_rsp_t`` (527 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - [526:525]
     - ``host_rsp_op_e``: 0 GRANT_S, 1 GRANT_E, 2 GRANT_M. Code 3 is
       reserved.
   * - ``id``
     - [524:514]
     - ID of the request answered
   * - ``has_data``
     - [513]
     - 1 when ``data`` carries the line
   * - ``poison``
     - [512]
     - 1 when the line is poisoned. Every word of the line is then poisoned.
   * - ``data``
     - [511:0]
     - The line. Ignored when ``has_data`` is 0.

.. list-table:: ``host_ack_t`` (11 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - [10:0]
     - ID of the WRITEBACK acknowledged

.. list-table:: ``host_snp_t`` (49 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - [48]
     - ``snoop_op_e``: 0 SNP_INV, 1 SNP_SHARED
   * - ``id``
     - [47:42]
     - Snoop ID, returned in the snoop response
   * - ``line_addr``
     - [41:0]
     - Line address

.. list-table:: ``host_snp_rsp_t`` (521 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - [520]
     - ``snoop_rsp_op_e``: 0 RSP_I (no copy kept), 1 RSP_S (a shared copy kept)
   * - ``id``
     - [519:514]
     - ID of the snoop answered
   * - ``has_data``
     - [513]
     - 1 when ``data`` carries the line, which was dirty in the device
   * - ``poison``
     - [512]
     - 1 when the line carried holds a poisoned word
   * - ``data``
     - [511:0]
     - The line. Unspecified when ``has_data`` is 0.

Requests and grants
-------------------

A read miss on a host memory line or a host-bias device memory line sends
RD_SHARED. A write or atomic miss sends RD_OWN, and a write or atomic to a line
held in S sends UPGRADE. When a write or atomic joins an MSHR that asked for
RD_SHARED, the MSHR sends UPGRADE after the shared grant has arrived.

.. list-table:: Grants
   :header-rows: 1
   :widths: 18 26 56

   * - Request
     - Allowed responses
     - Data
   * - RD_SHARED
     - GRANT_S, GRANT_E, GRANT_M
     - Required for a host memory line. Optional for a device memory line,
       which is read from device memory when the grant has none.
   * - RD_OWN
     - GRANT_E, GRANT_M
     - As for RD_SHARED
   * - UPGRADE
     - GRANT_E, GRANT_M
     - Required for a host memory line whose S copy a snoop invalidated after
       the UPGRADE was sent. Otherwise optional, and the device keeps its copy
       (or, for a device memory line with no copy, reads device memory) when
       the grant has none.

GRANT_S installs the line in S, GRANT_E in E and GRANT_M in M, where M means
the device must write the line back before dropping it. ``host_rsp_ready`` and
``host_ack_ready`` are high in every cycle after the tag sweep, because every
grant has an MSHR waiting for it and every WB_ACK an eviction entry.

Writebacks
----------

Clean lines (S and E) are dropped without a message. Dirty lines and range
operations send WRITEBACK on the writeback channel as below, and the host
answers each with one WB_ACK carrying its ID on the writeback acknowledge
channel.

.. list-table:: WRITEBACK
   :header-rows: 1
   :widths: 40 14 10 36

   * - Case
     - ``has_data``
     - ``keep``
     - Line after WB_ACK
   * - Host memory line in M, evicted or range-invalidated
     - 1
     - 0
     - Not held
   * - Host memory line in M, range-flushed
     - 1
     - 1
     - Held in E
   * - Host-bias device memory line in M, evicted or range-invalidated, sent
       after the AXI4 write of its data has completed
     - 0
     - 0
     - Not held

WRITEBACK with ``keep`` = 0 releases the line, and the host drops its record of
the device's ownership. With ``keep`` = 1 the host updates memory and keeps
that record, since the device still holds the line in E. A range flush of a
host-bias device memory line in M writes the data to device memory and keeps
the line in E without any host message. Device-bias lines never cause host
messages.

The block has at most one message outstanding per line over the request and
writeback channels together, from the transfer of a request or WRITEBACK to
the transfer of its grant or WB_ACK. The two device-to-host channels are not
ordered against each other, and neither are the two host-to-device channels.
A WRITEBACK that waits on its channel could otherwise reach the host after a
later request for its line and end the ownership that request was granted.
So a line whose WRITEBACK is queued in the eviction buffer, presented or
unacknowledged is neither requested again, by a miss or by a flip's
acquisition, nor written back again until its WB_ACK has arrived. Such a miss
waits with its MSHR allocated, and the acquisition retries.

The snoop response channel is not ordered against the request channel either.
No request for a line (RD_SHARED, RD_OWN or UPGRADE, from a miss, a re-arm or a
flip's acquisition) is sent while a snoop response with data for that line
waits to be transferred, in the host agent or in the bank. The host would
otherwise grant the line from its own stale copy before the dirty data arrived.
The host agent compares the line of each request, after the rotation over the
banks, with the lines of the open snoops, those it has taken and not yet
answered, because it cannot tell at that point which answers will carry data.
A snoop dropped as unexpected is never open. A request that
matches is not presented until every snoop it matched has been answered on the
snoop response channel. It waits at the head of the request channel, and the
requests behind it wait with it, as they do while ``host_req_ready`` is low. A
snoop taken after the comparison does not hold the request, since the bank had
no dirty copy of the line once it offered the request. The hold cannot
deadlock, because a snoop response waits only for ``host_snp_rsp_ready`` and
never for a request, so the hold ends when the host takes the response.

Snoops
------

The host sends SNP_INV to take a line back and SNP_SHARED to leave the device a
shared copy. A snoop is answered from the line's state as below, once any wait
described after the table is over.

.. list-table:: Snoop responses
   :header-rows: 1
   :widths: 30 35 35

   * - Device state
     - SNP_INV
     - SNP_SHARED
   * - Not held
     - RSP_I
     - RSP_I
   * - S
     - RSP_I, line dropped
     - RSP_S, line stays S
   * - E
     - RSP_I, line dropped
     - RSP_S, line goes to S
   * - M
     - RSP_I with data, line dropped
     - RSP_S with data, line goes to S
   * - E, with a range-flush WRITEBACK awaiting WB_ACK
     - RSP_I with data, line dropped
     - RSP_S with data, line goes to S
   * - In the eviction buffer with its dirty data for the host
     - RSP_I with data
     - RSP_I with data
   * - DC, or not held, in a device-bias page
     - RSP_I, line dropped
     - RSP_I, line dropped
   * - DD in a device-bias page
     - RSP_I with data, line dropped
     - RSP_I with data, line dropped

When a snoop takes the data of a line in the eviction buffer, the entry's
WRITEBACK is dropped if it has not yet been presented on ``host_wb``. One
already presented completes unchanged, and the entry is freed by its WB_ACK.
The host must accept a WRITEBACK and a snoop response with data for the same
line in either order, and the entry's WRITEBACK, if it was not presented before
that response, is never presented. The entry gives its data to no later snoop,
which is answered from the state the first snoop left in the cache, so a line
held only in the eviction buffer is then Not held.

A snoop to a line whose MSHR has not started (its bias lookup or a flip of its
page is still pending) or is still waiting for its first grant is answered at
once from the state. Once a grant has arrived, GRANT_S included, a snoop to the
line waits until that grant's fill has completed, together with the chain
applied at the fill and the requests parked on the line before the snoop, and
is then answered from the state. An MSHR of a device-bias line has started
once its bias lookup has answered device bias, whether or not its device memory
read has been presented, and a snoop checked after that waits for its fill in
the same way. An MSHR whose bias lookup answers after the page is marked
flipping waits for the flip instead. A snoop never waits for the grant of a
later UPGRADE or RD_OWN. A parked request that needs more ownership re-arms the
MSHR, which ends the snoop's wait, and a line held in S while its UPGRADE is
outstanding is answered at once. Requests parked after the
snoop take effect after it.

A snoop to a line with a device memory write in the eviction buffer, queued or
presented, waits for that write's B response and is then answered from the
state the line has after it. The device memory write is never dropped, so no
later host write of the line can be overtaken by it.

A snoop to a device memory line takes a bias check of its page. Checks are
pipelined. A check that misses the bias cache starts a table read and the
checks behind it go on. The table reads of snoops are presented ahead of those
of misses, except that a miss's table read that 64 snoop table reads have
passed is presented next. On a host-bias page the snoop is handled as above. On
a device-bias page the host no longer tracks the device's copy, so the line is
answered from its own state as the last two rows of the table give, dropped
from the cache and not written to device memory on the snoop's path. The snoop
also starts a device-to-host flip of the page unless one is already recorded
for it (see `Bias flips and the host`_). It never waits for that flip's walk.
Every snoop is answered within the bound given in `Snoop bound`_.

The line of a page whose flip to device bias has committed but whose walk has
not yet converted the line is answered by its tag as a device-bias line. A line
in E is answered as DC and a line in M as DD, so SNP_SHARED gets RSP_I, with
data from M, and the line is dropped.

Rules for the host
------------------

The block relies on the host to keep these rules. A message that breaks them in
a way the agent can see is handled as an unexpected message (see `Errors`_).
The outcome of other breaches is not specified.

* Every request gets exactly one response with its ID, of a kind allowed in
  the grant table.
* A grant is delivered before any snoop to the same line that the host issued
  after the grant. A grant and a snoop to one line delivered in the same cycle
  are taken as grant first.
* A snoop issued before a grant to the same line may be answered from the
  state before that grant or after its fill, so an answer without data that
  arrives after the grant leaves the line recorded as granted (after GRANT_M
  the device always holds it so). A grant to an UPGRADE of a host memory line
  carries the data while a snoop of the line is unanswered, because that snoop
  may have dropped the S copy.
* At most one snoop per line is outstanding, and snoop IDs are unique among
  outstanding snoops. An ID may be used again once its snoop is answered.
* The host may hold ``host_req_ready``, ``host_wb_ready`` or
  ``host_snp_rsp_ready`` low for any number of cycles. The snoop bound assumes
  ``host_snp_rsp_ready`` is high.
* A snoop response with data for a device memory line carries the only current
  copy of the line. The host must keep that data, or write it to device memory,
  before it grants the line again or lets device memory be read for it. A grant
  without data for such a line would make the device read a stale copy.
* A WRITEBACK whose line the host no longer records as held by the device
  (because a snoop took it after the eviction) is acknowledged with WB_ACK and
  its data discarded. Writing it to memory would undo a later write by a host
  CPU. The message model found this case (see the protocol model notes).
* A host-to-device flip sends no message that tells the host the page changed
  bias. The host keeps recording the lines it granted for the flip as held by
  the device, and a later snoop to one of them is answered as a snoop to a
  device-bias page.

Device memory
=============

Each AXI4 manager serves four banks, manager ``m`` serving banks ``4m`` to
``4m + 3``. Manager 0 also carries the bias tracker's table reads and writes.

Transactions
------------

Every read and write moves one whole line in one beat. The ports carry only the
fields below, and the subordinate treats every transaction as a normal,
non-exclusive access.

.. list-table:: ``axi_ax_t`` (69 bits), used for AW and AR
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Value
   * - ``id``
     - [68:61]
     - ``axi_id_t``
   * - ``addr``
     - [60:13]
     - Byte address of the line, ``addr[5:0]`` = 0
   * - ``len``
     - [12:5]
     - 0 (one beat)
   * - ``size``
     - [4:2]
     - 6 (64 bytes)
   * - ``burst``
     - [1:0]
     - 1 (INCR)

.. list-table:: ``axi_id_t`` (8 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``from_bias``
     - [7]
     - 1 for the bias tracker's table traffic, 0 for the banks
   * - ``bank``
     - [6:5]
     - Bank within the manager's group (bank number mod 4). Zero for the bias
       tracker.
   * - ``index``
     - [4:0]
     - MSHR index for a read, eviction entry for a write. A slot of the bias
       tracker when ``from_bias`` is 1.

.. list-table:: ``axi_w_t`` (578 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Value
   * - ``data``
     - [577:66]
     - The line, laid out as on the request ports
   * - ``strb``
     - [65:2]
     - All ones
   * - ``last``
     - [1]
     - 1
   * - ``user``
     - [0]
     - Poison: 1 when the line holds a poisoned word

.. list-table:: ``axi_b_t`` (10 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - [9:2]
     - ID of the write
   * - ``resp``
     - [1:0]
     - ``axi_resp_e``

.. list-table:: ``axi_r_t`` (524 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - [523:516]
     - ID of the read
   * - ``data``
     - [515:4]
     - The line
   * - ``resp``
     - [3:2]
     - ``axi_resp_e``
   * - ``last``
     - [1]
     - Must be 1
   * - ``user``
     - [0]
     - Poison: 1 poisons every word of the line

Ordering and limits
-------------------

Every ID is used by at most one outstanding read or one outstanding write at a
time, so the subordinate may return reads and write responses in any order. A
manager has at most 48 reads outstanding, counted from the AR transfer to the R
transfer. W transfers follow the order of AW transfers, and a W may be
presented before its AW as AXI4 allows. The block may hold ``axi_r_ready`` or
``axi_b_ready`` low.

For any one line, the block never has two writes outstanding, and never a read
and a write outstanding together. A writeback of a line (eviction, range
operation or flip) waits for the B response of an earlier write to the same
line. A miss to a line whose write is outstanding waits for its B response, or
takes a device-bias line's data from the eviction buffer without a read.

A table word is updated by reading the table line that holds it, replacing the
word and writing the whole line back. The bias tracker makes one such update at
a time, so updates to one table line never overlap.

Responses
---------

OKAY and EXOKAY are both taken as success. SLVERR or DECERR on a read poisons
every word of the fill and logs ``AXI_READ``. On a write, SLVERR or DECERR logs
``AXI_WRITE`` and has no other effect on a bank's write. A table read that
returns an error logs ``AXI_READ``, and one that returns ``user`` = 1 without an
error logs ``POISON_IN`` with the fields of ``AXI_READ``, which give bank zero,
the bias tracker's slot in the set field and way bit 0 set, and name no table
line.

A flip reads its page's table line for its table update, and a command flip
also reads it first to find the page's bias (its table probe). When either
read returns SLVERR or DECERR, the line is read once more. The read has failed
when it returns ``user`` = 1, or when the second read also returns SLVERR or
DECERR. A bias check's table read fails at its first SLVERR, DECERR or
``user`` = 1. Nothing is written from a failed read, the table word is not
cached, and the bias cache copies drop the word of a flip's page. The flip
times in `Bias flips and the host`_ and the snoop bound count the second read,
which goes to the port ahead of the snoop table reads.

A table line may fail for a while and then read correctly again, so the block
keeps what it has given the host on the strength of a failed read. A page
given to the host that way is owed host bias. The block holds the owed pages
of up to four table lines. Every later read of such a line takes an owed
page's bit as host bias before the word is used or cached, and every write of
the line writes the line's owed bits as host bias and ends them. A read of an
owed line that succeeds makes the block write the line, as soon as the table
unit has no other request and no snoop check waits. That write takes the
place of a table unit request in progress in the bounds of this
specification, which it does not lengthen. A reset of the block ends every
owed page.

The outcome of a failed read is as follows.

* A bias check of a page that is owed host bias answers host bias.
* A snoop check of any other page that no flip holds answers host bias, and
  the page is recorded for a flip to host bias as for a snoop to a device-bias
  page.
* A bank miss to any other page records its page in the same way and is
  looked up again once that flip has ended. It takes a place of the record
  that no open snoop can claim. While it waits for one, the block holds one
  place back from new snoops. Its lookup then ends at most 122,716 cycles
  (large build) or 122,984 (small) after the answer of its failed read. These
  are the check part of the snoop bound (2,225), the end of the walk at the
  head of the record with a command flip's hold (3,311, small 3,319), one
  table read to record the page (2,156), the recorded flip (112,868, small
  113,128) and the table read after it (2,156). When the page is that of a
  flip to device bias that has not committed, the failed read also aborts
  that flip (see `Bias flips and the host`_).
* A command flip to device bias ends at once with ``DONE`` and ``ABORTED``
  when its probe fails, with no line operation sent and nothing written. When
  its update read fails, it ends with ``DONE`` and ``ABORTED``, nothing is
  written, the page keeps its bias, and the lines that its walk converted stay
  DC or DD.
* A command flip to host bias whose probe fails walks the page as every flip
  to host bias does (see `Bias flips and the host`_), which leaves a
  host-bias page unchanged, and then makes its update as usual.
* A flip to host bias, started by command or by a snoop, whose update read
  fails, or whose table write returns SLVERR or DECERR, completes with its
  page owed host bias. A command flip ends with ``DONE`` without ``ABORTED``,
  and a snoop-started flip frees its place in the record. When the owed pages
  of four other table lines are held, the flip walks its page again and
  repeats its update, until one of those lines has been written or its own
  update succeeds. A command flip stays busy meanwhile, and a snoop-started
  flip keeps its place in the record, and the flips recorded after it wait.

The MSHR lifetime (see the architecture, MSHR file and chains) counts 2,160
cycles for a bias lookup. The lookup of a bank miss whose table read fails, for
a page that is not owed host bias, takes that row and the wait above, which is
2,160 + 122,716 = 124,876 cycles on the large build and
2,160 + 122,984 = 125,144 on the small. The lifetime of its MSHR therefore
grows by 122,716 cycles (small 122,984), to 126,814 (small 126,370) before the
additions that the lifetime names. A flip to device bias, and any other wait
bounded by one MSHR lifetime, grows by as much when the MSHR it waits for is
such a miss. A wait for the first MSHR of a bank to free grows only when every
MSHR of the bank is such a miss. The flip to device bias then ends within
8,356 + 122,716 = 131,072 cycles on the large build and
7,372 + 122,984 = 130,356 on the small, plus four host answers. A miss to the
flip's own page whose table read fails before the commit aborts the flip
instead.

A table line that returns ``user`` = 1 is poisoned and stays so, because the
block never writes a line whose read returned ``user`` = 1 (the bits of the
line's other pages are not known), and its owed pages are held until a reset.
The block does not repair a table line whose read failed, and it reports the
failure only through the ``AXI_READ`` and ``POISON_IN`` records above, which
do not tell a flip's read from a bias check's. Software that rewrites or
remaps the line stops its traffic, runs a range flush over the whole address
space so that no dirty line is lost, resets the block and writes the line
before the first request to the window, as at initialization (see `Bias
table`_). Host bias is safe for every page of the line, because the block then
holds no line, and software can then flip by command the pages that it wants
in device bias. The reset also clears the registers (see `Reset`_).

Bias table and flips
====================

Bias table
----------

The bias table holds one bit per 4 KiB page of the device memory window, 1 for
device bias and 0 for host bias. Page ``p``, counted from the window base
(``p = (address - DEVMEM_BASE) / 4096``), is bit ``p mod 64`` of the 64-bit
little-endian word at byte address ``BIAS_TABLE_BASE + 8 * (p div 64)``. The
table lives in device memory and the block only reads it and updates it during
flips. Software writes the table only after a reset of the block and before the
first request to the window, when the bias cache is empty, and rewrites a
table line whose read failed in the same way (see `Responses`_). The table region must
not be accessed through the request ports or by the host.

Line states
-----------

A cached line is in one of six states. I, S, E and M are the MESI states of a
line under the host's coherence, which covers host memory lines and host-bias
device memory lines. DC and DD are the states of a device-bias line, which the
host does not track: DC is clean against device memory and DD is dirty. The
conversion walk of a host-to-device flip moves E to DC and M to DD. On eviction
a DC line is dropped and a DD line is written to device memory, with no host
message in either case.

Bias flips and the host
-----------------------

A flip changes the bias of one page. Flips to device bias are started only by
``FLIP_CMD``. Flips to host bias are started by ``FLIP_CMD`` or by a snoop
whose bias check finds a device-bias page. No flip waits for the host after its
commit, and no snoop waits for a flip.

A flip from host to device bias leaves the page host bias until its commit.
The flip acquires every line of the page that the device does not hold in E or
M, once, with UPGRADE for a line held in S and RD_OWN for a line not held. A
line whose MSHR has its fill still to come is acquired through that MSHR. If
the MSHR has sent nothing yet and holds no merged read, it sends RD_OWN in
place of RD_SHARED, and if its fill brings the line in S, it sends UPGRADE at
that fill. A read that reaches the line after that shared fill and before the
UPGRADE's grant is answered from the S copy while the line is held in S,
unless a request to the line that the fill did not answer still waits. An
earlier write or atomic of the same port to the line counts as such a
request until it has taken effect. A line whose MSHR is past its fill is
requested after that MSHR frees, and a line with a WRITEBACK awaiting WB_ACK
is requested only after the WB_ACK. The same holds for a range-flushed line
that an MSHR keeps in E until its writeback completes (the WB_ACK, or the B
response of a device memory line's write). The flip sends nothing for it
while that MSHR waits, and once the MSHR frees the line is counted if it is
held in E or M and requested otherwise. While the flip runs, no line of the
page is chosen as a victim. Misses to the page are host-bias misses until the
commit, so they ask the host for their lines.

The flip aborts when the device loses a line of the page before the commit, to
a snoop, a range invalidate or an uncorrectable tag error. It also aborts on
any snoop to the page in that time, held line or not, and on a snoop to the
page checked after the ``GO`` write that is still unanswered when the flip
starts. A bank miss to the page whose table read fails in that time, while the
page is not owed host bias, aborts the flip as well, because the miss waits
for a flip of the page to host bias, which cannot start before the command has
ended (see `Responses`_).
Whether a snoop checked before the ``GO`` write and answered after it aborts
the flip is free. An aborted flip sends no further acquisition, sets ``DONE``
and ``ABORTED`` and counts in ``CNT_FLIP`` and ``CNT_FLIP_ABORT``. The page
stays host bias and the lines already acquired stay in E or M under the host's
coherence, so a later snoop to them is answered as for any host-bias line. No
line is acquired twice, so every flip to device bias ends. A flip to device
bias also ends with ``ABORTED`` when a read of its table line fails (see
`Responses`_). At its table probe it has acquired nothing, and at its table
update the page keeps its bias while the converted lines stay DC or DD.

An acquisition whose own RD_OWN or UPGRADE was allocated in its bank before
the abort reached it, at most two cycles after the abort, still sends it, and
no other acquisition sends anything. An MSHR that the flip acquires through
goes on as if it had not been marked. If its RD_OWN for the flip is not yet on the
request channel, it sends RD_SHARED instead. If it has sent RD_SHARED, or its
UPGRADE for the flip is not yet on the request channel, a line granted in S
stays in S unless a write or atomic to the line needs the UPGRADE. A RD_OWN or
UPGRADE already on the channel completes as usual. ``DONE`` does not wait for
these MSHRs, and no acquisition of the aborted flip counts toward a later one.

From the cycle the tracker has seen every line of the page held in E or M,
range operations skip the page's lines as victim choice does. The commit is a
single cycle, taken once that hold has reached the banks and their loss-report
delay of 4 cycles has passed with no loss reported. A loss, a snoop check or
such a failed table read in the cycle of the commit aborts the flip, because
the abort wins. An uncorrectable tag error reported after the commit is
a loss after it, which drops the line as for any tag error and does not abort
the flip. From the commit every bias check of the page answers device bias,
and a snoop checked after it is a snoop to a device-bias page. A line of the
page in E then answers as DC and a line in M as DD (see `Snoops`_). A walk
converts the page's lines from E to DC and from M to DD, and until it has
finished no line of the page is chosen as a victim or handled by a range
operation. The walk passes over a line's MSHR that is still waiting for its
bias lookup or whose lookup has answered device bias, such as the MSHR of a
miss to a line that an uncorrectable tag error dropped after the commit. The
first has sent nothing and the line is not cached, whether it is a new miss or
was re-armed by a parked request after its line was lost. Its lookup answers
device bias, or, when a snoop checked after the commit has started a flip of
the page to host bias, waits for that flip and then uses host bias. The second
brings the line in DC, or in DD after a write, with its fill. No line of a
device-bias page is ever written back to the host. The table word is then
written in every bias cache copy and in device memory, and the flip completes
with ``DONE``.

A flip from device to host bias marks the page as flipping from its start (the
``GO`` write, or the bias check of the snoop that starts it). Misses to the
page wait until the flip ends and then use host bias. A walk flushes every
DC and DD line of the page, writing DD lines to device memory and dropping DC
lines, and leaves lines in S, E or M, which the host granted, as they are. A
DC or DD line whose MSHR has a fill or chain in progress is flushed after
them. An MSHR that has sent nothing yet is passed over and resolves with host
bias after the flip. An MSHR that asks the host for its line, and a line whose
WRITEBACK to the host waits in the eviction buffer, are passed over as well.
An MSHR whose line is lost after its fill and that a parked request then
re-arms starts again with a bias lookup, so it is passed over and waits for the
flip in the same way. When every write has its B response, the table word is
written in every bias cache copy and in device memory, and only then is the
page host bias. If the update's read or write fails, the flip completes with
the page owed host bias (see `Responses`_). A flip to host bias that has
ended with ``DONE`` has completed in either case: every later bias check of
the page answers host bias until a flip to device bias. The flip sends no host
message. A snoop to the page while it flips is answered as a snoop to a device-bias page and starts
nothing else.

Every page that a snoop starts flipping is recorded, whether or not the host
reuses the snoop IDs, and the recorded pages are walked one after another in
the order of their first snoops. The record holds 64 pages. A snoop to a device
memory line holds a place in it from its transfer until its bias check has
answered, and keeps the place when the check finds a device-bias page that is
not yet recorded. A bank miss whose table read failed can record a page too
(see `Responses`_). The place is freed when that page's flip ends, with the B
response of its table write, or when its update read or write fails and the
page is owed host bias. ``host_snp_ready`` is low while every place is held,
and while every place but one is held and such a bank miss waits for one. The
snoop bound counts from the transfer and the walks need nothing from the host, so
the wait always ends. Snoops are answered without waiting for the
walks. Flips started by snoops count in ``CNT_FLIP`` but do not change
``FLIP_STATUS``.

A command flip starts in the cycle after its ``GO`` write. Before its table
probe it waits until the snoop-started flip of its page has ended if that flip
was recorded by the cycle the command starts, a record made in that cycle
included. A flip of the page recorded after that cycle is walked after the
command has ended, and the flips recorded behind it wait with it. Flips of one
page therefore take place in the order they start.

A recorded flip waits for at most the 63 walks recorded ahead of it and for
the end of one command flip, and one walk ends within the time in the table
below. A command flip keeps a flip of its page recorded after its start
waiting for at most the conversion walk and table write rows of the flip to
device bias table, 1,572 cycles on the large build and 1,576 on the small. A
flip to host bias records no snoop to its page, and the misses to its page
wait for it without a table read. A snoop checked, or a bank miss's table read
that fails, before the commit of a flip to device bias aborts the flip, so a
record of either kind is made only after the commit or while the table probe
of a page that is already device bias is in progress, which is shorter. A
recorded flip therefore ends within 64 walk times and that wait, counted from
its snoop's transfer (112,868 cycles on the large build and 113,128 on the
small). The walk time assumes, as the snoop bound does, that device memory
returns every response within 64 cycles.

A walk's table write is a read and a write of the table line, and it starts
only when no snoop table read is in flight. Once 48 snoop table reads have been
loaded while it waits, no further snoop read is loaded until it has started.
At most 51 snoop table reads are therefore presented between the completion of
the walk's last line operation and its table write, however often the host's
checks miss the bias cache.

.. list-table:: Walk of a flip to host bias, in cycles
   :header-rows: 1
   :widths: 30 8 8 54

   * - Step
     - Large
     - Small
     - Basis
   * - Fills, chains and parked requests of the page's lines
     - 540
     - 544
     - The fill, fill pass and parked-request rows of the snoop bound
       (272, 12 or 16, and 256). Lines wait for their MSHRs together. An
       MSHR that the parked requests re-arm is passed over.
   * - Line operations
     - 64
     - 64
     - 64 lines, one per cycle even when one bank holds them all
   * - Device memory writes of DD lines
     - 191
     - 191
     - 64 writes behind 59 of the manager group, presented one per cycle,
       then 64 in memory and 4 in the loop
   * - Table read
     - 816
     - 816
     - At most 65 table reads ahead of its own, as in the table-read row of the
       snoop bound: 16 snoop reads in flight when the walk asks for the table,
       48 loaded after that, and the read of the table unit's request in
       progress (544). The request in progress and the walk's own read each
       read the line once more after an error, each presented in the
       tracker's next slot and returned in the following round (136 each).
   * - Table write
     - 128
     - 128
     - As the device memory write row of the snoop bound
   * - Walk
     - 1,739
     - 1,743
     -

A command flip to host bias ends within 3,361 cycles on the large build and
3,365 on the small, counted from the ``GO`` write, or from the end of a
recorded flip of the same page when the command waited for one, provided
device memory returns every response within 64 cycles. Its table probe and
its update's read each take the table read of the command in the flip to
device bias table below (1,219), and the other rows of the walk take 923
cycles (small 927). It needs nothing from the host, and a failed probe or
update read ends it within the same time while the block has an owed entry
for its table line (see `Responses`_).

Requests that hit lines of a flipping page before the flip reaches them
complete normally, and otherwise the order between a request and a flip is
free.

A flip to device bias ends within the time in the table below plus four times
the longest time the host takes to answer one of the block's requests or
WRITEBACKs, counted from the ``GO`` write, or from the end of a recorded flip of
the same page when the command waited for one, provided the host keeps
``host_req_ready`` and ``host_wb_ready`` high and device memory returns every
response within 64 cycles. The lines of a page are acquired together, so the
time is that of the slowest line. A line waits for at most one MSHR lifetime
(see the architecture, MSHR file and chains) before its own request, whichever
MSHR it waits for, and `Responses`_ gives what a bank miss whose table read
fails adds to that wait. A reply kept for a port that holds
``port_rsp_ready`` low keeps no MSHR that an acquisition can take, so the
wait does not depend on the ports. A snoop that takes a line of the page
aborts the flip, so the time counts no such snoop, and an aborted flip ends
within the same time once no further snoop takes a line of the page. A flip
to host bias needs nothing from the host.

.. list-table:: Flip to device bias, in cycles
   :header-rows: 1
   :widths: 30 8 8 54

   * - Step
     - Large
     - Small
     - Basis
   * - Table read of the command
     - 1,219
     - 1,219
     - The walk's table-read row (816) and one table write of the snoop
       context, which the table unit takes first, as in the table-read row of
       the snoop bound (403)
   * - Acquisitions issued
     - 64
     - 64
     - 64 lines, one per cycle
   * - First acquisition pass
     - 161
     - 165
     - The row of the snoop bound for the other work of the bank at S0 (153,
       small 157), and S0 to S7
   * - Wait for the line's MSHR or for an MSHR
     - 4,098
     - 3,386
     - One MSHR lifetime, with three host answers (WB_ACK, request and
       UPGRADE). A line whose MSHR has its fill still to come is acquired
       through it. A line whose MSHR is past its fill, or keeps the line after
       a range flush, waits for it to free. A
       line without an MSHR waits for the first of the bank's MSHRs to free,
       because walker operations issue ahead of queue entries.
   * - Own request
     - 1,073
     - 789
     - The request (384, small 96), device memory read (272), fill pass
       issue (153, small 157), fill pass (8) and replay (256) rows of the
       MSHR lifetime, with one host answer. The line's lookup needs no bias
       read, and a WRITEBACK of the line was queued before the flip and ends
       within the wait above.
   * - Last acquisition pass
     - 161
     - 165
     - As the first pass
   * - Freeze and commit
     - 8
     - 8
     - The last report (2), the hold reaching the banks (1), their
       loss-report delay (4) and the commit (1)
   * - Conversion walk
     - 225
     - 229
     - 64 lines, one per cycle, then the other work of the bank at S0 and S0
       to S7 as for an acquisition pass
   * - Table write
     - 1,347
     - 1,347
     - The read of the table line as for the command's table read (1,219) and
       the write, as the device memory write row of the snoop bound (128)
   * - Flip
     - 8,356
     - 7,372
     - Plus four host answers

A reset ends a flip in progress. ``FLIP_STATUS`` reads zero afterwards, and
the page's table word in device memory holds its old or its new value. Lines
are lost as for any reset (see `Reset`_).

Flow control
============

A request port accepts at most one request per cycle, and ``port_req_ready``
comes from a per-bank credit count, so it is registered and never depends on
the banks in the same cycle. A credit returns at most five cycles after it is
used (port input register, grouping, crossbar and queue write, S0 issue, credit
return), and four when the bank pops the entry in the first cycle it is at the
queue head. Each bank input queue holds 8 entries in the large build and 16 in
the small build, at least the credit loop plus two, so a port stalled by
credits never leaves its bank idle. A bank issues one queue entry, group,
fill, snoop or maintenance operation per cycle, and a hot word sustains one
group per cycle.

READ hits issue at one per cycle. WRITE and atomic hits to different lines
issue at about 0.96 per cycle when their lines fall in uniformly random sets.
A WRITE or atomic hit reads its line and writes it back, because the data array
stores whole 64-bit words with their check bits, so it takes the single-port
data sub-array of its set twice. A bank has four sub-arrays, interleaved by
set, and a write that meets a read of its sub-array waits in the bank's
eight-entry write buffer. S0 is held while the buffer could hold two entries in
the next cycle, because the seven operations from S0 to S6 may each still add
one. Hits whose lines all fall in one sub-array therefore issue at no more than
one every two cycles, unless their writes merge in the buffer because they
share a line.

A miss that finds every way of its set pending, or no free eviction entry, is
cancelled together with the younger entries of its bank queue and reissued in
order later. So is a request to a line whose earlier miss has already been
filled and is still finishing the requests that waited for it. Fills and
snoops go on meanwhile. The cancellation is not visible at the ports except as
delay, and per-port order is kept.

Each AXI4 manager has a loop of four cycles outside the memory (AR
arbitration, output register, R routing, ID release). Its 48 reads in flight
cover 32 cycles of memory latency (100 ns) plus that loop, so one read beat per
cycle is sustained.

Each bank has 12 eviction entries. A dirty device-bias victim holds its entry
from the cycle it is chosen at S2 until its B response has been taken, which is
eight cycles plus the time from its W transfer to its B transfer when the
manager's write channel is free (41 cycles with a 33-cycle write response).
Its write is presented to the manager in the cycle after its data is read at
S6, and the entry takes a new victim two cycles after the B transfer. A stream of
misses over dirty device-bias lines at one read beat per manager per cycle
evicts 0.25 lines per cycle in each bank, which keeps about 10 of the 12
entries busy. A miss that finds no free entry is cancelled and reissued as
described above. A dirty host memory victim holds its entry until WB_ACK.

Each host link channel carries one message per transfer. A miss on a clean
host memory line costs one transfer on the request channel and one on the
response channel. A miss that evicts a dirty host memory line adds one
WRITEBACK on the writeback channel and one WB_ACK on the acknowledge channel,
so a stream of such misses can move one line in each direction per cycle and
is limited by the link's data bandwidth, not by the message count. Each bank
offers its MSHR requests and its WRITEBACKs separately, and the agent takes at
most one request and one WRITEBACK per cycle, each from the banks in rotation.
The host may hold ``host_req_ready`` and ``host_wb_ready`` low for any number
of cycles. Eviction entries whose WRITEBACK cannot leave stay busy, and misses
that need them are cancelled and reissued as above.

Snoop bound
-----------

Every snoop is answered within the bound in the table, counted from its
transfer on the snoop channel to the transfer of its response. The bound
assumes that the host keeps the rules above and holds ``host_snp_rsp_ready``
high, which is the host's only part in it, and that device memory returns every
response within 64 cycles of the cycle the block presents the request. It holds
whatever the request ports, ``host_req_ready``, ``host_wb_ready``, the host's grant latency and
the flips in progress do. Each row is a wait on one of the block's own
resources, and the rows are added although no single snoop meets all of them.

.. list-table:: Snoop bound in cycles
   :header-rows: 1
   :widths: 30 8 8 54

   * - Step
     - Large
     - Small
     - Basis
   * - Snoop input register and routing
     - 2
     - 2
     -
   * - Bias lookups of other snoops ahead
     - 63
     - 63
     - 63 other snoops outstanding, one lookup each, one per cycle
   * - Bias lookup of its own page
     - 4
     - 4
     -
   * - Table read on a bias cache miss
     - 2,156
     - 2,156
     - At most 66 table reads ahead of its own: 63 of other snoops and three
       of the table unit, one already presented, its second read after an
       error, which goes to the port ahead of snoop reads, and one passed by
       64 snoop reads. Manager 0 takes at least 48 reads per 68-cycle round
       and gives the tracker one in every five of them, 67 slots in 7
       rounds, so the 67 reads are presented within 7 rounds and the last
       returns in the eighth (544). Table writes of the two flip contexts also take the
       table unit ahead of it. No snoop read is loaded while one runs, the
       other context's write can start as it ends, and a waiting write stops
       the loads once 48 snoop reads have been loaded, so at most two come
       before the first load and two after the 48th (1,612). Each is a read
       presented in the tracker's next slot and returned in the following
       round (136), the read again after an error (136), a write as in the
       device memory write row (128), and 3 cycles to finish and answer.
   * - Device memory write of the line already in the eviction buffer
     - 128
     - 128
     - 59 writes of the manager group ahead, presented one per cycle, then 64
       in memory and 4 in the loop
   * - Fill of the line's MSHR
     - 272
     - 272
     - At most 119 reads of the manager group are ahead of it (23 of its own
       bank and, in round robin, 24 of each other source). With 48 in flight it
       is presented in the fourth round at worst, and a round takes 68 cycles.
   * - Fill pass and chain replies
     - 12
     - 16
     - S0 to S7, then 32 replies at one per port per cycle
   * - Requests parked before the snoop
     - 256
     - 256
     - 32 replay entries, each issued within 8 cycles of the one before
   * - Other work of the bank at S0
     - 153
     - 157
     - 63 other snoops issued at most twice each (126), and the other fills
       of the bank (27, or 31 on the small build)
   * - Snoop pass
     - 8
     - 8
     - S0 to the answer at the host agent
   * - Responses of other snoops ahead
     - 63
     - 63
     -
   * - Response output register
     - 1
     - 1
     -
   * - Bound
     - 3,118
     - 3,126
     - 9.74 us and 9.77 us at 320 MHz

The rows add up to 3,118 cycles on the large build and 3,126 on the small
build. A snoop to a host-bias line skips the table read when the bias cache
holds its word, and a snoop to a host memory line takes no bias check. A snoop
to a device-bias line never meets a fill of its line with an ownership grant,
but it may meet the fill of an MSHR whose bias lookup answered device bias
before the page was marked flipping. That fill's read may still wait behind
the 119 reads of the fill row. Only the table-read row depends on the flips in
progress, through the table writes it counts, and no row depends on another
snoop's page. The wait for a free place in the record of snoop-started pages
comes before the transfer and is not counted.

A miss's table read is presented after at most 64 snoop table reads that pass
it and returns within the 2,156 cycles of the table-read row, counted from its
bias lookup.

Meeting points
==============

The table gives the outcome wherever requests, host messages and maintenance
meet on one address or resource, or says that the order is free. Where the
order is free, each operation still takes effect atomically at one point in
the line's serial order.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Meeting point
     - Outcome
   * - Atomics to one word in one cycle
     - Combinable atomics from different ports to one 64-bit word that enter
       the router in one cycle form a group and take effect in ascending port
       number. 32-bit atomics to either half of the word join the group. CAS
       and FADD are not grouped, and their order against the group is free.
   * - Reads and writes to one line in one cycle
     - Order free between ports
   * - One port's requests to one line
     - Issue order, whatever the opcodes, hits, misses, parking, replays and
       cancellations at S2. Responses may still return in any order.
   * - Different ports, one line
     - Order free, with one serial order per line
   * - Request against snoop
     - Order free. The snoop's response data, when it has any, is the line's
       value at the snoop's point in the serial order. After SNP_INV the line
       is acquired again by the next request that needs it. A chain whose MSHR
       has received a grant is applied in full before the snoop.
   * - Grant against snoop
     - A snoop that arrives before the MSHR's first grant is answered from the
       state at once. After any grant the snoop waits for that grant's fill,
       chain and earlier parked requests, but never for a later grant. A grant
       and a snoop in the same cycle are taken as grant first.
   * - Snoop against eviction
     - A line whose dirty data waits for the host is answered from the
       eviction buffer with the data, and the entry's WRITEBACK is dropped if
       not yet presented. A line with a device memory write in the buffer,
       queued or presented, is answered after that write's B response.
   * - Snoop against a range flush
     - A line with a flush WRITEBACK awaiting WB_ACK is answered with data
   * - Snoop against a device-bias page
     - Answered from the line's own state, RSP_I with data from DD and without
       data from DC or an absent line, and the line is dropped. The snoop
       starts a device-to-host flip unless one is already recorded for the
       page, and never waits for its walk. A snoop whose check's table read
       fails starts such a flip as `Responses`_ gives.
   * - Snoops to several device-bias pages
     - Each snoop is answered from its own line, and its bias check and table
       read do not wait for those of other snoops. Every page is recorded,
       and the pages are walked one after another in the order of their first
       snoops.
   * - Miss and snoop to one line of a device-bias page
     - A snoop to a line whose MSHR has not started is answered at once from
       the cache state. If the miss's bias lookup answers before the snoop's
       check, the MSHR has started, the miss reads device memory even when
       its read is still queued, and the snoop waits for that fill. If it
       answers after, the miss waits for the flip and asks the host. Either
       order gives one serial order per line.
   * - Eviction against a group in the ALU
     - The victim's written-back data includes every update that was answered
       before or is being applied in the same pass.
   * - Two writebacks of one line
     - The second waits for the B response or WB_ACK of the first
   * - Miss against a line being written back
     - Waits for the write to complete and, for a line that sent WRITEBACK,
       for its WB_ACK, or refills a device-bias line from the eviction buffer
   * - Flip against traffic
     - Misses to a page flipping to host bias wait for the end of the flip.
       Misses to a page flipping to device bias go to the host until the
       commit and use device bias from it. A miss whose table read fails
       before the commit, for a page not owed host bias, aborts the flip. Hits
       before the flip reaches their line complete normally, and the order
       between a request and the flip is otherwise free. After a device-to-host
       flip no line of the page is held in a device-bias state and the data of
       every line that was DD is in device memory. After a host-to-device flip
       that completed, the host holds no line of the page. After one that
       aborted before its commit, the page is host bias and its lines are held
       as the host granted them. After one whose table probe failed, nothing
       has changed. After one whose table update read failed, the page keeps
       its bias and its converted lines stay DC or DD.
   * - Snoop against a host-to-device flip
     - A snoop to the page checked before the commit, or checked after the
       ``GO`` write and still unanswered when the flip starts, aborts the flip
       and is answered
       as a host-bias snoop. A snoop checked in the cycle of the commit also
       aborts it. A snoop checked after the commit is a snoop to a
       device-bias page, and a line not yet converted answers as DC from E
       and as DD from M.
   * - Line loss against a host-to-device flip
     - A line of the page lost before the commit to a range invalidate or an
       uncorrectable tag error aborts the flip. Range operations and victim
       choice skip the page's lines from the cycle the tracker has seen every
       line held until their tags are converted. An uncorrectable tag error
       after the commit drops the line and does not abort.
   * - Flip against a pending chain
     - The flip's flush or acquisition of the line waits for the line's MSHR,
       chain and parked requests. In a flip to host bias, an MSHR that has
       sent nothing yet is passed over and resolves with host bias after the
       flip.
   * - Range operation against traffic
     - Order free per line. A line with an MSHR is handled after its fill.
       When ``RANGE_STATUS.BUSY`` falls, every line of the range that was
       cached when ``GO`` was written and not requested since, other than a
       line of a page that a flip to device bias holds, has been written back
       (flush) or dropped (invalidate). Lines requested during the operation
       may be cached and dirty again.
   * - Command against a busy unit
     - The ``GO`` write gets PSLVERR and is ignored
   * - Error records in one cycle
     - Entered in a free order
   * - Traffic against reset
     - Reset ends every transaction, see `Reset`_

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 28 48 14 10

   * - Error
     - Outcome
     - Log
     - Counter
   * - Misaligned atomic, FADD of 64 bits, opcode 15
     - ERROR reply with zero data, no side effect
     - None
     - None
   * - Correctable data error
     - Reply corrected with status OK, corrected word written back (scrub)
     - ``DATA_CE``
     - ``CNT_ECC_CE``
   * - Uncorrectable data error
     - Word marked poisoned, see `Poison`_
     - ``DATA_UE``
     - ``CNT_ECC_UE``
   * - Correctable tag error
     - Tag corrected and written back, the access proceeds
     - ``TAG_CE``
     - ``CNT_ECC_CE``
   * - Uncorrectable tag error
     - The way is made invalid. A dirty line held there is lost, so a later
       access reads device memory or the host's copy.
     - ``TAG_UE``
     - ``CNT_ECC_UE``
   * - Poison received from the host or in RUSER
     - Every word of the line poisoned
     - ``POISON_IN``
     - None
   * - SLVERR or DECERR on a read
     - Every word of the fill poisoned
     - ``AXI_READ``
     - None
   * - SLVERR or DECERR on a write
     - No other effect
     - ``AXI_WRITE``
     - None
   * - Unexpected host message
     - Dropped
     - ``HOST_UNEXP``
     - None
   * - Record with the error log full
     - Record dropped, ``ERR_STATUS.OVERFLOW`` set
     - None
     - None

A word that is already poisoned is not logged again when it is read.

An unexpected host message is one of these: a grant whose ID kind is 3 or
names no request waiting for a grant, a grant of a kind the grant table does
not allow for its request (op code 3 included), a grant without data where
data is required, a WB_ACK whose ID names no WRITEBACK waiting for it, and a
snoop to a line that already has a snoop outstanding. A dropped message
gets no answer, so the transaction it belonged to may never complete.

Poison
------

A word becomes poisoned through an uncorrectable data error, and every word of
a line becomes poisoned when it arrives with poison from the host or device
memory or with an AXI4 read error. Poison is kept in the cache and sent on with
the line (``poison`` or ``user`` set when any word of the line is poisoned).

.. list-table:: Replies and values on a poisoned word
   :header-rows: 1
   :widths: 28 72

   * - Request
     - Outcome
   * - READ
     - POISON when any word of the line is poisoned
   * - WRITE
     - A poisoned word with all eight bytes enabled takes the new data and is
       no longer poisoned. A poisoned word with only some bytes enabled stays
       poisoned and unchanged. Other words take their enabled bytes as usual.
       The reply is POISON when a poisoned word had only some bytes enabled,
       and OK otherwise. A poisoned word with no byte enabled stays poisoned
       and unchanged and does not make the reply POISON.
   * - CAS, FADD
     - POISON, the word stays poisoned and unchanged
   * - Combinable atomic, alone, in a group or in an MSHR chain
     - Every reply is POISON. The word stays poisoned and unchanged, unless a
       segment's composed map is constant over the whole word. Then the word
       takes the value that the last such segment and the segments after it
       give, and is no longer poisoned. A 64-bit STORE or SWAP alone is such a
       segment.

A single atomic is a segment of its own. A group is divided into segments in
port order, and an MSHR chain on a word is one segment. Each atomic has a key: ADD has add with its size, AND, OR and XOR
have Boolean at either size, SMIN and SMAX have signed clamp with their size,
and UMIN and UMAX have unsigned clamp with their size. LOAD and 64-bit STORE
and SWAP fit any segment. A 32-bit STORE or SWAP fits a Boolean segment or a
32-bit add or clamp segment. A segment takes the key of its first member that
has one, and a member that does not fit starts a new segment. A keyed member
that a 32-bit STORE or SWAP ahead of it in the segment does not fit also starts
a new segment. A segment's map is constant when its result does not depend on
the old word, for example a segment holding a 64-bit STORE, one whose 32-bit
stores cover both halves, or a clamp whose bounds meet (SMAX 5 followed by
SMIN 3).

Without poison, a group or chain gives the same replies and final value as its
members applied one at a time in its order, so segments are visible only
here. A test that checks these outcomes presents the group in one cycle to an
idle block.

Reset
=====

The block has one clock domain and one reset, and there is no partial reset.
``rst_n`` is asserted asynchronously and released inside the block
synchronously to ``clk`` by a two-stage synchronizer. Its second stage has one
flop per unit instance (each request port, the router, each bank, each device
memory port, the host agent, the bias tracker and the control block), and each
copy drives only the asynchronous clears of its own unit. The release of a copy
reaches every clear of its unit within the cycle that follows, so every flop
of the block leaves reset at the same edge.
A reset clears every control flop and register,
discards the cache contents, the queues and every outstanding transaction, and
loses dirty data. Requests outstanding at the reset get no response.

The block's reset is also the reset of its AXI4 subordinates and of the host
link's device side, as AMBA requires of both ends of an interface, so no
response or snoop from before a reset arrives after it and the host forgets the
device's ownership. The testbench resets its models with the block.

The assertion of ``rst_n`` reaches every handshake output without waiting for
a clock edge, because each output is driven by flops that ``rst_n`` clears
asynchronously. At every rising edge of ``clk`` at which ``rst_n`` is sampled
low, every valid and ready output of the block is low, as are ``irq`` and
``apb_pready``. After ``rst_n`` is released, the tag arrays are swept invalid
for 256 cycles. Number the rising edges of ``clk`` from 1, edge 1 being the
first at which ``rst_n`` is sampled high. The table gives each output from the
assertion of ``rst_n`` to the end of the sweep.

.. list-table:: Handshake outputs through reset
   :header-rows: 1
   :widths: 34 22 44

   * - Output
     - While ``rst_n`` is low
     - From release to the end of the sweep
   * - ``port_req_ready``
     - Low
     - Low. Every port's ready is first sampled high at the same edge, no
       later than edge 264.
   * - ``port_rsp_valid``
     - Low
     - Low
   * - ``host_req_valid``, ``host_wb_valid``, ``host_snp_rsp_valid``
     - Low
     - Low
   * - ``host_rsp_ready``, ``host_ack_ready``, ``host_snp_ready``
     - Low
     - Low. All three rise at the edge at which the request ports open.
   * - ``axi_ar_valid``, ``axi_aw_valid``, ``axi_w_valid``
     - Low
     - Low, except for a bias table access of a flip command written during
       the sweep
   * - ``axi_r_ready``, ``axi_b_ready``
     - Low
     - Sampled high from edge 4
   * - ``apb_pready``
     - Low
     - Sampled high from edge 4
   * - ``irq``
     - Low
     - Low until an enabled interrupt cause is set

A request whose valid is high at the edge at which ``port_req_ready`` is first
sampled high is accepted there. An APB transfer may start at edge 3 or later,
also during the sweep, so software can program the window before the ports
open.

After a reset the bias cache is empty and the first lookup of each table word
reads it from device memory. The bias table itself lies in device memory and
keeps its contents.
