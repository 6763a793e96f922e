==============
Implementation
==============

Nottoway-ACC is implemented with the stock OpenROAD flow on the ASAP7 PDK,
taken from ``$FLOW_HOME``. One flow configuration (``syn/config.mk``) and one
constraint file (``syn/constraint.sdc``) serve every design top. The make
variable ``NTW_TOP`` names the top, which is either a unit of ``rtl/core`` or a
build of ``rtl/builds``, and ``NTW_PARAMS`` can override its parameters. A flat
synthesis of the large build does not fit in the memory of the build machine,
so both full-size builds are synthesized unit by unit, and identical instances
of a unit share one netlist. Layout runs unit by unit as well, and units past
40,000 cells run at a reduced size.

Flow settings
=============

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Platform
     - asap7, RVT cells
   * - Front end
     - slang, with the package and the top file read explicitly and every
       other module loaded by name from ``rtl/core``, ``rtl/common`` and
       ``rtl``
   * - Defines
     - ``NTW_ASAP7_MACROS``, which maps the RAM wrappers to macros
   * - Synthesis
     - ``SYNTH_ARGS = -noabc -nofsm`` and an empty ``ADDER_MAP_FILE``, so adders
       use the flow's Kogge-Stone mapping. ``-noabc`` applies to Yosys's own
       synth script only, and the flow maps the flattened netlist with abc
       afterwards. FSM extraction is off because it ran for nine minutes on
       ``ntw_bank`` without finishing, and the state machines are encoded by
       hand.
   * - Corners
     - WC (0.63 V, 100 C) for synthesis and optimization, WC and BC (0.77 V,
       25 C) for timing
   * - Macros
     - ``fakeram7_*`` and ``fakeregfile_*`` in ``ADDITIONAL_LEFS`` and
       ``ADDITIONAL_LIBS``, a 2 um halo, no GDS
   * - Floorplan
     - 40% core utilization, 0.60 placement density
   * - Resources
     - two cores (``NTW_NUM_CORES``) and a cap on resident memory of 20 GB
       (``NTW_FLOW_MEMORY``, in KiB) for every flow step

The memory cap is a memory cgroup made by ``syn/mem_cap.sh`` around each flow
step, which prints the step's peak resident memory when it ends. A cap on
address space is not used, because the threaded detailed router reserves far
more address space than it touches and was stopped by such a cap long before
its resident memory reached it. Where no cgroup can be made, the step runs
without a cap and the script says so.

Constraints
===========

The clock ``clk`` has a period of 3.125 ns (320 MHz) at the WC corner. Every
other port has separate minimum and maximum delays, given as fractions of the
period.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum
     - Minimum
     - Reason
   * - Inputs, and ``rst_n`` of a unit
     - 30%
     - 0%
     - The driver is a flop of the neighbouring unit or block plus the top
       level wire.
   * - Outputs
     - 30%
     - 0%
     - The receiver needs its wire and setup time. An output must not change
       before the edge, which is what the receiving unit assumes of its
       inputs, so the hold budgets of a path between units add up.
   * - ``rst_n`` of a block (``ntw_large``, ``ntw_small``, ``ntw_top``,
       ``ntw_netlist_top``)
     - false path
     - false path
     - Assertion is asynchronous and release goes through the reset
       synchronizer.

Every input except the clock is driven by a ``BUFx4_ASAP7_75t_R``, and every
output drives 10 fF, which stands for four buffer inputs and about 40 um of
top-level wire.

A unit's ``rst_n`` is its own copy of the synchronized reset. The
synchronizer's last stage in ``ntw_top`` has one flop per unit instance, so
each unit's reset net starts at a flop and is constrained as any other input.
Inside the unit the net is buffered by placement, and the routed timing checks
the release at every asynchronous clear by recovery and removal, at both
corners. Before placement the reset net is not buffered, so synthesis times
data pins only and leaves out recovery and removal checks.

In layout the port delays start at the clock pin of the unit's earliest clock
tree sink instead of the ideal edge. The launching flop of a neighbouring unit
sits behind a clock tree of its own, and an input delay from the ideal edge
makes most input paths miss hold against the propagated clock of the capturing
flops. The pnr rule sets ``NTW_LAUNCH_LATENCY=1``. Once the clock tree is
built, ``syn/pnr_hold.tcl`` finds the sink with the least insertion delay,
names it in ``NTW_LAUNCH_PIN`` and reads the constraint file again, so that
the input and output delays take that pin as their reference at each corner.
Both ends of a path between units thereby take their own earliest sink as the
other unit's insertion delay. The skew between the clock trees of two units is
not known to either run, and no run times the paths between units with both
trees propagated. The fractions stay as given above. ``syn/pnr_hold.tcl`` also
lifts the resizer's limit on hold buffers, which a pin-bound unit on a large
die can need. Synthesis has ideal clocks and keeps the ideal edge.

A unit without flops (``ntw_map_compose``, ``ntw_map_apply``) is timed against
a virtual clock of the same period with zero port delays, so its slack is the
period less its own input to output delay.

RAM macros
==========

The RAM wrappers keep their behavioral model unless ``NTW_ASAP7_MACROS`` is
defined. With the define, an array over 4,096 bits is tiled over the
platform's macros, and smaller arrays stay behavioral and become flops. The
wrapper picks the macro with the smallest total footprint, halo included,
among the candidates below. The ports, parameters and read latency are the
same as the behavioral model, and read data holds after a write or an idle
cycle.

.. list-table::
   :header-rows: 1

   * - Array
     - Size (build)
     - Macro
     - Tiling
     - Macros
   * - Data sub-array, ``ntw_ram_1p``
     - 1,024 x 576, 72-bit granules (large)
     - ``fakeram7_256x32``
     - 4 deep, 3 wide per granule
     - 96
   * - Data sub-array, ``ntw_ram_1p``
     - 512 x 576 (small)
     - ``fakeram7_256x32``
     - 2 deep, 3 wide per granule
     - 48
   * - Tag array, ``ntw_ram_1r1w``
     - 256 x 672, 42-bit granules (large)
     - ``fakeregfile_128x64``
     - 2 deep, 11 wide
     - 22
   * - MSHR line buffer, ``ntw_ram_1r1w``
     - 24 x 512
     - ``fakeregfile_32x46``
     - 1 deep, 12 wide
     - 12

The ``fakeram7`` macros are one-port with no write mask, so each 72-bit
granule of the data array has its own column of macros, and a partial write
enables only the columns of the granules being written. The ``fakeregfile``
macros are one-read one-write with a bit write mask, so the per-way mask of
the tag array is widened to bits and ways share macros. The candidates are
``fakeram7_256x32``, ``fakeram7_2048x39`` and ``fakeram7_256x256`` for one port,
and ``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64`` for
one read and one write.

The data sub-arrays use the wrapper's registered inputs (``InputRegs``). Each
granule has its own copy of the address and write flops, which drives the 12
macros of that granule, and each macro select has a flop per row and granule,
so no flop drives more than 12 macros and each write-data flop drives 4. The
address and write copies carry the ``keep`` attribute, because synthesis
merges identical flops otherwise and would rebuild the net of 96 macros.

The macro simulation models in ``dv/syn`` are written for this project, because
the platform's Verilog models do not match the macros' Liberty pins. They
return the old contents when one address is read and written in the same
cycle, like the behavioral model. That behaviour is not described by the
macros' Liberty files and must be checked against the real memories. The
testbench ``dv/syn/tb_ram_macros.sv`` compares a tiled data sub-array, the
same sub-array with registered inputs, a tag array and an MSHR buffer with a
reference for 20,000 random cycles (``make syn-ram-check``), and it passes
with 0 errors.

Storage arrays
--------------

The arrays of more than 4,096 bits in the request ports, the router, the host
agent's tables and the bank's MSHR, replay, chain and eviction storage are
listed below with the place they are kept. An array is behind a RAM wrapper
when one read and one write per cycle serve it, or when it can be split into
parts that each see one read and one write. Small fields that many entries
compare or read in one cycle (valid bits, line addresses) stay in flops beside
the wrapped payload. The macro counts follow from the wrappers' tiling rule and
have not all been confirmed by a synthesis run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Size (build)
     - Accesses per cycle
     - Wrapper and macro
     - Macros
   * - ``ntw_bank_router``
     - Bank queue (``ntw_bank_queue``), two interleaved halves
     - 4 banks x 2 halves x 8 x 761 (small)
     - 1 write and 1 read per half
     - ``ntw_ram_1r1w``, ``fakeregfile_32x46``, 1 deep, 17 wide
     - 136
   * - ``ntw_mshr_replay``
     - Replay entry bodies
     - 32 x 761 per bank
     - 1 write, 1 read
     - ``ntw_ram_1r1w``, ``fakeregfile_32x46``, 1 deep, 17 wide
     - 17 per bank
   * - ``ntw_mshr_replay``
     - Read tags of the reply store, one row per MSHR
     - 24 x 400 (large), 24 x 200 (small) per bank
     - 1 write, 1 read
     - ``ntw_ram_1r1w``, ``fakeregfile_32x46``, 1 deep, 9 wide (large) or 5
       wide (small)
     - 9 (large) or 5 (small) per bank
   * - ``ntw_mshr``
     - Host and device memory line buffers
     - 2 x 24 x 512 per bank
     - 1 write, 1 read each
     - ``ntw_ram_1r1w``, ``fakeregfile_32x46``, 1 deep, 12 wide
     - 24 per bank
   * - ``ntw_host_agent``
     - Request table (operation and memory class per host id)
     - 2,048 x 3
     - 1 write, 1 read
     - ``ntw_ram_1r1w``, ``fakeregfile_128x64``, 16 deep, 1 wide
     - 16

A queue takes up to two entries per cycle and gives up one, so entry *n* is
kept in word *n*/2 of half *n* mod 2. The two entries of a push then always go
to different halves, and so do the head and the entry behind it. Each cycle
both halves read their candidate for the next cycle's head, so the read
address does not depend on the bank's pop, and the head is the output of the
half that holds it. The RAM returns the old word when one word is read and
written in the same cycle, so an entry pushed into the head or the slot behind
it is also caught in a bypass register of its half, one 761-bit register per
half. An entry pushed in one cycle is the head in the next. Each small-build queue keeps 1,522
bits of bypass in place of 12,176 bits of storage. The halves use 8 of the
macro's 32 rows, so the 136 macros (28,514 um\ :sup:`2` of footprint, halo
included) take more area than the 42,616 flops they replace would, at about
0.37 um\ :sup:`2` a flop. A queue whose
halves would be 4,096 bits or less keeps one register per entry and no bypass,
because the wrapper would build such halves from flops anyway.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Size (build)
     - Kept in
     - Reason
   * - ``ntw_bank_router``
     - Bank queue (``ntw_bank_queue``)
     - 16 banks x 8 x 761 (large)
     - Flops, one register per entry
     - Two writes per cycle need two halves, and a half of 4 x 761 bits is
       under the wrappers' 4,096-bit macro size. As ``fakeregfile_32x46`` it
       would take 17 macros with 4 of 32 rows in use.
   * - ``ntw_bank_router``
     - Grouping register (``group_req_q``)
     - 8 x 639 (large), 4 x 639 (small)
     - Flops
     - A pipeline register that every port writes in one cycle and every bank
       slot of the crossbar reads in the next (32 reads in the large build).
   * - ``ntw_mshr_chain``
     - Buffer prefixes (``entry_prefix_q``)
     - 32 x 134
     - Flops
     - A group's members are written together at S5 (up to 8 writes) and every
       port drains an entry each cycle (up to 8 reads).
   * - ``ntw_mshr_chain``
     - Map pool (``pool_map_q``)
     - 32 x 134
     - Flops
     - A fill pass reads the maps of all eight words of its line at S5, beside
       the carry-in read at S4.
   * - ``ntw_evict_wb``
     - Line data (``data_q``)
     - 12 x 512
     - Flops
     - Three reads in the cycle of use: the S1 match data, the device memory
       write channel and the host writeback channel, each by its own entry.

``ntw_req_port`` has no array over 4,096 bits (its input and skid registers
hold 644 bits each and its error FIFO 2 x 524). The host agent's other tables
(pending ids, acknowledgement slots, open snoops at 64 x 49 bits and their
lines) are under that size and are compared or read by every entry.


Make targets
============

.. list-table::
   :header-rows: 1

   * - Target
     - Work
   * - ``make synth``
     - Both full-size builds (``ntw_large``, ``ntw_small``) are synthesized
       unit by unit, the bank split at its instances, and every unit and part
       is timed at its ports at both corners. The whole block of each build in
       ``NTW_BLOCK_BUILDS`` is then timed from its glue and the units' timing
       models.
   * - ``make syn-unit-<build>@<run>``
     - One unit run of a build, such as ``syn-unit-ntw_large@ntw_bank`` (the
       flat bank) or ``syn-unit-ntw_large@ntw_devmem_port.ManagerId.1``.
   * - ``make syn-bank-<build>``
     - The bank of a build split at its instances: elaboration, the split,
       every part and the glue.
   * - ``make syn-part-<build>@<part>``
     - One part of a split bank, such as ``syn-part-ntw_large@ntw_mshr``, from
       the split of the last ``syn-bank-<build>``.
   * - ``make syn-part-time-<build>@<part>``
     - The timing step alone, on a part already synthesized.
   * - ``make syn-split-<build>``
     - The bank's elaboration and split alone, after which single parts can
       be run again.
   * - ``make syn-bank-glue-<build>``
     - The bank's glue timed with the parts already made.
   * - ``make syn-time-<build>@<run>``
     - The timing step and timing models alone, on a unit run already
       synthesized. ``NTW_WRITE_MODEL=0`` skips the models here and in
       ``syn-unit``.
   * - ``make syn-block-<build>``
     - The whole block of a build, from unit runs already made.
   * - ``make syn-check-<build>@<run>``, ``make syn-check-<build>``
     - The summary check alone, of a unit run or a whole block.
   * - ``make syn-part-check-<build>@<part>``, ``make syn-bank-check-<build>``
     - The summary check alone, of a bank part or a bank's glue.
   * - ``make synth-<top>``
     - One unit or build synthesized flat with its default parameters.
   * - ``make pnr``
     - The bank and the bias tracker are split, and every run of
       ``NTW_PNR_RUNS`` is taken through the flow to detailed routing and
       checked.
   * - ``make pnr-split-<split>``
     - The bank (``bank``) or the bias tracker (``tracker``) elaborated at
       ``CfgReduced`` and cut into its parts for layout.
   * - ``make pnr-<top>``
     - The same for one unit, at the size given by ``NTW_PNR_PARAMS_<top>``.
   * - ``make pnr-synth-<run>``
     - The flow's synthesis alone of a layout run, with its cell count.
   * - ``make syn-ram-check``
     - The tiled RAM wrappers are simulated against a reference.
   * - ``make pnr-check-<run>``
     - The layout checks alone, on a finished run.

Every synthesis starts from a clean result, because modules loaded from the
library folders are not dependencies of the flow's synthesis step. Each
target writes a summary (``ntw_synth.rpt`` or ``ntw_route.rpt``) to the flow's
report folder under ``build/syn``, with the worst 20 setup paths and the worst
ten hold paths of each corner in ``ntw_synth_paths.rpt``, and full reports of
the worst three setup paths and of each corner's worst hold path in
``ntw_synth_worst.rpt``. A unit's flop count leaves out its macros, which have
clock pins too.

The check of a summary prints the figures and the worst path. It fails in any
of these cases:

* The summary is missing, incomplete or has a line that does not parse.
* A slack at either corner is negative, or no path is timed.
* The path report is missing, has no setup path, has no hold section or no
  hold path at a corner, or has a line that does not parse.
* For ``pnr``, a net is unrouted, or the router's DRC report or the routing
  log is missing, has a line that does not parse or reports a violation.
* For a block or a bank's glue, a unit model, part netlist or summary is
  missing (the rule stops with ``missing:``), or an instance links as an empty
  black box.

Hierarchical synthesis
======================

A build is split into the units below. Each unit is synthesized flat by the
flow with the build's ``Cfg`` and timed at its ports with the port budgets of
the constraint file, so a path that crosses a unit boundary is timed in two
halves, each against its 30% budget. The bank number is a port of
``ntw_bank``, and the ``PortId`` parameter of ``ntw_req_port`` is not used by
its logic, so every bank and every request port of a build is one netlist.
Device memory manager 0 holds the bias path. Managers 1 to 3 differ from each
other only in a constant bank offset, so manager 1 is synthesized and stands
for the three.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances, ``ntw_large``
     - Instances, ``ntw_small``
   * - ``ntw_bank``
     - 16
     - 4
   * - ``ntw_req_port``
     - 8
     - 4
   * - ``ntw_devmem_port``, manager 0
     - 1
     - 1
   * - ``ntw_devmem_port``, manager 1
     - 3
     - 0
   * - ``ntw_bank_router``
     - 1
     - 1
   * - ``ntw_host_agent``
     - 1
     - 1
   * - ``ntw_bias_tracker``
     - 1
     - 1
   * - ``ntw_ctrl``
     - 1
     - 1

For the whole block, the glue of ``ntw_top`` (the response lane wiring and the
reset synchronizer) is synthesized with every unit as a black box. Its unit
instances are typed to the unit runs, with managers 2 and 3 taking the run of
manager 1. The flow writes the glue's parameter values in binary
(``.ManagerId(32'b0...01)``), so a manager is typed to the run of manager 1
whenever its ``ManagerId`` has a bit set. Each unit run writes a timing model
of its sized netlist, one Liberty library per corner (``write_timing_model``),
and the glue is timed in OpenSTA with every unit instance as its model. A path
that crosses units is then timed from the launching flop in one unit through
the glue to the capturing flop in the other, with each unit's own delays. The
block's cells, flops and macros are the sums over its unit instances and the
glue. No flat netlist of the block is built, because sixteen large banks at
about a million cells each do not fit in the build machine's memory.

Each model is written by an OpenSTA run of its own that loads the unit's
sized netlist with only its own corner's libraries, because with both corners
loaded ``write_timing_model -scene BC`` gives BC slews with delays close to
WC. The make rule starts the model runs one after the other once the timing
run has exited, to keep the peak memory to one netlist. OpenSTA links an
instance whose cell is in no library as an empty black box and only warns, so
a unit without its model would drop out of the block's paths. The timing of a
block or a bank's glue therefore stops when any instance links that way.

The bank split at its instances
-------------------------------

A flat run of the large bank needs up to 14 GB, so ``make synth`` synthesizes
the bank of each build in ``NTW_BANK_SPLIT_BUILDS`` (both, by default) part by
part with ``make syn-bank-<build>``. The flat run stays available as ``make
syn-unit-<build>@ntw_bank``.

Several of the bank's instances take type parameters (``op_t``, ``late_t``
and the FIFOs' ``T``) that are declared inside ``ntw_bank``, so a part cannot
be given its parameters at the top of a run of its own. The bank is therefore
elaborated once by the flow's front end with the build's ``Cfg``. The
elaborated netlist holds one module per instance, with every parameter
applied, and ``syn/split.tcl`` writes each instance of ``ntw_bank`` with the
modules below it as a design of its own. A part is named after its module, or
after its module and instance where the bank has two instances of the module
(``ntw_fifo_snoop_defer`` and ``ntw_fifo_snoop_rsp``). The split stops with an
error when the parts it finds differ from ``NTW_BANK_PARTS`` in
``syn/syn.mk``.

.. list-table::
   :header-rows: 1

   * - Part
     - Instance
   * - ``ntw_bank_issue``
     - ``u_issue``
   * - ``ntw_bank_lookup``
     - ``u_lookup``
   * - ``ntw_bank_walker``
     - ``u_walker``
   * - ``ntw_fifo_snoop_defer``
     - ``u_snoop_defer``
   * - ``ntw_mshr_chain``
     - ``u_chain``
   * - ``ntw_combine``
     - ``u_combine``
   * - ``ntw_bank_data``
     - ``u_data``
   * - ``ntw_atomic_alu``
     - ``u_alu``
   * - ``ntw_bank_reply``
     - ``u_reply``, with the response lane FIFOs
   * - ``ntw_fifo_snoop_rsp``
     - ``u_snoop_rsp``
   * - ``ntw_tag_pipe``
     - ``u_tag_pipe``
   * - ``ntw_data_array``
     - ``u_data_array``
   * - ``ntw_mshr``
     - ``u_mshr``, with the replay buffer
   * - ``ntw_evict_wb``
     - ``u_evict``

Each part is synthesized from its elaborated netlist by the flow's synthesis
step, sized, and timed at its ports like a unit. The glue of the bank is the
elaborated ``ntw_bank`` with every part as a black box, synthesized the same
way. It is then timed in OpenSTA with every part as its sized netlist, so the
paths that cross parts are timed whole, from the launching flop in one part
through the glue to the capturing flop in the next. The glue itself is not
sized, because the flow cannot build a database around parts that have no
abstract. The bank's cells, flops and macros are counted over the glue and the
parts' netlists.

A part's port budgets assume that each of its ports meets a flop of another
unit within 30% of the period. Inside the bank most of them meet another part,
so an input to output path of a part is often a middle piece of a path that
is timed whole in the glue. The part's timing step therefore also gives its
register setup slack at each corner (``register_setup_slack_WC`` and
``_BC``, every path that starts or ends at a flop or macro) and lists every
input to output path that fails, with its worst input, in
``ntw_synth_budget.rpt``. A part passes with a negative setup slack only when
its register setup slack at that corner is met and the list holds a path for
that corner. The check then prints ``budget only`` and the count and worst of
the listed paths. The glue run finds the worst path inside the bank through the
listed outputs of each part at each corner (``budget_slack_<part>_<corner>``,
with full reports in ``ntw_synth_budget_worst.rpt``). The split run fails when
any of these is negative, when a part's list is missing or has a line that
does not parse, or when a listed output is not a pin of the bank. Every other
miss of a part fails it.

Timing models are not written for the parts, because a model of a part with
up to 4,214 input bits takes longer than the part's synthesis. The bank's own
model, which the whole block needs, is written from the glue and the parts'
netlists only for a build in ``NTW_BLOCK_BUILDS``. ``NTW_WRITE_MODEL=0`` skips
the models of a unit or bank run where the block run is not wanted.

Timing at synthesis
-------------------

Abc maps each unit without knowing the loads outside its logic network, so a
net that ends at macro pins or flop inputs can be left on a minimum-size
driver. ``syn/timing.tcl`` therefore runs OpenROAD's ``repair_design`` before
timing, which sizes drivers for slew, capacitance and fanout as the floorplan
step would, with no placement and no wires. The summary gives the mapped
figure as ``unsized_worst_WC`` for reference, and the setup and hold slacks
after sizing, which are the ones checked. Sizing before placement only
resizes gates and adds no buffer tree, so a net with many loads stays slow
until placement.

A sized flop can reach a macro's data or address pin sooner than the macro's
hold time, so the timing step runs ``repair_timing -hold`` after sizing, as
the flow does after clock tree synthesis. In the large bank's MSHR part these
are all buffers on macro pins.

The write-back buffer of ``ntw_evict_wb`` (``data_q``, 12 x 512 bits) is a
bare array rather than a RAM wrapper. The flow would infer it as a memory over
its 4,096-bit limit, so the bank runs with ``SYNTH_MEMORY_MAX_BITS = 8192`` and
the array becomes flops.

Results
=======

Every figure below is after sizing, with ideal clocks and no wires, and a
unit's or part's ports carry the budgets of the constraint file. Each row is
the newest run of that unit or part and names the commit it was run on. The
parts of a split bank carry the instance parameters of that build's bank.

.. list-table:: Synthesis of the units and bank parts at 3.125 ns
   :header-rows: 1

   * - Unit or part
     - Build
     - Cells
     - Flops
     - Macros
     - WC setup (ps)
     - BC hold (ps)
     - Make target
     - Commit
   * - Bank from its parts
     - large
     - 1,062,014
     - 86,917
     - 458
     - 21.2
     - 1.4
     - ``make syn-bank-glue-ntw_large``
     - ac70bc1
   * - ``ntw_bank_issue``
     - large
     - 20,993
     - 4,000
     - 0
     - 441.7
     - 38.5
     - ``make syn-part-ntw_large@ntw_bank_issue``
     - f398d3e
   * - ``ntw_bank_lookup``
     - large
     - 13,447
     - 1,954
     - 0
     - 717.1
     - 38.5
     - ``make syn-part-ntw_large@ntw_bank_lookup``
     - f398d3e
   * - ``ntw_bank_walker``
     - large
     - 10,831
     - 370
     - 0
     - 21.1
     - 1.8
     - ``make syn-part-ntw_large@ntw_bank_walker``
     - c685d4f
   * - ``ntw_fifo_snoop_defer``
     - large
     - 1,102
     - 207
     - 0
     - 1,869.8
     - 43.3
     - ``make syn-part-ntw_large@ntw_fifo_snoop_defer``
     - f398d3e
   * - ``ntw_mshr_chain``
     - large
     - 335,447
     - 16,335
     - 0
     - 410.9
     - 30.8
     - ``make syn-part-ntw_large@ntw_mshr_chain``
     - f398d3e
   * - ``ntw_combine``
     - large
     - 97,809
     - 6,607
     - 0
     - 211.5
     - 38.5
     - ``make syn-part-ntw_large@ntw_combine``
     - f398d3e
   * - ``ntw_bank_data``
     - large
     - 39,663
     - 7,479
     - 0
     - 464.6
     - 30.8
     - ``make syn-part-ntw_large@ntw_bank_data``
     - f398d3e
   * - ``ntw_atomic_alu``
     - large
     - 20,886
     - 1,296
     - 0
     - 834.5
     - 38.5
     - ``make syn-part-ntw_large@ntw_atomic_alu``
     - f398d3e
   * - ``ntw_bank_reply``
     - large
     - 217,806
     - 15,324
     - 0
     - 935.1
     - 35.7
     - ``make syn-part-ntw_large@ntw_bank_reply``
     - ac70bc1
   * - ``ntw_fifo_snoop_rsp``
     - large
     - 4,545
     - 1,046
     - 0
     - 1,888.6
     - 50.9
     - ``make syn-part-ntw_large@ntw_fifo_snoop_rsp``
     - f398d3e
   * - ``ntw_tag_pipe``
     - large
     - 51,989
     - 5,104
     - 22
     - 364.9
     - 1.4
     - ``make syn-part-ntw_large@ntw_tag_pipe``
     - f398d3e
   * - ``ntw_data_array``
     - large
     - 76,430
     - 8,665
     - 384
     - 1,108.8
     - 7.5
     - ``make syn-part-ntw_large@ntw_data_array``
     - f398d3e
   * - ``ntw_mshr``
     - large
     - 105,823
     - 10,357
     - 60
     - 343.1
     - 0.3
     - ``make syn-part-ntw_large@ntw_mshr``
     - 2f6b989
   * - ``ntw_evict_wb``
     - large
     - 64,941
     - 6,970
     - 0
     - 553.7
     - 36.6
     - ``make syn-part-ntw_large@ntw_evict_wb``
     - f398d3e
   * - ``ntw_req_port``
     - large
     - 19,297
     - 1,856
     - 0
     - 805.6
     - 40.5
     - ``make syn-unit-ntw_large@ntw_req_port``
     - 17c06c8
   * - ``ntw_devmem_port``, manager 0
     - large
     - 9,680
     - 1,168
     - 0
     - 929.4
     - 37.3
     - ``make syn-unit-ntw_large@ntw_devmem_port``
     - 17c06c8
   * - ``ntw_devmem_port``, manager 1
     - large
     - 9,639
     - 1,164
     - 0
     - 933.9
     - 38.7
     - ``make syn-unit-ntw_large@ntw_devmem_port.ManagerId.1``
     - b283a57
   * - ``ntw_host_agent``
     - large
     - 106,467
     - 11,649
     - 16
     - 488.2
     - 35.9
     - ``make syn-unit-ntw_large@ntw_host_agent``, then
       ``make syn-time-ntw_large@ntw_host_agent``
     - b283a57
   * - ``ntw_bias_tracker``
     - large
     - 208,133
     - 15,023
     - 128
     - 282.3
     - 5.2
     - ``make syn-unit-ntw_large@ntw_bias_tracker``
     - 74e4b76
   * - ``ntw_ctrl``
     - large
     - 41,598
     - 5,161
     - 0
     - 625.6
     - 37.6
     - ``make syn-unit-ntw_large@ntw_ctrl``
     - 17c06c8
   * - ``ntw_bank_router``
     - large
     - not run
     -
     -
     -
     -
     - ``make syn-unit-ntw_large@ntw_bank_router``
     -
   * - Bank from its parts
     - small
     - 743,741
     - 71,929
     - 255
     - -197.1
     - 1.3
     - ``make syn-bank-ntw_small``
     - 041d980
   * - ``ntw_mshr``
     - small
     - 72,342
     - 7,926
     - 51
     - -142.3
     - not recorded
     - ``make syn-bank-ntw_small``
     - 041d980
   * - Other 13 parts
     - small
     - not recorded
     -
     -
     - met
     - met
     - ``make syn-bank-ntw_small``
     - 041d980
   * - ``ntw_req_port``
     - small
     - 9,559
     - 1,840
     - 0
     - 961.2
     - 39.4
     - ``make syn-unit-ntw_small@ntw_req_port``
     - 6c21801
   * - ``ntw_devmem_port``
     - small
     - 9,680
     - 1,168
     - 0
     - 929.4
     - 37.3
     - ``make syn-unit-ntw_small@ntw_devmem_port``
     - 6c21801
   * - ``ntw_host_agent``
     - small
     - 64,228
     - 10,245
     - 16
     - 620.6
     - 35.9
     - ``make syn-unit-ntw_small@ntw_host_agent``
     - 6c21801
   * - ``ntw_bias_tracker``
     - small
     - 120,034
     - 12,971
     - 32
     - 269.1
     - 5.2
     - ``make syn-unit-ntw_small@ntw_bias_tracker``
     - 74e4b76
   * - ``ntw_ctrl``
     - small
     - 20,340
     - 3,101
     - 0
     - 647.3
     - 37.0
     - ``make syn-unit-ntw_small@ntw_ctrl``
     - 6c21801
   * - ``ntw_bank_router``
     - small
     - 97,477
     - 8,266
     - 136
     - 511.7
     - 33.5
     - ``make syn-unit-ntw_small@ntw_bank_router``
     - 6c21801

The large bank from its parts meets 3.125 ns at both corners, with a hold
slack of +54.9 ps at WC and a setup slack of +911.9 ps at BC. Its worst setup
path runs from ``u_mshr/entry_q[319]`` to the bank's output
``bank_router_pop`` against the 30% output budget, and its worst hold path at
BC from the tag pipe's ``macro_row_q[35]`` to a tag macro's data pin. The
glue was timed on ac70bc1 with the parts ``ntw_bank_reply`` and ``ntw_mshr``
of ac70bc1 and the other twelve of f398d3e, whose RTL of those parts is the
same. The twelve parts of f398d3e were timed before the hold section of the
path report and the hold repair were added, and each met hold without the
repair. ``make syn-bank-ntw_large`` has not been run in one piece on this
source. The BC hold slack of 1.4 ps is the tag pipe's own, before any clock
tree. The parts ``ntw_mshr`` and ``ntw_bank_walker`` were run again on
2f6b989 and c685d4f (rows above), and the glue has not been timed with them.

The small bank from its parts fails 3.125 ns at WC. Its worst path runs from
the input ``host_bank_ack_entry[2]`` to ``u_mshr/entry_q[3204]``, with a BC
setup slack of +985.1 ps and a WC hold slack of +54.9 ps. Its part
``ntw_mshr`` fails on a register path from ``u_replay.store_line_s8_q`` to the
write mask pins of the reply store's ``fakeregfile_64x64`` macros, because one
flop drives the mask of every macro column of the store. The large build's
part meets the clock on the same path. The other thirteen parts of that run
met 3.125 ns, and their figures were not recorded.
The small parts ``ntw_mshr`` (89,711 cells, +339.0 ps WC setup, +1.3 ps BC
hold, 2f6b989) and ``ntw_bank_walker`` (9,447 cells, +94.5 ps, +2.1 ps,
c685d4f) meet 3.125 ns (``make syn-part-ntw_small@<part>``), and the glue was
not run with them.

The MSHR's read tag RAM and the walkers' acquisition slots came after ac70bc1
and 041d980. They are synthesized in the parts ``ntw_mshr`` and
``ntw_bank_walker`` of 2f6b989 and c685d4f, and no whole bank has been timed with them or
with the wider tag below 256 sets. Neither whole block has been timed (``make
syn-block-<build>``), and the large router has not been run on a recent
source. Both stand as the known issue ``synth_full``.

Layout unit by unit
===================

Layout takes one unit at a time through the stock flow to detailed routing,
with the configuration and constraint file of synthesis. ``make pnr`` first
cuts the two split units into their parts and then runs every design of
``NTW_PNR_RUNS`` in ``syn/syn.mk``. A run is named like a unit run of synthesis
(``make pnr-<build>@<unit>``) and takes the build's ``Cfg``, names a part of a
split unit (``make pnr-<split>@<part>``), or names a bare top (``make
pnr-ntw_combine``) with the unit's default parameters. ``NTW_PNR_PARAMS_<run>``
adds or overrides parameters, which is how a unit past 40,000 cells is laid
out at a reduced size of the same RTL. A reduced ``Cfg`` is a constant of
``syn/ntw_pnr_pkg.sv``, which the flow reads beside the RTL, and the run gives
only its name (``Cfg ntw_pnr_pkg::CfgReduced``), because the flow passes its
parameters through bash and an assignment pattern does not reach the
elaborator. ``make pnr-synth-<run>`` runs the flow's synthesis alone in the
run's variant and prints its cell count, so that a size can be chosen before a
layout is started. Each run keeps its results under a flow variant of its own
(``pnr_<build>_<unit>`` or ``pnr_<split>_<part>``), so it never cleans a
synthesis run of the same unit. ``NTW_PNR_RESUME=1`` keeps the steps a run has
already finished, for a change that touches only later steps. The flow runs
on every core of the machine (``NTW_NUM_CORES``).

The bank and the bias tracker stay past 40,000 cells at the reduced
configuration, so they are laid out part by part. ``make pnr-split-bank`` and
``make pnr-split-tracker`` elaborate the unit once at ``CfgReduced`` and cut it
at its instances with ``syn/split.tcl``, as the bank is cut for synthesis, so
each part keeps exactly the parameters its parent gives it. Each part is then
synthesized from its cut netlist and laid out alone. The bank's tag pipe,
combining unit and ALU are not laid out as bank parts, because they have runs
of their own at larger sizes. The glue of a split unit (the wiring and the
logic outside its instances) is not laid out, and neither is the top level of
a build.

.. list-table::
   :header-rows: 1

   * - Split (make target)
     - Top
     - Parts laid out
   * - ``pnr-split-bank``
     - ``ntw_bank``
     - ``ntw_bank_issue``, ``ntw_bank_lookup``, ``ntw_bank_walker``,
       ``ntw_fifo_snoop_defer``, ``ntw_mshr_chain``, ``ntw_bank_data``,
       ``ntw_bank_reply``, ``ntw_fifo_snoop_rsp``, ``ntw_data_array``,
       ``ntw_mshr``, ``ntw_evict_wb``
   * - ``pnr-split-tracker``
     - ``ntw_bias_tracker``
     - ``ntw_bias_lookup``, ``ntw_bias_table``, ``ntw_bias_snoop_reads``,
       ``ntw_bias_walker``

A run passes when every check below holds. The checks read the flow's reports
after the timing step of ``syn/timing.tcl`` has run on the routed database with
propagated clocks and extracted parasitics. A missing report or a line that
does not parse fails the run.

.. list-table::
   :header-rows: 1

   * - Check
     - Source
     - Pass
   * - Setup and hold slack at WC and BC
     - ``ntw_route.rpt``
     - every slack at least 0 ps
   * - Unrouted nets
     - ``ntw_route.rpt``
     - 0
   * - Worst setup paths, and worst hold paths per corner
     - ``ntw_route_paths.rpt``
     - present, every line parsed
   * - Router DRC violations
     - ``5_route_drc.rpt``
     - report present, every line a violation type, source or box line, and
       no violation
   * - Area and utilization
     - last ``Design area`` line of ``5_2_route.log``
     - log present, line present and parsed

The check alone runs as ``make pnr-check-<run>``.

Floorplan
---------

The request ports, the device memory port, two bank parts and two bias
tracker parts have far more pins than their cells would give edge at 40%
utilization. The placer puts
about ten pins on a micron of die edge on one horizontal and one vertical
layer at its default spacing. These runs place their pins on M4 and M6 and on
M5 and M7, which doubles that, and those that still lack edge take a lower
core utilization, chosen so that the pins fit with a tenth to spare
(``NTW_PNR_FLOW_ARGS_<run>``). A die wider than the pins need costs the
detailed router memory for the empty area. Every run repairs hold to a
40 ps margin after clock tree synthesis and after global routing
(``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), because detailed routing changes
the wires that the repair estimated: with no margin, the small tag pipe met
hold after the repair and missed it by 25.6 ps at WC once routed.

.. list-table::
   :header-rows: 1

   * - Run
     - Pins
     - Pin layers
     - Core utilization
   * - ``ntw_small@ntw_req_port``
     - 3,919
     - M4, M5
     - 10%
   * - ``ntw_large@ntw_devmem_port``
     - 6,983
     - M4 to M7
     - 8%
   * - ``ntw_large@ntw_req_port``
     - 10,231
     - M4 to M7
     - 8%
   * - ``bank@ntw_bank_lookup``
     - 5,615
     - M4 to M7
     - 30%
   * - ``bank@ntw_bank_data``
     - 6,961
     - M4 to M7
     - 40%
   * - ``tracker@ntw_bias_table``
     - 6,569
     - M4 to M7
     - 40%
   * - ``tracker@ntw_bias_snoop_reads``
     - 5,404
     - M4 to M7
     - 40%

Reduced sizes
-------------

The units past 40,000 cells in both builds take one reduced configuration.
The control block and the tag pipe are under 40,000 cells in the small build
and take that build's ``CfgSmall``.

.. list-table::
   :header-rows: 1

   * - Field
     - Reduced value
     - Large build
   * - Ports, banks, ways
     - 2, 2, 4
     - 8, 16, 16
   * - Sets
     - 256
     - 256
   * - MSHRs, replay entries, combining-buffer entries
     - 8, 8, 8
     - 24, 32, 32
   * - Write-back entries
     - 4
     - 12
   * - AXI4 managers, reads in flight
     - 1, 16
     - 4, 48
   * - Queue depth
     - 4 (2 for the router)
     - 8
   * - Bias entries, copies
     - 512, 1
     - 2,048, 4
   * - Word width
     - 64
     - 64

The parts of the bank and the bias tracker and the host agent run at
``CfgReduced``, and the router at ``CfgReducedQueue``, which is ``CfgReduced``
with 2 queue entries per bank, the least its queue supports. The ALU is laid
out at full width. The combining unit takes 4 inputs in place of 8
(``NTW_PNR_PARAMS_ntw_combine``), which keeps its prefix network and every map
kind, because at 8 inputs (94,829 cells) detailed routing outgrew 20 GB. The
line-wide paths stay 512 bits at every configuration, because ``DataWidth`` is
a package constant. The host agent and the bank's reply part depend only on
the number of banks and of ports, so the reduced configuration cannot make
them smaller. The cell counts below are from the flow's synthesis statistics
before driver sizing, with macros counted as cells (``make pnr-synth-<run>``).

.. list-table:: Cells at synthesis, on e105843 RTL unless a commit is given
   :header-rows: 1

   * - Run
     - Size
     - Cells
   * - ``ntw_atomic_alu``
     - full
     - 21,039
   * - ``ntw_combine``
     - 4 inputs
     - 41,223
   * - ``ntw_small@ntw_tag_pipe``
     - ``CfgSmall``
     - 26,504
   * - ``ntw_large@ntw_devmem_port``
     - ``CfgLarge``
     - 9,122
   * - ``ntw_host_agent``
     - ``CfgReduced``
     - 61,233 (00baa7d)
   * - ``ntw_bank_router``
     - ``CfgReducedQueue``
     - 29,689 (d9356c0)
   * - ``bank@ntw_bank_issue``
     - ``CfgReduced``
     - 20,555
   * - ``bank@ntw_bank_lookup``
     - ``CfgReduced``
     - 12,181
   * - ``bank@ntw_bank_walker``
     - ``CfgReduced``
     - 5,027
   * - ``bank@ntw_fifo_snoop_defer``
     - ``CfgReduced``
     - 1,102
   * - ``bank@ntw_mshr_chain``
     - ``CfgReduced``
     - 63,849
   * - ``bank@ntw_bank_data``
     - ``CfgReduced``
     - 31,857
   * - ``bank@ntw_bank_reply``
     - ``CfgReduced``
     - 78,340
   * - ``bank@ntw_fifo_snoop_rsp``
     - ``CfgReduced``
     - 4,545
   * - ``bank@ntw_data_array``
     - ``CfgReduced``
     - 58,718
   * - ``bank@ntw_mshr``
     - ``CfgReduced``
     - 63,653
   * - ``bank@ntw_evict_wb``
     - ``CfgReduced``
     - 19,394

The parts of the bias tracker have not been synthesized as layout runs, and
several bank parts have changed since these counts were taken
(``pnr_stale`` in ``dv/known_issues.txt``).

Results
-------

Slack is from the timing step on the routed database with propagated clocks
and extracted parasitics, with recovery and removal checks on. The cells of a
routed run include the buffers of placement and hold repair. Peak memory is
the resident peak of detailed routing.

.. list-table:: Layout at 3.125 ns
   :header-rows: 1

   * - Run (make target)
     - RTL
     - Cells
     - Area (um\ :sup:`2`)
     - Utilization
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Result
   * - ``make pnr-bank@ntw_fifo_snoop_defer``
     - e105843
     - 1,235
     - 170
     - 45%
     - 1,614.6 / 5.2
     - 1,915.1 / 2.7
     - passes, 1.4 GB
   * - ``make pnr-bank@ntw_fifo_snoop_rsp``
     - e105843
     - 5,428
     - 792
     - 44%
     - 1,533.6 / 23.0
     - 1,872.6 / 10.0
     - passes, 2.4 GB
   * - ``make pnr-bank@ntw_bank_data``
     - e105843
     - 40,371
     - 5,293
     - 47%
     - 321.1 / 11.2
     - 802.8 / 3.0
     - passes, 13.8 GB, 60 minutes of detailed routing on six threads
   * - ``make pnr-bank@ntw_bank_walker``
     - e105843, changed since
     - 5,806
     - 733
     - 45%
     - 193.8 / 5.7
     - 745.7 / 1.7
     - passed, 2.5 GB, not run again on the present RTL
   * - ``make pnr-bank@ntw_evict_wb``
     - e105843, changed since
     - 20,644
     - 2,558
     - 43%
     - 489.8 / 8.6
     - 890.2 / 4.5
     - passed, 6.5 GB, not run again on the present RTL
   * - ``make pnr-ntw_small@ntw_ctrl``
     - e105843
     - 22,106
     - 3,109
     - 43%
     - 432.8 / 12.0
     - 855.6 / 4.4
     - passes, 8.4 GB, on the former two threads; unchanged since
   * - ``make pnr-ntw_small@ntw_req_port``
     - 97c7d4a
     - 15,631
     - 1,944
     - 14%
     - 932.0 / 40.2
     - 1,095.1 / 17.3
     - passes, 9.6 GB; unchanged since

The runs above other than the last two were made with the flow settings of
1444081. Every other run has no routed result, as ``pnr_not_run`` in
``dv/known_issues.txt`` gives, with the point each reached.

Gate-level test
===============

``make netlist`` (outside CI) tests a synthesized netlist of ``ntw_top`` at
``CfgNetlist``, which is ``CfgFormal``: two ports, one bank, two ways, four
sets, two MSHRs and one AXI4 manager. The flow cannot pass a struct literal as
a parameter, so a wrapper (``ntw_netlist_top``) holds the configuration and is
synthesized by the flow's synthesis step (``make netlist-synth``) with the RAM
macros of the flow configuration. At four sets the data array and the tag
array are too small for a macro and are built from flops, so the only macros
left are the 16 ``fakeregfile_128x64`` of the host agent's wait table.

The read and write test runs in two steps, because Verilator needs more than
10 GB to translate a flattened netlist of this size. The bench runs on the RTL
in Verilator against the reference model and writes, at every falling clock
edge, the design's inputs, its outputs and a mask of the outputs that are
defined in that cycle, together with the reference model's response to every
request. Icarus then applies the recorded inputs to the netlist, starting
from X, and compares the outputs at every falling edge. A data output is
defined only while its valid is high, and no output is defined while reset is
asserted.

Icarus runs out of memory on this netlist with the platform's cell models, so
``make netlist-cells`` writes a model of every cell the netlist uses from the
cell's Liberty function, checks each against the platform's model, and writes
a copy of the netlist in which every cell is replaced in place by its
function. The flops of one clock, reset and set share one register vector and
one process, because Icarus does not finish elaborating a copy with one
process per flop. ``make netlist-reset`` and ``make netlist-test`` compile
that copy, and ``NETLIST_CELL_MODELS=platform`` selects the platform's models
and the mapped netlist instead.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Pass
   * - ``make netlist-cells``
     - Icarus, every model written from the Liberty functions against the
       platform's RVT model of the same cell.
     - no output differs, exhaustive for combinational cells
   * - ``make netlist-reset``
     - Icarus, the netlist with its cells in place, the macro models of
       ``dv/syn``, everything starting from X. Valid and select inputs are
       held low, ready inputs high, and every data input is left open.
     - every valid, ready, PSLVERR and interrupt output known in the first
       cycle after reset is released and in every cycle until the ports open
   * - ``make netlist-rtl``
     - Verilator, the RTL. Reads and writes of random lines in the host,
       host-bias and device-bias classes, three lines to a set so that victims
       are written back, then every written line read back
       (``NETLIST_REQUESTS`` per class, 24 by default). The memory and host
       models and the reference model are those of the top-level testbench.
     - every response equal to the reference model, at least 100 checks
   * - ``make netlist-test``
     - The run of ``make netlist-rtl`` with vectors, then the replay in Icarus
       on the netlist as for ``make netlist-reset``.
     - every defined output equal to the RTL run's in every cycle, and every
       response equal to the reference model's, in order per port
   * - ``make netlist-rtl-alias``
     - As ``make netlist-rtl``, with the three lines of a set index 4 sets
       apart instead of 256.
     - as ``make netlist-rtl``
   * - ``make netlist-verilator``
     - Verilator, the netlist with the Liberty cells read into Yosys and
       flattened, the same bench.
     - as ``make netlist-rtl``

A line's tag holds every line address bit above the build's set index, so at
four sets it is 40 bits wide. ``make netlist-rtl-alias`` places the three
lines of a set index 4 sets apart instead of 256, so that they differ only in
set index bits above the set count. ``NETLIST_SETS`` sets the set count of the
RTL bench (4 by default), while the netlist, its vectors and its replay stay
at four sets.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Result
   * - ``make netlist-rtl`` and ``make netlist-rtl-alias`` with
       ``NETLIST_SETS`` of 1, 2, 4 and 8
     - 7a4af5a
     - pass, seeds 1 to 100 of each at each set count (1,117 checks for
       seed 1 at four sets)
   * - ``make netlist-synth``
     - 4b5d754
     - 554,358 cells, of which 86,863 flops (11,291 with asynchronous reset),
       and 16 macros
   * - ``make netlist-cells``
     - netlist of 4b5d754
     - passes, 4,762 checks
   * - ``make netlist-reset``
     - netlist of 4b5d754
     - passes, the ports open 7 cycles after release and no control output
       is unknown in any of them
   * - ``make netlist-test``
     - netlist of 4b5d754
     - passes with 24 requests per class (seed 1), 12,411 of 12,411 cycles
       equal to the RTL run and 109 of 109 responses equal to the reference
       model's

``make netlist-verilator`` has not been run on the netlist of 4b5d754, and a
routed netlist has not been simulated.
