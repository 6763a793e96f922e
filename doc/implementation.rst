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
   * - Inputs
     - 30%
     - 5%
     - The driver is a flop of the neighbouring unit or block plus the top
       level wire. The earliest arrival is that flop with no logic.
   * - Outputs
     - 30%
     - 0%
     - The receiver needs its wire and setup time. Its hold is covered by its
       own clock tree.
   * - ``rst_n``
     - false path
     - false path
     - Assertion is asynchronous and release goes through a reset
       synchronizer. Recovery and removal are timed after placement.

In layout the input delays start at the clock pin of the unit's earliest
clock tree sink instead of the ideal edge. The launching flop of a neighbouring
unit sits behind a clock tree of its own, and an input delay from the ideal
edge made most input paths miss hold against the propagated clock of the
capturing flops. The pnr rule sets ``NTW_LAUNCH_LATENCY=1``. Once the clock
tree is built, ``syn/pnr_hold.tcl`` finds the sink with the least insertion
delay, names it in ``NTW_LAUNCH_PIN`` and reads the constraint file again, so
that both input delays take that pin as their reference at each corner. The
fractions stay as given above. Synthesis has ideal clocks and keeps the ideal
edge.

A unit without flops (``ntw_map_compose``, ``ntw_map_apply``) is timed against
a virtual clock of the same period with zero port delays, so its slack is the
period less its own input to output delay. Before placement the reset net is
not buffered, so the synthesis report times data pins only and leaves out
recovery and removal checks.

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
reference for 20,000 random cycles (``make syn-ram-check``). It passed with 0
errors.

Storage arrays
--------------

The arrays of more than 4,096 bits in the request ports, the router, the host
agent's tables and the bank's MSHR, replay, chain and eviction storage are
listed below with the place they are kept. An array is behind a RAM wrapper
when one read and one write per cycle serve it, or when it can be split into
parts that each see one read and one write. Small fields that many entries
compare or read in one cycle (valid bits, line addresses) stay in flops beside
the wrapped payload. The macro counts follow from the wrappers' tiling rule and
have not been confirmed by a synthesis run.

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
half. The queue's timing at its ports is unchanged, and an entry pushed in one
cycle is the head in the next, as before. Each small-build queue keeps 1,522
bits of bypass in place of 12,176 bits of storage. The halves use 8 of the
macro's 32 rows, so the 136 macros (28,514 um\ :sup:`2` of footprint, halo
included) are estimated to be larger than the 42,616 flops they replace, at
about 0.37 um\ :sup:`2` a flop as in the large router's run (``make
syn-unit-ntw_large@ntw_bank_router``). A queue whose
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
     - Every design of ``NTW_PNR_UNITS`` is taken through the flow to
       detailed routing and checked.
   * - ``make pnr-<top>``
     - The same for one unit, at the size given by ``NTW_PNR_PARAMS_<top>``.
   * - ``make pnr-synth-<run>``
     - The flow's synthesis alone of a layout run, with its cell count.
   * - ``make syn-ram-check``
     - The tiled RAM wrappers are simulated against a reference.

Every synthesis starts from a clean result, because modules loaded from the
library folders are not dependencies of the flow's synthesis step. Each
target writes a summary (``ntw_synth.rpt`` or ``ntw_route.rpt``) to the flow's
report folder under ``build/syn``, with the worst 20 setup paths in
``ntw_synth_paths.rpt`` and full reports of the worst three in
``ntw_synth_worst.rpt``. The path report then has a hold section with the
worst ten hold paths of each corner, and the worst report ends with the full
report of each corner's worst hold path, so a hold failure is named by its
path. The target fails when the summary is missing, incomplete or has an
unparsed line, when a slack at either corner is negative
or no path is timed, when the path report is missing, has no setup path, has
no hold section or no hold path at a corner, or has a line that
does not parse, and for ``pnr`` when a net is unrouted, or when the router's
DRC report or the routing log is missing, has a line that does not parse or
reports a violation. The check prints the figures and the
worst path. A unit's flop count leaves out its macros, which have clock pins
too. Layout runs ``ntw_combine`` at
``Width 16`` and ``ntw_atomic_alu`` at full size. Every flow step runs under a
virtual memory limit of 14 GB (``NTW_FLOW_MEMORY``, in KiB) on two cores
(``NTW_NUM_CORES``).

The check was shown to fail with ``make syn-check-ntw_small@ntw_req_port`` on
copies of that run's reports, each with one fault: a missing summary, a
summary without its ``complete`` line, a line with a third field, a negative
setup slack, a missing figure, a slack of ``1e+30``, a missing path report, a
path report with its header only and a path line whose level count is a word.
It failed on each and passed on the unchanged copy. The hold section was
checked the same way on a hand-made set of reports, which failed without the
hold section, without a hold path at BC, with a hold line whose level count is
a word, with a hold line of four fields, with a corner other than WC and BC,
with a second hold section and without setup paths, and passed unchanged. A
hold slack written as ``INF`` had failed the same way on an earlier hand-made summary. The rule of
``make syn-bank-glue-<build>`` stopped with ``missing:`` when a part's results
were absent, in the first run of the split, and ``make syn-block-<build>``
stops the same way at the first unit model or summary that is absent. The
black box check stopped an OpenSTA run of a two-instance netlist whose one
cell is in no library, and passed the same run with that cell in a library.
The manager typing gave ``ntw_devmem_port`` to all four managers of the large
glue with the decimal pattern it had before, and gives
``ntw_devmem_port_ManagerId_1`` to managers 1 to 3 now.
The model step of ``make syn-bank-glue-ntw_large`` stopped with ``missing:``
at the WC model script when the flow's variable file still held
``NTW_WRITE_MODEL=0`` from an earlier run, which led to the file being removed
before each run.

The part rule was tried with ``make syn-part-check-ntw_large@ntw_bank_walker``
on copies of the walker's reports from ``make
syn-part-time-ntw_large@ntw_bank_walker``. With the WC setup slack set to
-74.6 ps and two WC lines in its budget list, the check printed ``budget
only`` and the worst listed path and passed. It failed with the register setup
slack also negative, with no WC line in the list, with a list line of three
fields, with the list missing and with a register figure missing, and it
passed on the unchanged copy.
The glue's side was tried with ``make syn-bank-check-ntw_large`` on copies of
the large bank's summary from 6c21801. It passed with WC and BC budget
figures of the walker added at 439.7 ps and 1,021.0 ps, and failed with the WC
figure at -12.0 ps, with a budget figure that names no part and with the
bank's own WC setup slack at -20.0 ps. It passed on the unchanged copy. The
OpenSTA side, which finds the listed outputs in the bank, has run only with
empty lists, because no part of the large bank missed its budgets on
6c21801.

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
manager 1. Each unit run writes a timing model of its sized netlist, one
Liberty library per corner (``write_timing_model``), and the glue is timed in
OpenSTA with every unit instance as its model. A path that crosses units is
then timed from the launching flop in one unit through the glue to the
capturing flop in the other, with each unit's own delays. Each model is
written by an OpenSTA run that loads the unit's sized netlist with only its own
corner's libraries, because with both corners loaded ``write_timing_model
-scene BC`` gave BC slews with delays close to WC (415 ps in place of 197 ps
for a flop to port arc of ``ntw_bank_queue``). With the models written this
way, the one-unit trial gave the unit's own BC setup slack (1,990.7 ps) at the
block. No flat netlist of
the block is built, because sixteen large banks at about a million cells each
do not fit in the build machine's memory. The block's cells, flops and macros
are the sums over its unit instances and the glue.

The flow writes the glue's parameter values in binary
(``.ManagerId(32'b0...01)``), so a manager is typed to the run of manager 1
whenever its ``ManagerId`` has a bit set. OpenSTA links an instance whose cell
is in no library as an empty black box and only warns, so a unit without its
model would drop out of the block's paths. The timing of a block or a bank's
glue therefore stops when any instance links that way.

The bank split at its instances
-------------------------------

A flat run of the large bank needs up to 14 GB, so ``make synth`` synthesizes
the bank of each build in ``NTW_BANK_SPLIT_BUILDS`` (both, by default) part by
part with ``make syn-bank-<build>``. The flat run stays as
``make syn-unit-<build>@ntw_bank`` for comparison.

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
miss of a part fails it as before. The list and the register figure lengthen
a part's timing step, most for ``ntw_bank_reply``, whose step took 11 minutes
with them on a machine at a load of about 30.

Timing models are not written for the parts. With ``write_timing_model``, the
model of ``ntw_bank_issue`` (20,269 cells, 1,181 input bits) took 2.5 minutes
for one corner, and the parts have up to 4,214 input bits, so models would
take longer than the parts' synthesis. The bank's own model, which the whole
block needs, is written from the glue and the parts' netlists only for a build
in ``NTW_BLOCK_BUILDS``.

Every timing model, of a unit or of a bank, is written by OpenSTA runs of
their own, one per corner, which the make rule starts one after the other once
the timing run has exited. The timing run only writes their scripts. Each run
loads the whole netlist, and the large bank's timing run took 4.7 GB. When the
two model runs of the large bank were started beside it, they passed 3.2 GB
each within two minutes while still loading, the build machine was down to
0.7 GB free, and they were stopped.

Timing at synthesis
-------------------

Abc maps each unit without knowing the loads outside its logic network, so a
net that ends at macro pins or flop inputs is left on a minimum-size driver.
In the first run of the large bank a data array address net reached 96 macros
from one ``AO21x1`` gate, which alone took 3.1 ns. ``syn/timing.tcl``
therefore runs OpenROAD's ``repair_design`` before timing, which sizes drivers
for slew, capacitance and fanout as the floorplan step would, with no
placement and no wires. The summary gives the mapped figure as
``unsized_worst_WC`` for reference, and the setup and hold slacks after
sizing, which are the ones checked.

A sized flop can reach a macro's data or address pin sooner than the macro's
hold time. In the large bank's MSHR part (``make syn-part-ntw_large@ntw_mshr``)
a ``DFFHQx4`` of the replay store drove a ``fakeregfile_64x64`` data pin with
48.0 ps against a hold time of 50.0 ps, -2.0 ps at BC with ideal clocks. The
timing step therefore runs ``repair_timing -hold`` after sizing, as the flow
does after clock tree synthesis. It added 688 hold buffers to that part, all on
macro pins, which then met hold by 28.1 ps at BC with its setup slack unchanged
(+462.3 ps at WC).

The write-back buffer of ``ntw_evict_wb`` (``data_q``, 12 x 512 bits) is a
bare array rather than a RAM wrapper. The flow infers it as a memory over its
4,096-bit limit, so the bank runs with ``SYNTH_MEMORY_MAX_BITS = 8192`` and the
array becomes flops.

Results
=======

The large bank on ac70bc1
-------------------------

The large bank from its parts meets 3.125 ns at both corners on the RTL of
ac70bc1, with 1,062,014 cells, 86,917 flops and 458 macros. Its setup slack is
+21.2 ps at WC and +911.9 ps at BC, and its hold slack +54.9 ps at WC and
+1.4 ps at BC. The worst setup path runs from ``u_mshr/entry_q[319]`` to the
bank's output ``bank_router_pop``, and the worst hold path at BC from the tag
pipe's ``macro_row_q[35]`` to a tag macro's data pin. The glue was timed by
``make syn-bank-glue-ntw_large`` on ac70bc1. The parts ``ntw_bank_reply`` and
``ntw_mshr`` were run by ``make syn-part-ntw_large@<part>`` on ac70bc1, and the
other twelve on f398d3e, whose RTL of those parts is the same. The parts of
f398d3e were timed before the hold section of the path report and the hold
repair were added, and each met hold without it. ``make syn-bank-ntw_large``
was not run in one piece, because its parts were run two at a time by hand.
On f398d3e the same bank failed by 190.4 ps at WC (``u_mshr/entry_q[319]`` to
``u_reply/line_count_q[4]``) and by 2.0 ps of hold at BC in ``ntw_mshr``.
The reply storage's count without the claim made at S0 and the hold repair of
the timing step removed both. The MSHR's read tag RAM, the walker's
acquisition slots and the wider tag below 256 sets came after ac70bc1 and
have not been synthesized.

.. list-table::
   :header-rows: 1

   * - Part (``syn-part-ntw_large@<part>``)
     - Cells
     - Flops
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
   * - ``ntw_bank_issue``
     - 20,993
     - 4,000
     - 0
     - 441.7 / 80.3
     - 853.8 / 38.5
   * - ``ntw_bank_lookup``
     - 13,447
     - 1,954
     - 0
     - 717.1 / 80.3
     - 988.7 / 38.5
   * - ``ntw_bank_walker``
     - 10,023
     - 214
     - 0
     - 72.4 / 69.6
     - 685.5 / 33.5
   * - ``ntw_fifo_snoop_defer``
     - 1,102
     - 207
     - 0
     - 1,869.8 / 93.9
     - 2,037.4 / 43.3
   * - ``ntw_mshr_chain``
     - 335,447
     - 16,335
     - 0
     - 410.9 / 67.2
     - 1,083.9 / 30.8
   * - ``ntw_combine``
     - 97,809
     - 6,607
     - 0
     - 211.5 / 80.3
     - 748.6 / 38.5
   * - ``ntw_bank_data``
     - 39,663
     - 7,479
     - 0
     - 464.6 / 67.2
     - 871.2 / 30.8
   * - ``ntw_atomic_alu``
     - 20,886
     - 1,296
     - 0
     - 834.5 / 80.3
     - 1,534.9 / 38.5
   * - ``ntw_bank_reply``
     - 217,806
     - 15,324
     - 0
     - 935.1 / 76.6
     - 1,095.3 / 35.7
   * - ``ntw_fifo_snoop_rsp``
     - 4,545
     - 1,046
     - 0
     - 1,888.6 / 104.0
     - 2,047.0 / 50.9
   * - ``ntw_tag_pipe``
     - 51,989
     - 5,104
     - 22
     - 364.9 / 54.9
     - 827.7 / 1.4
   * - ``ntw_data_array``
     - 76,430
     - 8,665
     - 384
     - 1,108.8 / 67.6
     - 1,561.8 / 7.5
   * - ``ntw_mshr``
     - 104,744
     - 11,027
     - 52
     - 462.3 / 79.1
     - 870.3 / 28.1
   * - ``ntw_evict_wb``
     - 64,941
     - 6,970
     - 0
     - 553.7 / 78.6
     - 916.7 / 36.6

The small bank on 041d980
-------------------------

``make syn-bank-ntw_small`` on 041d980 (the reply storage's count and the hold
repair of ac70bc1, before the MSHR's read tag RAM, the acquisition slots and the
wider tag) fails 3.125 ns at WC. The bank from its parts has 743,741 cells,
71,929 flops and 255 macros, with setup slacks of -197.1 ps at WC and
+985.1 ps at BC and hold slacks of +54.9 ps at WC and +1.3 ps at BC. Its worst
path runs from the input ``host_bank_ack_entry[2]`` to
``u_mshr/entry_q[3204]``. Thirteen of the fourteen parts meet the clock. The
part ``ntw_mshr`` (72,342 cells, 7,926 flops, 51 macros) fails by 142.3 ps at
WC on a register path, from ``u_replay.store_line_s8_q`` to the write mask
pins of the reply store's ``fakeregfile_64x64`` macros (-806.9 ps as mapped),
because one flop drives the mask of every macro column of the store. The large
build's part meets the clock on the same path.

The large bank on 5354bef
-------------------------

``make syn-bank-ntw_large NTW_FLOW_MEMORY=11000000 NTW_NUM_CORES=2`` was
started on the RTL of 5354bef with the default ``NTW_BLOCK_BUILDS``, so its
glue run also writes the bank's timing models. The machine was shared with
simulation, formal and layout runs at a load of 10 to 27 on eight cores, and
the synthesis of ``ntw_mshr_chain``, about 20 minutes on 6c21801, took 70
minutes. The run had not finished when these figures were taken. The parts
below had finished, and the other parts and the glue had not, so the bank has
no figure on this source and its timing models have not been written. Every
finished part meets 3.125 ns at both corners, with its register setup slack
and its port budgets met.

.. list-table::
   :header-rows: 1

   * - Part (``syn-part-ntw_large@<part>``)
     - Cells
     - Flops
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Worst setup path (WC)
   * - ``ntw_bank_issue``
     - 21,096
     - 3,999
     - 0
     - 372.8 / 80.3
     - 838.8 / 38.5
     - ``mshr_issue_snoop_valid`` to ``bank_router_pop``
   * - ``ntw_bank_lookup``
     - 13,355
     - 1,953
     - 0
     - 752.8 / 80.3
     - 1,009.2 / 38.5
     - ``op_s1_q[852]`` to ``pipe_chain_candidate_s1``
   * - ``ntw_bank_walker``
     - 10,056
     - 214
     - 0
     - 126.2 / 69.6
     - 710.1 / 33.5
     - ``way_tag_s2[97]`` to ``walk_line_s2[1]``
   * - ``ntw_fifo_snoop_defer``
     - 1,102
     - 207
     - 0
     - 1,869.8 / 93.9
     - 2,037.4 / 43.3
     - ``head_q[0]`` to ``pop_data[10]``
   * - ``ntw_mshr_chain``
     - 344,359
     - 16,375
     - 0
     - 473.0 / 67.2
     - 1,070.7 / 30.8
     - ``drain_q[661]`` to ``chain_reply_rsp[1635]``
   * - ``ntw_combine``
     - 97,809
     - 6,607
     - 0
     - 211.5 / 80.3
     - 748.6 / 38.5
     - ``s1_op[3]`` to ``s1_lead_family[1]``
   * - ``ntw_bank_data``
     - 39,663
     - 7,479
     - 0
     - 464.6 / 67.2
     - 871.2 / 30.8
     - ``chain_data_write_mask_s6[5]`` to ``alu_word_s5[18]``
   * - ``ntw_atomic_alu``
     - 20,886
     - 1,296
     - 0
     - 834.5 / 80.3
     - 1,534.9 / 38.5
     - ``s5_word_key[3]`` to ``s6_result[14]``

Since 6c21801 the chain reads its word map table at S2, the map units share
one lane adder and one clamp, and the issue, lookup, reply, MSHR, eviction
buffer and data array have changed. The chain has 6,056 cells fewer and its
WC setup slack rose from 328.1 ps to 473.0 ps. ``bank_router_pop`` meets its
output budget in the issue part by 372.8 ps (349.1 ps on 6c21801), from
``mshr_issue_snoop_valid``. ``ntw_combine`` gained 1,291 cells and keeps the
same worst path at 211.5 ps (188.6 ps). The walker and the data part give the
figures of 6c21801, because their RTL is unchanged.

The large bank on 6c21801
-------------------------

The large bank was split and timed from its parts on the RTL of 6c21801 with
``make syn-bank-ntw_large NTW_FLOW_MEMORY=10000000 NTW_NUM_CORES=2
NTW_BLOCK_BUILDS=``, so the bank's timing models were not written. The run
took 62 minutes on a machine shared with other flow and simulation runs,
about 20 of them in ``ntw_mshr_chain``. Slack is after sizing, with ideal
clocks and no wires, and a part's ports carry the budgets of the constraint
file. The run meets 3.125 ns at both corners and every part meets its own.

.. list-table::
   :header-rows: 1

   * - Part (``syn-part-ntw_large@<part>``)
     - Cells
     - Flops
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Worst setup path (WC)
   * - ``ntw_bank_issue``
     - 20,905
     - 3,991
     - 0
     - 349.1 / 80.3
     - 823.9 / 38.5
     - ``mshr_issue_snoop_valid`` to ``bank_router_pop``
   * - ``ntw_bank_lookup``
     - 13,239
     - 1,945
     - 0
     - 744.6 / 80.3
     - 1,007.3 / 38.5
     - ``victim_tag_s2[0]`` to ``victim_class_s2[0]``
   * - ``ntw_bank_walker``
     - 10,056
     - 214
     - 0
     - 126.2 / 69.6
     - 710.1 / 33.5
     - ``way_tag_s2[97]`` to ``walk_line_s2[1]``
   * - ``ntw_fifo_snoop_defer``
     - 1,102
     - 207
     - 0
     - 1,869.8 / 93.9
     - 2,037.4 / 43.3
     - ``head_q[0]`` to ``pop_data[10]``
   * - ``ntw_mshr_chain``
     - 350,415
     - 16,381
     - 0
     - 328.1 / 67.2
     - 1,070.8 / 30.8
     - ``drain_q[1541]`` to ``chain_reply_rsp[3730]``
   * - ``ntw_combine``
     - 96,518
     - 6,607
     - 0
     - 188.6 / 80.3
     - 733.6 / 38.5
     - ``s1_op[0]`` to ``s1_lead_family[1]``
   * - ``ntw_bank_data``
     - 39,663
     - 7,479
     - 0
     - 464.6 / 67.2
     - 871.2 / 30.8
     - ``chain_data_write_mask_s6[5]`` to ``alu_word_s5[18]``
   * - ``ntw_atomic_alu``
     - 21,459
     - 1,296
     - 0
     - 763.2 / 80.3
     - 1,520.9 / 38.5
     - ``s5_word_key[13]`` to ``g_fadd.u_fp32_add.smaller_1_q[0]``
   * - ``ntw_bank_reply``
     - 233,318
     - 42,048
     - 0
     - 996.0 / 99.2
     - 1,125.8 / 45.8
     - ``pipe_reply_valid_s7[0]`` to ``reply_chain_ready[0]``
   * - ``ntw_fifo_snoop_rsp``
     - 4,545
     - 1,046
     - 0
     - 1,888.6 / 104.0
     - 2,047.0 / 50.9
     - ``head_q`` to ``pop_data[411]``
   * - ``ntw_tag_pipe``
     - 50,303
     - 5,104
     - 22
     - 313.0 / 54.9
     - 798.7 / 1.4
     - ``s2_pending_ways[5]`` to ``s2_victim_state[1]``
   * - ``ntw_data_array``
     - 78,353
     - 8,665
     - 384
     - 1,081.3 / 67.6
     - 1,558.0 / 7.5
     - ``g_sub[1].u_ram.g_macro.read_row_q[1]`` to ``s4_rd_data[261]``
   * - ``ntw_mshr``
     - 68,600
     - 6,582
     - 41
     - 723.1 / 78.4
     - 1,004.2 / 36.5
     - ``pipe_mshr_line_s1[34]`` to ``mshr_pipe_match_index_s1[1]``
   * - ``ntw_evict_wb``
     - 66,003
     - 6,970
     - 0
     - 538.0 / 79.5
     - 916.2 / 37.3
     - ``bank_evict_match_line_s1[33]`` to ``evict_bank_match_data_s1[143]``
   * - Bank from its parts (``syn-bank-glue-ntw_large``)
     - 1,055,165
     - 108,583
     - 447
     - 103.0 / 54.9
     - 864.5 / 1.4
     - ``mem_bank_wr_rsp[4]`` to ``u_chain/chain_decide_join_ok_s2``

The path that failed on b283a57 by 663.7 ps, from the tag macros' read data
to the chain's S2 join decision, no longer sets the figure, because the tag
pipe now compares the stored code words with the flip page's code word beside
the hit compare. The chain's S2 registers are still the 12 worst endpoints
(103.0 ps to 234.2 ps), now from the input ``mem_bank_wr_rsp`` (45 cells)
through the eviction buffer's release, the lookup and walker decisions, the
MSHR's allocation and its S1 bypass, and the chain's S1 table read with its
bypass and key check. The next are the lookup's eviction match registers from
the tag pipe's S2 set (215.4 ps), ``bank_router_pop`` against its output
budget (294.4 ps, from ``u_mshr/entry_q[328]``) and the replay list count
(318.2 ps). The BC hold slack of 1.4 ps is the tag pipe's own, before any
clock tree.

The chain's join check at S2
----------------------------

The chain's S2 registers were the 12 worst endpoints of the large bank on
6c21801, because the chain read its word map table at S1 with a bypass from
the operation in S2, whose decision and MSHR allocation come late in S2. The
chain now reads the table at S2 (61a8205, see the architecture's chain append
stages), a cycle after that operation's write, and gives its join check to the
lookup from S2 flops, so those paths end at the chain's registered MSHR index
instead. ``python3 dv/run_tests.py --filter bank_ --jobs 2`` (33 tests) and
``--filter top_small_`` (93 tests, on a small top build) passed on the chain
of e5d15e5, which also held the reverted area change below, and both passed
again on 9e2f73c, whose RTL is that of 61a8205. No row of the mutant
table names ``ntw_mshr_chain.sv``, so no mutant run applies to it.

The part was synthesized only on e5d15e5 (``make
syn-part-ntw_large@ntw_mshr_chain``, 360,145 cells, 16,663 flops, WC setup
+400.0 ps and hold +67.2 ps, BC setup +1,081.6 ps and hold +30.8 ps, worst
path ``drain_q[352]`` to ``chain_reply_rsp[1032]``). The chain of 61a8205
alone has not been synthesized.

The bank was then timed with that chain and the other 13 parts of the 6c21801
run, whose RTL is unchanged: ``make syn-split-ntw_large`` and ``make
syn-part-ntw_large@ntw_mshr_chain`` on e5d15e5, ``make
syn-part-time-ntw_large@<part>`` for the 13 parts copied from the 6c21801 run
(which also wrote their register figures and budget lists, all empty), and
``make syn-bank-glue-ntw_large NTW_WRITE_MODEL=0`` on 9e3815a. The bank holds
1,064,895 cells, 108,865 flops and 447 macros and meets 3.125 ns by 215.4 ps
at WC (hold +54.9 ps, BC setup +864.5 ps, BC hold +1.4 ps), against 103.0 ps
with the S1 table read. No chain register is among its 20 worst endpoints. The
worst path now runs 64 cells from the tag pipe's S2 set register to the
lookup's eviction match (``u_lookup/evict_match_s2_q``), followed by
``bank_router_pop`` against its output budget (294.4 ps) and the replay list
count (319.4 ps). The bank's timing model was not written.

Area of the MSHR chain
----------------------

``ntw_mshr_chain`` is the largest part of the bank (350,415 cells and 16,381
flops on 6c21801, about four times ``ntw_combine``). Its cells were counted
by what they feed, on the part's mapped netlist from ``make
syn-part-ntw_large@ntw_mshr_chain`` (``1_2_yosys.v``, read into Yosys with the
ASAP7 libraries): for every register group and output, the cells in its input
cone, with the cone stopping at flops. A cell can lie in several cones, so the
table also gives the cells that feed that group alone. The Yosys ``stat`` of
the elaborated part, not flattened, puts 33,300 of Yosys's own gates in the 25
submodules (16 ``ntw_map_apply`` at 1,930 each, 8 ``ntw_map_constant`` at 217
and the carry-in's ``ntw_map_rebase``) and 258,645 in the chain's own logic,
of which 223,898 are two-input multiplexers.

.. list-table::
   :header-rows: 1

   * - Logic (register group or output it feeds)
     - Flops
     - Cells in the cone
     - Cells feeding it alone
   * - Entry select of the 8 reply registers (``drain_q``)
     - 1,672
     - 103,025
     - 93,456
   * - Fill pass words with their word maps from the pool and the map apply
       (``chain_data_write_s6``), and their poison
     - 520
     - 80,631
     - 13,426
   * - Prefix write into the 32 buffer entries (``entry_prefix_q``)
     - 4,288
     - 61,840
     - 59,848
   * - Base word of each entry (``entry_base_q``)
     - 2,048
     - 32,372
     - 29,142
   * - Reply map apply and word placement (output ``chain_reply_rsp``)
     - 0
     - 17,754
     - 15,678
   * - Word map pool write (``pool_map_q``)
     - 4,288
     - 12,838
     - 10,276
   * - Carry-in (output ``chain_combine_carry_s4``)
     - 0
     - 12,367
     - 8,016
   * - Entry fields written at S2 (``entry_q``)
     - 768
     - 8,666
     - 6,433
   * - Everything else
     - 2,797
     -
     - 12,686
   * - Cells in more than one cone
     -
     -
     - 85,073

The reply registers' selects, the fill pass and the prefix writes hold most of
the part. Each of the 8 ports takes its next based entry from any of the 32
buffer entries, so each reply register selects 211 bits out of 32. The fill
pass reads a 134-bit word map from the 32-slot pool for each of the 8 words of
the line, and each chained request's prefix can go to any of the 32 entries.
These follow from a buffer and a pool shared by every port and word.

One change was tried on e5d15e5: the buffer entries were written by entry
from the port recorded at S1, in place of a loop over the ports with an entry
compare, and a reply word was placed in the 512-bit response by a decode of
its index in place of a part select at a variable offset. Yosys's own gate
count of the part fell from 275,589 to 196,590 (the prefix write from 69,040
gates to 30,048 and the word placement from 49,192 to 20,192), but the
mapped part grew to 360,145 cells and 16,663 flops (``make
syn-part-ntw_large@ntw_mshr_chain``, WC setup +400.0 ps). In the mapped
netlist the prefix write grew from 61,840 to 74,179 cells, and the word
placement (18,080) and the entry fields (8,681) did not change, because abc
had already reduced the old multiplexers with constant inputs and maps the
8-input selects by a binary index worse than the old one-hot chains. The
change was reverted.

The reply registers hold a 134-bit prefix map and a 64-bit base word for each
port, and the map is applied after the register, although the reply needs
only the 64-bit result. Applying the map before the register would remove
1,072 flops with their enable multiplexers and keep the selects. That change
has not been made.

Units of the small build on 6c21801
-----------------------------------

Each unit below was run alone on the RTL of 6c21801 with two cores and a
memory limit of 6 GB (``NTW_FLOW_MEMORY=6000000``), timing models included,
beside a large bank run. Every one meets 3.125 ns at both corners, and each
gives the same figures as its last run on an earlier source with the same RTL.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Flops
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Worst setup path (WC)
   * - ``make syn-unit-ntw_small@ntw_req_port``
     - 9,559
     - 1,840
     - 0
     - 961.2 / 84.8
     - 1,110.7 / 39.4
     - ``bank_port_rsp_valid[0]`` to ``port_bank_rsp_ready[2]``
   * - ``make syn-unit-ntw_small@ntw_ctrl``
     - 20,340
     - 3,101
     - 0
     - 647.3 / 79.2
     - 961.9 / 37.0
     - ``apb_paddr[4]`` to ``apb_prdata[21]``
   * - ``make syn-unit-ntw_small@ntw_devmem_port``
     - 9,680
     - 1,168
     - 0
     - 929.4 / 80.5
     - 1,098.1 / 37.3
     - ``axi_aw_ready`` to ``mem_bank_wr_ready[1]``
   * - ``make syn-unit-ntw_small@ntw_host_agent``
     - 64,228
     - 10,245
     - 16
     - 620.6 / 77.4
     - 948.0 / 35.9
     - ``ctrl_host_devmem_base[0]`` to ``host_ctrl_event_snoop``
   * - ``make syn-unit-ntw_small@ntw_bank_router``
     - 97,477
     - 8,266
     - 136
     - 511.7 / 80.3
     - 903.9 / 33.5
     - ``port_router_req[621]`` to ``router_port_ready[1]``

The runs took 44 s (request port), 4.4 minutes (control block), 1.5 minutes
(device memory port), 11.7 minutes (host agent) and 17.8 minutes (router),
each with its two timing models.

The small bank on 69b3f4e
-------------------------

On b283a57 the small bank's worst path (``make syn-bank-ntw_small``, -185.6 ps
at WC) ran 75 cells from the tag macros through the SECDED decoder, the
walker's flip page compare, the victim choice, the walker's acquire decision,
the allocation and the MSHR's S1 allocation bypass into the chain's S1 map
lookup. The tag pipe now compares the stored code words with the flip page's
code word beside the hit compare, with the page registered, and neither compare
waits for the decoder, because a word within distance one of a code word never
decodes as uncorrectable. The chain's fill pass words are registered and merged
into the data unit's S6 write, so they no longer cross the bank twice in S5.
Only the changed parts were run again; the split netlists of the others differ
from the earlier ones only in generated names.

.. list-table::
   :header-rows: 1

   * - Make target
     - b283a57 (ps)
     - 49a977d (ps)
     - 69b3f4e (ps)
   * - ``syn-part-ntw_small@ntw_tag_pipe``
     - +647.6 (23,746 cells)
     - +734.9 (25,120 cells)
     - +679.6 (25,327 cells)
   * - ``syn-part-ntw_small@ntw_mshr_chain``
     - -70.8 (256,883 cells)
     - +566.5 (259,778 cells)
     - not run
   * - ``syn-part-ntw_small@ntw_bank_data``
     - +525.8 (33,587 cells)
     - +477.4 (34,898 cells)
     - not run
   * - ``syn-part-ntw_small@ntw_bank_walker``
     - +20.5 (4,516 cells)
     - -49.7 (3,983 cells)
     - not run
   * - ``syn-bank-glue-ntw_small``
     - -185.6
     - +35.8
     - +43.2

The figures are WC setup slack. The glue on 69b3f4e holds 710,399 cells, 78,025
flops and 245 macros, with WC hold +54.9 ps, BC setup +973.1 ps and BC hold
+1.3 ps. Its worst paths run 47 cells from the input ``mem_bank_wr_rsp_valid``
through the eviction buffer's release, the walker's line operation decision and
the MSHR's S1 allocation bypass to the chain's S1 map lookup. ``make
syn-bank-ntw_small`` still fails, because the part ``ntw_bank_walker`` misses
its port budgets by 49.7 ps from ``way_tag_s2`` through the range walk's way
select and the device memory range compare to ``walk_class_s2``. The walker
now compares every way's line with the device memory window ahead of that way
select (on 0d8d9d9), which has not been synthesized. The glue was
run without the bank's timing models (``NTW_BLOCK_BUILDS`` empty), because the
first run on 49a977d was stopped for memory while it wrote them. A run of
``make syn-bank-ntw_large`` on c9d01c1, which has these changes, was stopped
in its chain part to free memory for a CI run, so the large bank has no figure
after them.

The large bank on b283a57
-------------------------

The large bank was split at its instances and its parts and glue were timed on
the RTL of commit b283a57 with ``make syn-bank-ntw_large
NTW_FLOW_MEMORY=10000000 NTW_NUM_CORES=2``. The 14 parts took 49 minutes in
all, most of it in ``ntw_mshr_chain``, whose synthesis took 17 minutes at a
peak of 2.2 GB. The glue's timing run took under two minutes at 4.7 GB. Its
timing models were stopped (see The bank split at its instances), so the glue
was timed again without them (``make syn-bank-glue-ntw_large
NTW_WRITE_MODEL=0``), which gave the same figures and the path report. Once
the models were written one corner at a time, ``make syn-bank-glue-ntw_large``
gave the same figures again and wrote the bank's model (cell ``ntw_bank``) in
3.8 minutes for WC and 3.7 minutes for BC, each run at about 2.9 GB. Slack is
after sizing, with ideal clocks and no wires, and a part's ports carry the
budgets of the constraint file.

.. list-table::
   :header-rows: 1

   * - Part (``syn-part-ntw_large@<part>``)
     - Cells
     - Flops
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Worst setup path (WC)
   * - ``ntw_bank_issue``
     - 20,738
     - 3,991
     - 0
     - 366.0 / 80.3
     - 832.9 / 38.5
     - ``mshr_issue_snoop_valid`` to ``bank_router_pop``
   * - ``ntw_bank_lookup``
     - 13,259
     - 1,944
     - 0
     - 720.7 / 80.3
     - 990.4 / 38.5
     - ``op_s1_q[844]`` to ``combine_operand_s1[510]``
   * - ``ntw_bank_walker``
     - 7,906
     - 167
     - 0
     - -74.6 / 69.6
     - 608.3 / 33.5
     - ``way_tag_s2[24]`` to ``walk_class_s2[0]``
   * - ``ntw_fifo_snoop_defer``
     - 1,102
     - 207
     - 0
     - 1,869.8 / 93.9
     - 2,037.4 / 43.3
     - ``head_q[0]`` to ``pop_data[10]``
   * - ``ntw_mshr_chain``
     - 351,303
     - 15,853
     - 0
     - -91.6 / 67.2
     - 613.9 / 30.8
     - ``data_chain_base_s5[387]`` to ``chain_data_write_s5[445]``
   * - ``ntw_combine``
     - 92,688
     - 6,607
     - 0
     - -17.3 / 80.3
     - 639.3 / 38.5
     - ``s1_op[1]`` to ``s1_lead_family[1]``
   * - ``ntw_bank_data``
     - 38,950
     - 7,479
     - 0
     - 582.8 / 67.2
     - 929.9 / 30.8
     - ``alu_write_s6`` to ``alu_word_s5[7]``
   * - ``ntw_atomic_alu``
     - 21,137
     - 1,296
     - 0
     - 878.8 / 80.3
     - 1,566.7 / 38.5
     - ``s5_word_key[11]`` to ``g_fadd.u_fp32_add.smaller_1_q[0]``
   * - ``ntw_bank_reply``
     - 227,814
     - 42,048
     - 0
     - 1,053.9 / 104.0
     - 1,156.1 / 50.7
     - ``pipe_reply_valid_s7[0]`` to ``reply_chain_ready[0]``
   * - ``ntw_fifo_snoop_rsp``
     - 4,545
     - 1,046
     - 0
     - 1,888.6 / 104.0
     - 2,047.0 / 50.9
     - ``head_q`` to ``pop_data[411]``
   * - ``ntw_tag_pipe``
     - 48,652
     - 5,060
     - 22
     - 331.7 / 54.9
     - 807.3 / 1.4
     - ``s2_pending_ways[14]`` to ``s2_victim_tag[2]``
   * - ``ntw_data_array``
     - 78,353
     - 8,665
     - 384
     - 1,081.3 / 67.6
     - 1,558.0 / 7.5
     - ``g_sub[1].u_ram.g_macro.read_row_q[1]`` to ``s4_rd_data[261]``
   * - ``ntw_mshr``
     - 61,269
     - 6,333
     - 41
     - 699.5 / 77.8
     - 996.1 / 36.4
     - ``pipe_mshr_line_s1[30]`` to ``mshr_pipe_match_index_s1[0]``
   * - ``ntw_evict_wb``
     - 64,866
     - 6,970
     - 0
     - 565.6 / 81.2
     - 918.1 / 37.7
     - ``bank_evict_match_line_s1[19]`` to ``evict_bank_match_data_s1[100]``
   * - Bank from its parts (``syn-bank-glue-ntw_large``)
     - 1,033,281
     - 107,712
     - 447
     - -663.7 / 54.9
     - 859.2 / 1.4
     - tag array macro (``u_tag_pipe/u_tag_ram``, row 0, column 2) to
       ``u_chain/chain_decide_join_ok_s2``

Three parts fail at their port budgets, each on a path from an input to an
output: ``ntw_mshr_chain`` by 91.6 ps (28 cells, the fill word's map apply,
known issue ``synth_bank_chain_write``), ``ntw_bank_walker`` by 74.6 ps (29
cells, from the S2 way tags to the walk class) and ``ntw_combine`` by 17.3 ps
(31 cells, from the S1 operation to the lead family). Inside the bank all
three meet the clock (table below), so the port budgets are the cause. The
glue adds 699 cells and 46 flops to the parts. The macros are 384
``fakeram7_256x32`` in the data array, 22 ``fakeregfile_128x64`` in the tag
array and 41 ``fakeregfile_32x46`` in the MSHR line buffers and the replay
buffer.

The bank from its parts fails 3.125 ns by 663.7 ps at WC. Its worst path (77
cells) starts at the read data of a tag array macro in S2 and runs through the
tag pipe's tag compare, the walker's flip page compare, the tag pipe's victim
choice, the bank lookup's request decision and the MSHR's allocation into the
chain's S2 join decision. The 14 worst endpoints are S2 registers of the chain
(``chain_decide_join_ok_s2``, ``map_slot_s2_q``, ``new_key_s2_q``,
``rebase_s2_q`` and ``map_hit_s2_q``, -663.7 ps to -508.5 ps), and the next
are the head register of the replay buffer (``u_mshr/u_replay.head_q``,
-385.0 ps), every one from the same tag macro. The BC hold slack of 1.4 ps is
the tag pipe's own, before any clock tree.

The worst setup path along each route below was read from the same netlists
(the glue and the 14 sized parts of that run) with OpenSTA's path search,
outside the make targets. The routes are the failing paths of the small bank's
glue and of the parts above.

.. list-table::
   :header-rows: 1

   * - Route
     - WC setup slack (ps)
     - Worst path
   * - From ``bias_bank_flip_page`` to the replay list count
     - -274.7
     - ``bias_bank_flip_page[13]`` to
       ``u_mshr/u_replay.replay_list_count[35]``
   * - From ``bias_bank_flip_page``
     - -586.9
     - ``bias_bank_flip_page[13]`` to ``u_chain/chain_decide_join_ok_s2``
   * - To the replay list count
     - -351.5
     - tag array macro to ``u_mshr/u_replay.replay_list_count[35]``
   * - Through the chain's S5 write data (``chain_data_write_s5``)
     - 396.5
     - ``u_alu/s6_start_value[36]`` to ``u_data/write_s6_q[454]``
   * - Through the walk class (``walk_class_s2``)
     - 439.7
     - tag array macro to ``u_lookup/evict_match_dirty_s2_q``
   * - Through the lead family (``s1_lead_family``)
     - 804.5
     - ``u_issue/op_s1_q[844]`` to ``u_chain/chain_decide_join_ok_s2``
   * - To ``bank_router_pop``
     - 113.7
     - ``u_mshr/entry_q[220]`` to ``bank_router_pop``, against the 30%
       output budget
   * - Through the lookup's S2 result (``late_s2``)
     - 18.7
     - tag array macro to ``u_data/follow_q[1254]``
   * - To the tag pipe's registers
     - 36.1
     - tag array macro to ``u_tag_pipe/s2_bypass_q[79]``
   * - To the data array's registers and macros
     - 261.1
     - tag array macro to ``u_data_array/s3_valid_q``
   * - To the data array macros' pins
     - 2,873.4
     - ``g_input_regs.g_granule[0].write_q`` to a ``fakeram7_256x32``
       ``we_in`` pin

The path that fails the small bank's glue (``bias_bank_flip_page[17]`` to the
replay list count, -559.9 ps on cbe6c32) misses the clock by 274.7 ps in the
large bank, and the flip page input reaches the chain's S2 join decision with
-586.9 ps. The chain's S5 path meets the clock by 396.5 ps inside the bank. The
data array macros are driven from registers only, so their pins, which held
every failing endpoint of the last flat run (-220.7 ps on an earlier source),
now have 2,873.4 ps to spare, and the tag hit reaches the data array's
registers with 261.1 ps and the data unit's ``follow_q`` through the
lookup's S2 result with 18.7 ps.

The BC figures are read with 28 warnings that an arc of a BC cell (``HAxp5``,
``XNOR2``, ``XOR2``) has no match in the WC library of the same cell.

Units of the large build on b283a57
-----------------------------------

The units below were run one at a time after the bank, on the same RTL, with
``NTW_FLOW_MEMORY=10000000`` and two cores. Each run includes its timing
models.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Flops
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Worst setup path (WC)
   * - ``make syn-unit-ntw_large@ntw_devmem_port.ManagerId.1``
     - 9,639
     - 1,164
     - 0
     - 933.9 / 83.5
     - 1,101.0 / 38.7
     - ``bank_mem_rd_valid[0]`` to ``mem_bank_rd_ready[2]``
   * - ``make syn-unit-ntw_large@ntw_bias_tracker``
     - 193,799
     - 12,602
     - 128
     - -949.1 / 78.0
     - 832.9 / 36.5
     - ``ctrl_bias_devmem_base[8]`` to ``recent_word_q[1][28]``
   * - ``make syn-time-ntw_large@ntw_host_agent``
     - 106,467
     - 11,649
     - 16
     - 488.2 / 77.5
     - 888.5 / 35.9
     - ``ctrl_host_devmem_base[10]`` to ``host_ctrl_event_snoop``

Device memory manager 1 gives the figures of its run on an earlier source.
Its synthesis and timing took under a minute, and its two models another 30
seconds. The bias tracker's two models took 3 minutes each.

The host agent was synthesized with ``make syn-unit-ntw_large@ntw_host_agent``
in 3.5 minutes. Its timing step took 8 minutes, most of it in OpenSTA's
arrival search, which a debugger showed comparing tags while it seeded the
input port arrivals. That run was stopped while it wrote the sized netlist,
after its report of the worst paths, so the figures above come from the
timing step run again alone, once without timing models (6.5 minutes, the
same figures) and once with them (13 minutes at a higher machine load, then
2.5 minutes for each model). An earlier run of the host agent spent over an
hour after sizing (see Not run), and whether it was in this search or in the
timing models, which it wrote in the same OpenSTA run, is not known.

The large bias tracker fails 3.125 ns by 949.1 ps (1,965.7 ps as mapped),
where the small one met it by 142.0 ps on cbe6c32. Its 20 worst endpoints are
the registers of the recently installed table words (``recent_word_q`` and
``recent_bits_q`` of entry 1), each from the device memory window base, an
input, in 39 cells. The path passes the window offset (a carry chain of
``MAJ`` cells), a compare, and then one ``XNOR2x2`` gate that drives 70 loads
and alone takes 1,077.3 ps. Sizing before placement only resizes gates
(``repair_design`` resized 110 and added no buffer), so that net is left
unbuffered until placement. Without that gate and the next one (302.7 ps, on
the slow slope it is handed), the path arrives at 2,674.7 ps, input budget
included, against a required time of 3,105.5 ps, so whether it meets the
clock depends on the buffer tree that placement builds for the 70 loads. The
synthesis step took 17 minutes at a peak of 0.7 GB.

A trial on 2d94105 registered the table access's window offset as the access
was loaded, to take the subtract off these paths. ``make
syn-unit-ntw_large@ntw_bias_tracker`` then failed by 1,383.9 ps (1,606.4 ps
unsized), from the new ``table_window_q`` flops through the word and bit
select of the 512-bit table line to ``table_result_bit``. The select bits drive
the whole line's multiplexer from flops without buffers, so the change was
reverted. The table unit has since been changed, and its runs after the change
are given under Bias tracker on a1272b9.

Bias tracker on a1272b9
-----------------------

The table unit now registers a request's table word, bit and one-hot word
select when it takes the request, takes the page's 64-bit word from the
arriving line through the one-hot select into a register, and chooses the
page's bit from that register in the install cycle. The slot of the recent-word
registers that an install writes is chosen a cycle before the install, and
the compare of each copy's oldest miss with those registers is registered. No
cycle holds both the window offset and the line's word select, and the enables
of the recent-word registers come from flops.

The runs below were made one at a time on a1272b9 with
``NTW_FLOW_MEMORY=6000000``, two cores and ``NTW_WRITE_MODEL=0``, so they wrote
no timing models. The machine was shared and heavily loaded, and the large
run took 54 minutes. The earlier runs are given for comparison. Their sources
predate the walkers' separate acquisition slot as well as this change.

.. list-table::
   :header-rows: 1

   * - Target
     - Source
     - Cells
     - Flops
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
   * - ``make syn-unit-ntw_large@ntw_bias_tracker``
     - b283a57
     - 193,799
     - 12,602
     - 128
     - -949.1 / 78.0
     - 832.9 / 36.5
   * - ``make syn-unit-ntw_large@ntw_bias_tracker``
     - a1272b9
     - 191,774
     - 12,756
     - 128
     - 138.9 / 77.7
     - 798.3 / 36.2
   * - ``make syn-unit-ntw_small@ntw_bias_tracker``
     - cbe6c32
     - 104,765
     - 10,591
     - 32
     - 142.0 / 80.3
     - 871.2 / 38.5
   * - ``make syn-unit-ntw_small@ntw_bias_tracker``
     - a1272b9
     - 102,637
     - 10,721
     - 32
     - 453.0 / 78.7
     - 871.4 / 36.7

The large tracker now meets 3.125 ns by 138.9 ps after sizing (7.6 ps as
mapped). Its 20 worst endpoints are the tag registers of stage B
(``tag_b_q``), 19 of them from a bank's lookup page (``bank_bias_req``) through
the lookup arbiter, the candidate select and the window offset, in 37 to 44
cells. The other is ``bias_host_req_ready``, reached from the same input in 19
cells with 313.6 ps to spare. No recent-word register and no table unit
register is among them.

The small tracker meets 3.125 ns by 453.0 ps after sizing (-24.1 ps as
mapped), from a bank's lookup page to the entry valid bit of stage B
(``entry_valid_b_q``) in 36 cells. Its run took 20 minutes. The registered
compare of the oldest misses with the recent words (``fill_recent_slot_q``),
from the window base, has 548.1 ps to spare.

Whole blocks on b283a57
-----------------------

``make syn-block-ntw_large`` and ``make syn-block-ntw_small`` were run on the
same RTL to check the block rule. Each synthesized its glue in seconds and
stopped at ``missing:`` with the bank's timing model, the first of the unit
files it checks. The glue of the large build typed all four device memory
managers as manager 0, which led to the typing fix described under
Hierarchical synthesis. After the large bank's model had been written, ``make
syn-block-ntw_large`` took it and stopped at the next file, the router's WC
model. Neither block has been timed. The large block still needs runs of the
router, the request port and the control block on this source, and the small
block needs every one of its unit runs on this source.

Units and bank parts on 17c06c8
-------------------------------

The figures in this section were measured on the RTL of commit 17c06c8. They
are the figures before the bank's storage arrays move into RAM macros and
before the failing paths named in the known issues are changed. Each run was made alone,
on two cores and under a memory limit of 8 GB (``NTW_FLOW_MEMORY=8000000``),
and names its make target. Slack is after sizing, with ideal clocks and no
wires, and a unit's ports carry the budgets of the constraint file. Where a
worst path starts at a flop, the flop is named.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Flops
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Worst setup path (WC)
   * - ``syn-unit-ntw_large@ntw_req_port``
     - 19,297
     - 1,856
     - 0
     - 805.6 / 86.4
     - 1,032.5 / 40.5
     - ``bank_port_rsp_valid[4]`` to ``port_bank_rsp_ready[14]``
   * - ``syn-unit-ntw_large@ntw_devmem_port``
     - 9,680
     - 1,168
     - 0
     - 929.4 / 80.5
     - 1,098.1 / 37.3
     - ``axi_aw_ready`` to ``mem_bank_wr_ready[1]``
   * - ``syn-unit-ntw_large@ntw_ctrl``
     - 41,598
     - 5,161
     - 0
     - 625.6 / 79.8
     - 951.7 / 37.6
     - ``apb_paddr[4]`` to ``apb_prdata[2]``
   * - ``syn-unit-ntw_small@ntw_req_port``
     - 9,559
     - 1,840
     - 0
     - 961.2 / 84.8
     - 1,110.7 / 39.4
     - ``bank_port_rsp_valid[0]`` to ``port_bank_rsp_ready[2]``
   * - ``syn-unit-ntw_small@ntw_devmem_port``
     - 9,680
     - 1,168
     - 0
     - 929.4 / 80.5
     - 1,098.1 / 37.3
     - ``axi_aw_ready`` to ``mem_bank_wr_ready[1]``
   * - ``syn-unit-ntw_small@ntw_ctrl``
     - 20,340
     - 3,101
     - 0
     - 647.3 / 79.2
     - 961.9 / 37.0
     - ``apb_paddr[4]`` to ``apb_prdata[21]``

The request ports and device memory ports gave the figures they gave
on earlier sources, where their RTL was the same. The small control block has
more flops than on its earlier run (3,101 against 3,035), and the large one
(5,161 against 5,095). They meet the clock by 647.3 ps (small) and 625.6 ps
(large), each on a path from the APB address to the read data. The other units
were not run (see Not run).

The small bank, split at its instances, gave the parts below
(``make syn-bank-ntw_small``, parts with ``make syn-part-ntw_small@<part>``).
Each part was elaborated with the parameters of its instance in the small
bank. A part's ports carry the same budgets as a unit's, so a path that
crosses parts is judged whole only by the glue run.

.. list-table::
   :header-rows: 1

   * - Part (``syn-part-ntw_small@<part>``)
     - Cells
     - Flops
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Worst setup path (WC)
   * - ``ntw_bank_issue``
     - 20,269
     - 3,975
     - 0
     - 511.4 / 80.3
     - 895.7 / 38.5
     - ``mshr_issue_snoop_valid`` to ``take_walk``
   * - ``ntw_bank_lookup``
     - 12,303
     - 1,934
     - 0
     - 732.3 / 80.3
     - 1,003.4 / 38.5
     - ``mshr_valid[3]`` to ``late_s2[1180]``
   * - ``ntw_bank_walker``
     - 4,516
     - 167
     - 0
     - 20.5 / 69.6
     - 665.9 / 33.5
     - ``set_s2[6]`` to ``walk_class_s2[0]``
   * - ``ntw_fifo_snoop_defer``
     - 1,102
     - 207
     - 0
     - 1,869.8 / 93.9
     - 2,037.4 / 43.3
     - ``head_q[0]$_DFFE_PN0P_`` to ``pop_data[10]``
   * - ``ntw_mshr_chain``
     - 256,883
     - 14,845
     - 0
     - -70.8 / 67.2
     - 625.1 / 30.8
     - ``data_chain_base_s5[192]`` to ``chain_data_write_s5[255]``
   * - ``ntw_combine``
     - 41,379
     - 3,222
     - 0
     - 330.2 / 80.3
     - 802.3 / 38.5
     - ``s1_op[9]`` to ``s1_lead_family[1]``
   * - ``ntw_bank_data``
     - 33,587
     - 6,624
     - 0
     - 525.8 / 67.2
     - 900.1 / 30.8
     - ``alu_write_s6`` to ``bank_ctrl_err[3]``
   * - ``ntw_atomic_alu``
     - 14,122
     - 1,036
     - 0
     - 770.6 / 80.3
     - 1,499.3 / 38.5
     - ``s5_word_key[4]`` to ``g_fadd.u_fp32_add.smaller_1_q[0]$_DFFE_PP_/D``
   * - ``ntw_bank_reply``
     - 113,911
     - 21,024
     - 0
     - 1,053.9 / 104.0
     - 1,156.1 / 50.7
     - ``pipe_reply_valid_s7[2]`` to ``reply_chain_ready[2]``
   * - ``ntw_fifo_snoop_rsp``
     - 4,545
     - 1,046
     - 0
     - 1,888.6 / 104.0
     - 2,047.0 / 50.9
     - ``head_q$_DFFE_PN0P_`` to ``pop_data[411]``
   * - ``ntw_tag_pipe``
     - 23,119
     - 2,095
     - 12
     - 751.3 / 78.0
     - 1,007.1 / 35.9
     - ``s2_pending_ways[5]`` to ``s2_victim_tag[11]``
   * - ``ntw_data_array``
     - 65,139
     - 8,583
     - 192
     - 1,049.8 / 54.8
     - 1,531.7 / 1.4
     - ``g_sub[0].u_ram.g_macro.g_row[1].g_granule[2].g_column[1].g_256x32.u_macro/clk`` to ``s4_rd_data[132]``
   * - ``ntw_mshr``
     - 47,902
     - 5,149
     - 41
     - 722.2 / 79.0
     - 1,004.9 / 36.5
     - ``pipe_mshr_line_s1[6]`` to ``mshr_pipe_match_index_s1[0]``
   * - ``ntw_evict_wb``
     - 65,005
     - 6,970
     - 0
     - 544.7 / 81.8
     - 914.2 / 38.4
     - ``bank_evict_match_line_s1[39]`` to ``evict_bank_match_data_s1[452]``

``ntw_mshr_chain`` is the largest part and the only one that fails. Its worst
path runs from the bank data unit's S5 line, an input, through the map apply
of a fill word to the chain's write data, an output, in 29 cells, and misses
the two port budgets by 70.8 ps (known issue ``synth_bank_chain_write``).
``ntw_bank_walker`` meets its budgets by 20.5 ps on a 28-cell path from the S2
set to the walk class. The walker now compares every way's line with the
device memory window ahead of the range walk's way select, so the path from
the way tags to the walk class holds the select but no longer the window
compare. That change has not been synthesized. ``ntw_tag_pipe`` was 26.3 ps from failing as mapped,
and 751.3 ps after its drivers were sized. The BC hold slack
of ``ntw_data_array`` is 1.4 ps, before any clock tree. The macros are 192
``fakeram7_256x32`` in the data array, 12 in the tag array and 41 in the MSHR
line buffers and the replay buffer.

The bank's glue was not timed on 17c06c8, because the timing step then wrote
a part's sized netlist only together with its timing models. A later run of
the whole split, ``make syn-bank-ntw_small`` on cbe6c32 (which has the RAM
queues and the timing changes, but not the range flush fix), timed the glue
against all 14 sized parts. The bank holds 706,609 cells, 77,453 flops and 245
macros, and it fails 3.125 ns by 559.9 ps at WC (hold +54.9 ps, BC setup
+973.1 ps, BC hold +1.3 ps). The worst path runs from the input
``bias_bank_flip_page[17]`` through the walker's flip page compare and victim
choice to the replay list count of the MSHR replay unit
(``u_mshr/u_replay.replay_list_count``). The glue is not sized, and the paths
behind the worst one have not been read.

The same source (cbe6c32) was then run for three more units of the small
build, each of which meets 3.125 ns at both corners:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Worst path
   * - ``make syn-unit-ntw_small@ntw_bias_tracker``
     - 104,765
     - 10,591
     - 32
     - 142.0 / 80.3
     - 871.2 / 38.5
     - ``ctrl_bias_devmem_base[6]`` to ``recent_word_q[3][11]``
   * - ``make syn-unit-ntw_small@ntw_host_agent``
     - 64,228
     - 10,245
     - 16
     - 620.6 / 77.4
     - 948.0 / 35.9
     - ``ctrl_host_devmem_base[0]`` to ``host_ctrl_event_snoop``
   * - ``make syn-unit-ntw_small@ntw_bank_router``
     - 97,477
     - 8,266
     - 136
     - 511.7 / 80.3
     - 903.9 / 33.5
     - ``port_router_req[621]`` to ``router_port_ready[1]``

The router's 136 macros are the ``fakeregfile_32x46`` of its bank queues.

Synthesis and timing of the units
---------------------------------

Each figure below was produced by the flow's synthesis step followed by
``syn/timing.tcl``, which are the two steps of ``make synth-<top>``. Slack is
the worst setup slack at WC with ideal clocks and no wire load, before
placement. Levels count the cells between the launching and capturing flop or
port. A unit runs in the large build's configuration unless the table gives
parameters, which were set through ``NTW_PARAMS``. These runs were made with
FSM extraction on, before ``-nofsm`` was set.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - WC setup slack (ps)
     - Worst path
     - Levels
   * - ``ntw_map_compose``
     - 2,984
     - 0
     - 0
     - 2,423
     - ``second_map`` to ``composed_map``
     - 14
   * - ``ntw_map_apply``
     - 1,775
     - 0
     - 0
     - 2,398
     - ``value`` to ``result``
     - 16
   * - ``ntw_fp32_add``
     - 2,253
     - 205
     - 0
     - 1,164
     - ``in_b`` to ``smaller_1_q``
     - 23
   * - ``ntw_atomic_alu``
     - 20,860
     - 1,278
     - 0
     - 752
     - ``s5_word_key`` to ``s6_result``
     - 32
   * - ``ntw_combine``
     - 94,703
     - 6,607
     - 0
     - 227
     - ``s1_op`` to ``s1_segment_count`` (S1 output)
     - 24
   * - ``ntw_combine`` at ``Width 16``
     - 24,928
     - 2,095
     - 0
     - 304
     - (reduced size, for layout)
     -
   * - ``ntw_bank_router`` at ``Cfg CfgSmall``
     - 332,838
     - 47,010
     - 0
     - 532
     - ``port_router_bank`` to ``router_port_ready``
     - 15
   * - ``ntw_tag_pipe``
     - 39,748
     - 4,093
     - 22
     - 229
     - ``write_way_q`` to the tag macros' ``wmask_in``
     - 3
   * - ``ntw_data_array``
     - 75,241
     - 9,049
     - 384
     - 1,094
     - ``read_row_q`` to ``s4_rd_data`` (S4 output)
     - 23

Hold slack before placement was positive in every unit at both corners.
``ntw_data_array`` was run later, with ``make syn-unit-ntw_large@ntw_data_array``
and ``-nofsm``, after its macro inputs were registered.

The first run of ``make syn-unit-ntw_large@ntw_bank`` (962,815 cells, 101,402
flops, 447 macros) failed by 2,427.7 ps. Its worst paths ended at the data
macros' address pins, each driven by one gate through a net of 96 macros, and
came either from the S3 read valid through the sub-array choice or from the
ALU result through the write's valid. The data array now registers every macro
input and takes the staged write in place of the arriving one, and its own run
meets 3.125 ns with 1,094 ps to spare. The bank was next timed from its parts
on b283a57 (see The large bank on b283a57).

The sub-array choice is made from registers only (the S2 operation's valid
and set, the buffer and the staged write), so the tag hit reaches the data
address flops through the way bits alone. From the per-way hit to the flop D
pin these pass eight logic levels, read from the RTL: two for the hit way's
encoding, four 2:1 selects of ``late_s2.way`` in the bank lookup, the read leg
of the address select and the flop's load enable. The selects of the victim
and walker ways in the lookup still depend on the hit through the request
decision. Both routes were timed in the large bank from its parts on b283a57,
where the tag hit reaches the data array's registers with 261.1 ps to spare
and the data unit through the lookup's S2 result with 18.7 ps. The data
array's 1,094 ps above was measured before its sub-array choice moved to
registers.

``ntw_combine`` first failed by 273 ps, on a serial segment boundary scan in
S1 ahead of the first composition level. The scan is now a log-depth prefix
and the first level composes each pair under its partner's own key, with the
scan result selecting late. The unit meets 3.125 ns with 227 ps to spare.

The worst path of ``ntw_tag_pipe`` is the decoded way mask driving 84 macro
mask pins through one unbuffered gate. Placement buffers that net, so the
figure is pessimistic before placement.

``ntw_bank_router`` first failed to synthesize in the large build, because
each bank queue (``storage_q`` in ``ntw_bank_queue``, 8 x 761 bits) was
inferred as a memory of more than 4,096 bits. The queue and ``ntw_fifo`` now
keep one register per slot with its own write enable, so no memory is
inferred. The router figure above predates that change and was run with
``SYNTH_MEMORY_MAX_BITS=16384``.

Full-size units on earlier sources
----------------------------------

Figures from ``make syn-unit-<build>@<run>``, with drivers sized before timing,
on sources before 17c06c8. They are kept for the changes they led to.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Macros
     - WC setup slack (ps)
     - WC hold slack (ps)
     - BC setup / hold slack (ps)
   * - ``ntw_large@ntw_bank_router``
     - 952,385
     - 103,264
     - 0
     - 104.6
     - 78.8
     - 700.0 / 36.8
   * - ``ntw_large@ntw_bank`` (earlier source)
     - 962,815
     - 100,955
     - 447
     - -220.7 (-2,427.7 as mapped)
     - 56.7 (as mapped)
     - 613.5 / 1.3 (as mapped)
   * - ``ntw_large@ntw_req_port``
     - 19,297
     - 1,856
     - 0
     - 805.6
     - 86.4
     - 1,032.5 / 40.5
   * - ``ntw_small@ntw_req_port``
     - 9,559
     - 1,840
     - 0
     - 961.2
     - 84.8
     - 1,110.7 / 39.4
   * - ``ntw_large@ntw_devmem_port``
     - 9,680
     - 1,168
     - 0
     - 929.4
     - 80.5
     - 1,098.1 / 37.3
   * - ``ntw_large@ntw_devmem_port.ManagerId.1``
     - 9,639
     - 1,164
     - 0
     - 933.9
     - 83.5
     - 1,101.0 / 38.7
   * - ``ntw_small@ntw_devmem_port``
     - 9,680
     - 1,168
     - 0
     - 929.4
     - 80.5
     - 1,098.1 / 37.3
   * - ``ntw_large@ntw_ctrl``
     - 40,919
     - 5,095
     - 0
     - 627.3
     - 79.8
     - 951.0 / 37.6
   * - ``ntw_small@ntw_ctrl``
     - 20,642
     - 3,035
     - 0
     - 592.3
     - 79.5
     - 933.2 / 37.5
   * - ``ntw_large@ntw_bias_tracker`` (earlier source)
     - 59,802
     - 5,267
     - 128
     - -2,877.7 (-4,763.9 as mapped)
     - 80.7
     - -347.7 / 37.9
   * - ``ntw_small@ntw_bias_tracker`` (earlier source)
     - 95,674
     - 9,726
     - 32
     - -478.4
     - 79.8
     - 494.1 / 37.0
   * - ``ntw_small@ntw_bias_tracker``
     - 96,114
     - 9,794
     - 32
     - 215.2 (36.7 as mapped)
     - 80.0
     - 932.6 / 37.1

The small build's device memory port is the same netlist as the large build's
manager 0, because each manager serves four banks in both builds. The first two bias
tracker runs are of different sources: the small one includes the page
buffer of the snooped-line flush (64 pages), which the large one predates.
The third is of the current source.

Paths fixed at synthesis
------------------------

The runs above found three kinds of failing path outside the bank, each now
changed in the RTL.

* ``ntw_ctrl`` failed by 2,819.1 ps in the large build. The error log gave
  each of its 37 sources a slot by a serial count over the sources, each step
  compared with the free slot count (116 cells deep). The log now registers the
  rank of each record among the records of its cycle, computed by a log-depth
  prefix count, and each slot takes its record through a one-hot select. With
  that change the unit meets 3.125 ns by 627.3 ps (large) and 592.3 ps
  (small), and the unit test of the control block passes. A copy with an
  incomplete prefix fails it.
* ``ntw_bias_tracker`` failed by 2,877.7 ps (large) and 478.4 ps (small) from
  the device memory window base, an input, to the lookup answers, an output:
  the window offset, the table word's bit select and a 65-load decode lay
  between them in one cycle. Each lookup now registers its table coordinates
  in stage A, and the table unit registers its result bit. The next path,
  from the table base to the table read address (-201.3 ps, small), is closed
  by finding the table line when a request is taken. The small build's unit
  then meets 3.125 ns by 215.2 ps, its worst path running from the window
  base to the registers of the last installed table words. The large build's
  run on that source had not finished when this was written.
* In the bank, a host grant reached the counter events (``bank_ctrl_events``)
  in the same cycle through the ECC check of the fill, an input to output
  path of 35 cells that failed by 58.5 ps. The events are now registered.


The router's area is 114,958 um\ :sup:`2`, a third of it in flops. Its
103,264 flops are almost all the bank queues, 97,408 bits of whole bank
entries at 8 entries for each of 16 banks, as the next section works out.

The large bank
--------------

``make syn-unit-ntw_large@ntw_bank`` has finished once, on the source of an
earlier commit than the current one (the tag pipe's corrected compare and the
shared map modules came later). It took 2 h 43 min on two cores at a machine
load near 30, with a peak of 4.3 GB, most of it in abc. A later run on the
current source was stopped twice by the machine's out-of-memory killer while
other builds ran, so the bank's figures below are those of the earlier source.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 962,815
   * - Flops
     - 100,955 (the summary's 101,402 counts the 447 macros as well)
   * - Macros
     - 447: 384 ``fakeram7_256x32`` (data array), 22 ``fakeregfile_128x64``
       (tags), 41 ``fakeregfile_32x46`` (MSHR line buffers and smaller arrays)
   * - Area
     - 259,394 um\ :sup:`2` of cells and macros, 14.3% of it in flops
   * - WC setup slack as mapped
     - -2,427.7 ps
   * - WC setup slack after sizing
     - -220.7 ps
   * - WC hold slack as mapped
     - 56.7 ps

Every one of the 3,000 worst endpoints after sizing is an address pin of a
data array macro. The address of a sub-array is chosen in the cycle it is
used, by a select that depends on the atomic ALU's S6 result (through the
write buffer's merge check) and on ``s3_valid_q``, and the chosen address then
drives the 96 macros of the sub-array from one gate. That gate alone takes
1.5 ns after sizing. The data array now drives every macro input from a
register, and chooses each sub-array's operation in S2 from registered
signals (see the architecture).

The sized netlist of that run was timed again with the data array macros set
aside as endpoints. Two other endpoints failed: ``bank_router_pop`` by 85.4 ps
against its 30% output budget, from the MSHR states through the free count and
the S0 take order (48 cells), and the counter events above. Whether the
whole pop path, with the router's queue pointer logic behind it, fits the
clock is shown only by the block timing, which has not been run (known issue
``synth_bank_router_pop``).

The bank now compares a queue entry's needs with MSHR and replay free counts
held in registers, so the entry states no longer reach the pop through the
population count. Each register holds the last cycle's count, less one when a
queue entry or an acquisition was at S2 and may have taken an entry.
The registered count never exceeds the true one. It is one low for a cycle
after an S2 operation that took no entry, and it sees a freed entry one cycle
late, so a queue entry can wait one or two cycles more when the free entries
are just enough for the operations in flight. The pop still passes the S0
take order behind the snoop, fill, replay and walk selects. With this change
the pop meets its output budget by 113.7 ps in the large bank from its parts
on b283a57.

Flops by unit, counted from the instance names of the bank netlist:

.. list-table::
   :header-rows: 1

   * - Unit
     - Flops
     - Main storage
   * - ``u_reply``
     - 42,048
     - Response lanes, 8 ports x 10 slots x 524 bits
   * - ``u_chain``
     - 15,853
     - Chain word maps, combining-buffer prefixes and bases
   * - ``u_data``
     - 7,489
     - S3 to S7 pipeline registers carrying the whole line
   * - ``u_evict``
     - 6,970
     - Eviction buffer, 12 x 512 bits
   * - ``u_combine``
     - 6,394
     - S2 to S5 pipeline registers (maps)
   * - ``u_data_array``
     - 5,392
     - Write buffer, 8 x 576 bits
   * - ``u_mshr``
     - 4,196
     - Control state (line data is in macros)
   * - ``u_tag_pipe``
     - 4,069
     - PLRU bits, 3,840
   * - ``u_issue``
     - 3,939
     - Issue window, 3,044 bits

The response lanes are 42% of the bank's flops in this netlist, because each
slot held a whole line. They have since been replaced by word entries and
line slots shared by the bank's lanes (see `Reply storage`_).

Reply storage
-------------

The response lanes were synthesized alone as a unit of the large build with
``make syn-unit-ntw_large@ntw_bank_reply NTW_FLOW_MEMORY=6000000
NTW_NUM_CORES=2 NTW_WRITE_MODEL=0``, once on 6c21801 (ten 524-bit entries per
port) and once on f4b77cf (ten 84-bit word entries per port and 16 line slots
of 512 bits). Slack is after sizing, with ideal clocks and no wires, and the
ports carry the budgets of the constraint file.

.. list-table::
   :header-rows: 1

   * - Sources
     - Cells
     - Flops
     - Area (um2)
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Worst setup path (WC)
   * - 6c21801
     - 234,559
     - 42,048
     - 32,604
     - 1,008.6 / 104.2
     - 1,131.8 / 51.1
     - ``pipe_reply_valid_s7[3]`` to ``reply_chain_ready[3]``
   * - f4b77cf
     - 208,346
     - 15,276
     - 23,069
     - 853.8 / 79.6
     - 1,058.6 / 36.8
     - ``pipe_reply_valid_s7[4]`` to ``reply_mshr_late_ready[4]``

Flops fall by 64% and area by 29%, while cells fall by 11% only. The read
side now dominates. Each port chooses its line among 16 slots, which is
8 x 512 x 16 select terms, and the netlist holds 64,534 AND2 cells besides
the OR trees behind them. Fewer line slots, or slots that only some ports can
read, would shrink it. The 227,814 cells given above for the bank split on
b283a57 come from a different run (``syn-part``) and are not comparable with a
unit run.

Area of the router and the combining unit
-----------------------------------------

The bank queues of ``ntw_bank_router`` hold whole bank entries
(``bank_entry_t``, 761 bits), of which 576 are data and byte enables. At 8
entries per bank in the large build that is 97,408 bits of flops for 16 banks,
and at 16 entries in the small build 48,704 bits for 4 banks. A queue takes up
to two entries and gives up one per cycle, so a one-read one-write RAM would
have to be split into two interleaved halves of 4 entries (large) or 8 entries
(small). The large build's halves are 3,044 bits, under the size at which the
wrappers use macros at all, so its queues stay in flops. The small build's
queues are in RAM halves (see Storage arrays), where the smallest one-read
one-write macro (``fakeregfile_32x46``, 32 rows) has 8 of its rows used. The cost lies in the entry
width, because reads and atomics carry the 576-bit payload slot although only
writes and groups use it, and a narrower entry with the payload in a shared
buffer is the change that would save area.

The crossbar into the queues builds two entries per bank per cycle from the
eight ports, an 8-to-32 selection of the 576-bit payload. The word of each
group member used to be selected from its 512-bit request again in each of the
32 bank slots of the large build, 18,432 eight-input multiplexers for the data
and byte enables. It is now selected once per port (576 multiplexers), because
all members of a group share one word address. The router
figure above (small configuration) was measured before this change and before
the queue change.

``ntw_combine`` (94,703 cells, 6,607 flops, one per bank) spends most of its
area on map compositions, at about 3,000 cells each (``ntw_map_compose``).
It has 12 in the segmented Ladner-Fischer network (4 per level over three
levels), which is the least a prefix over 8 members takes at depth three, and
9 that apply the carry-in map in S4, one per member and one for the lead
segment. The carry-in is known only in S4 (on a chained miss it is the word's
pending map), so those 9 cannot be folded into the network. The flops are the
S2 to S5 pipeline registers, which carry 8 maps of 134 bits and the group
information. The storage and logic are what the function needs at this
pipeline depth.

Layout
------

One layout of ``ntw_combine`` at ``Width 16`` has been run with two cores,
with the same configuration and steps as ``make pnr-ntw_combine``. It reached
detailed routing, which had not finished when this was written, so ``make pnr``
has not passed for any unit. The slack figures below come from the flow's own
stage reports, at WC with placement or global routing parasitics.

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - WC setup slack (ps)
     - Note
   * - Floorplan
     - 24,936
     - 304
     - 40% utilization
   * - Detailed placement
     - 25,194
     - -50
     - before clock tree synthesis and repair
   * - Clock tree
     - 25,194
     - 33
     -
   * - Global routing
     - 25,194
     - 4.6
     - no hold violation, minimum period 3.120 ns

Not run
-------

On 5354bef only the large bank run above was started, because the machine
ran one flow at a time beside other work and that run took the time there
was. The large router (``make syn-unit-ntw_large@ntw_bank_router``), the small
bank (``make syn-bank-ntw_small``) and the small block were not run. ``make
syn-block-ntw_small`` needs the small bank's timing models and every small
unit's run with its models (router, host agent, bias tracker, device memory
port, control block and request port), and none of them has been made on
this source. The router's RTL and that of its bank queues have not changed
since 6c21801.

On 6c21801 the small bank, the small bias tracker and every large unit other
than the bank were not run, because the bank runs and the other flow and
simulation runs on the shared machine took the time there was. The large
router was not run for the same reason (its last run, on an earlier source,
had 952,385 cells). Neither whole block was timed. ``make syn-block-ntw_small``
needs the small bank's timing model, which only ``make syn-bank-ntw_small``
writes, and ``make syn-block-ntw_large`` needs the router's model and the
large bank's, which the bank run above did not write (``NTW_BLOCK_BUILDS``
empty).

Only the runs in the tables of the section on 17c06c8 were made on that
source. The large build's device memory manager 1, bias tracker, host agent
and router, the small build's bias tracker, host agent and router, the small
bank's glue and the large bank split (``make syn-bank-ntw_large``) were not
run, so the router and the whole blocks have no figures on 17c06c8, and
neither whole block has been timed. A flat run of the
large bank on 17c06c8 (``make syn-unit-ntw_large@ntw_bank``) was stopped in
abc, before it wrote a netlist.

A first timing run of the large host agent, on an earlier source, spent over
an hour in OpenSTA after sizing without writing its figures and was stopped.
On b283a57 its timing step took 8 minutes (see Units of the large build on
b283a57). On b283a57 the large router was not run (its last run, on an
earlier source, had 952,385 cells). ``NTW_WRITE_MODEL=0`` skips the timing
models where the block run is not wanted. ``make pnr`` of ``ntw_atomic_alu``
and the gate-level simulation of a routed netlist have not been run.

Layout unit by unit
===================

Layout takes one unit at a time through the stock flow to detailed routing,
with the configuration and constraint file of synthesis. A run is named like a
unit run of synthesis (``make pnr-<build>@<unit>``) and takes the build's
``Cfg``. A bare top name (``make pnr-ntw_combine``) takes the unit's default
parameters. ``NTW_PNR_PARAMS_<run>`` adds or overrides parameters, which is how
a unit past 40,000 cells is laid out at a reduced size of the same RTL. A
reduced ``Cfg`` is a constant of ``syn/ntw_pnr_pkg.sv``, which the flow reads
beside the RTL, and the run gives only its name (``Cfg
ntw_pnr_pkg::CfgReduced``, ``NTW_PNR_CFG_REDUCED``). An assignment pattern
given as the value did not reach the elaborator, because the flow passes its
parameters through bash. ``make pnr-synth-<run>`` runs the flow's synthesis
alone in the run's variant and prints the cell count of its statistics
(``synth_stat.txt``), so that a size can be chosen before a layout is
started. Each
run keeps its results under a flow variant of its own (``pnr_<build>_<unit>``),
so it never cleans a synthesis run of the same unit. ``NTW_PNR_RESUME=1`` keeps
the steps a run has already finished, for a change that touches only later
steps.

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

The check alone runs as ``make pnr-check-<run>``. On a made-up set of reports
in a copy of the build folder it passes, and it fails once for each of these
faults: a negative hold slack at BC, an extra line in the summary, a summary
without its last line, a router DRC violation, a missing DRC report and a
routing log without its area line. After the DRC report came to be parsed
line by line, it failed again on a made-up set for each of a DRC line that
does not parse, a missing summary, a missing routing log and an area line
that does not parse, and passed on the same set without a fault. It also fails on the stopped run of the
small request port below, whose summary was never written.

Floorplan
---------

The request ports and the device memory port have far more pins than cells
would give edge at 40% utilization. The placer puts about ten pins on a micron
of die edge at its default spacing, so these runs are given a lower core
utilization (``NTW_PNR_FLOW_ARGS_<run>``), chosen so that the pins fit with a
tenth to spare.

.. list-table::
   :header-rows: 1

   * - Run
     - Pins
     - Core utilization
   * - ``ntw_small@ntw_req_port``
     - 3,919
     - 10%
   * - ``ntw_large@ntw_devmem_port``
     - 6,983
     - 3%
   * - ``ntw_large@ntw_req_port``
     - 10,231
     - 3%

At 40% the large request port stopped in pin placement (10,231 pins against
3,392 places) and so did the device memory port (6,983 against 2,404).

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

Every unit elaborates at this configuration with the macro models (Yosys with
slang, no error). The data array, MSHR (with its replay buffer), host agent
and bias tracker run at it (``CfgReduced``). The router runs at 2 queue
entries per bank (``CfgReducedQueue``), the least its queue supports. The
counts below are from ``make pnr-synth-<unit>`` on 00baa7d (the router's on
d598b45), from the flow's synthesis statistics before driver sizing, with
macros counted as cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Pins
   * - ``ntw_data_array``
     - 59,961
     - 8,529
     - 96 ``fakeram7_256x32``
     - 1,159
   * - ``ntw_mshr``
     - 63,607
     - 12,345
     - 0
     - 5,355
   * - ``ntw_host_agent``
     - 61,233
     - 10,011
     - 16 ``fakeregfile_128x64``
     - 5,427
   * - ``ntw_bias_tracker``
     - 82,620
     - 8,987
     - 8 ``fakeregfile_128x64``
     - 1,617
   * - ``ntw_bank_router`` at ``CfgReduced``
     - 46,067
     - 6,584
     - 0
     - 2,832
   * - ``ntw_bank_router`` at ``CfgReducedQueue``
     - 29,689
     - 3,948
     - 0
     - 2,832

Every one of these units stays far above the size that routed inside 6 GB,
and their line-wide paths are 512 bits at every configuration (``DataWidth``
is a package constant, not a parameter). The MSHR at 4 MSHRs and 2 replay
entries still had 56,749 cells, so most of its cells do not scale with the
entry count.

The ALU and ``ntw_combine`` are laid out at narrower words and fewer inputs
(``Width 32 Inputs 2``, 4,567 cells after synthesis, and ``Width 4 Inputs 4``,
4,907 cells), for the memory of detailed routing given below. At the narrower
words alone they still had 9,829 and 10,611 cells.

Input delays and hold
---------------------

Before the input delays started at the earliest clock tree sink (see
Constraints), the input paths missed hold after clock tree synthesis. In the
small request port 1,589 endpoints missed it by up to 107.7 ps and took 4,194
hold buffers, and the device memory port on its 4% die missed it on 1,165 paths
by up to 354.6 ps, which 18,441 buffers left at -44.4 ps. With the input delays
taken from the earliest sink, ``ntw_atomic_alu`` at 64 bits and
``ntw_combine`` at 16 bits had no hold violation after clock tree synthesis or
after global routing, and no hold buffer was inserted. Their earliest sinks
had an insertion delay of 122.9 ps and 136.9 ps, against a latest sink of about
244 ps. ``syn/pnr_hold.tcl`` still lifts the resizer's limit of hold buffers,
which a pin-bound unit on a large die can need.

The two errors of this step were each seen once on a small test netlist in
OpenROAD. A launch pin that names no pin stops the constraint file, and a
clock latency report without a sink stops the step.

Memory of detailed routing
--------------------------

Detailed routing is the step that stops the runs. For ``ntw_atomic_alu`` at
64 bits (21,774 cells, 2,666 um\ :sup:`2` at 42%), the router's memory rose
with the share of the first pass done.

.. list-table::
   :header-rows: 1

   * - First pass done
     - Time
     - Memory (MB)
   * - 10%
     - 3:02
     - 2,176
   * - 20%
     - 6:45
     - 3,681
   * - 30%
     - 9:49
     - 4,715

A second run of the router alone on the same global route, with two threads
and without the maze log of the flow's script, gave 1,834 MB at 10% and 3,377
MB at 20%, so the maze log is not the cause. At this rate a unit routes inside
the 6 GB of a layout run only up to about 8,000 cells. The small request port
ran out of 8 GB in the same step before. The cause inside the router has not
been found. The bank router at ``CfgReducedQueue`` (29,689 cells at
synthesis, ``make pnr-ntw_bank_router`` on d598b45) took 3,346 MB at 10% of
its first pass, after 3 minutes, and ran out of its 6 GB limit before 20%. At
their reduced sizes (about 4,800 cells) the ALU and
``ntw_combine`` routed with a peak of 2.3 GB each, in 17 and 23 minutes, and
each whole run took about half an hour.

Results
-------

The atomic ALU and ``ntw_combine`` at their reduced sizes pass. The runs below used two cores (``NTW_NUM_CORES=2``) and a
6 GB limit (``NTW_FLOW_MEMORY=6000000``) beside other flow and simulation runs.
Slack figures before detailed routing are the flow's own, from its global
routing report with estimated parasitics, and are not a pass.

.. list-table::
   :header-rows: 1

   * - Run
     - Source
     - Size
     - Cells
     - Area (um\ :sup:`2`)
     - Utilization
     - Setup / hold slack (ps)
     - Result
   * - ``make pnr-ntw_atomic_alu``
     - 30b1f37
     - ``Width 32 Inputs 2``
     - 4,796
     - 611
     - 43%
     - WC 1,016.5 / 94.9, BC 1,631.4 / 48.1, routed and extracted
     - passes: every net routed, no router DRC violation
   * - ``make pnr-ntw_combine``
     - 30b1f37
     - ``Width 4 Inputs 4``
     - 4,817
     - 626
     - 41%
     - WC 349.4 / 87.6, BC 804.8 / 44.8, routed and extracted
     - passes: every net routed, no router DRC violation
   * - ``make pnr-ntw_large@ntw_devmem_port``
     - 8537038
     - full
     - 9,122 after synthesis
     - 1,649
     - 4%
     - 256.6 / 43.0 after global routing
     - no hold violation after clock tree synthesis or global routing;
       detailed routing out of its 6 GB limit at the start of its first pass
   * - ``make pnr-ntw_small@ntw_req_port``
     - 8537038
     - full
     - 10,150 after synthesis
     - 1,739
     - 12%
     - 710.4 / 49.4 after global routing
     - no hold violation after clock tree synthesis or global routing;
       detailed routing out of its 6 GB limit past 10% of its first pass
       (3.3 GB at 10%)
   * - ``make pnr-ntw_bank_router``
     - d598b45
     - ``CfgReducedQueue``
     - 29,689 after synthesis
     - 4,013
     - 42%
     - WC 504.2 / 46.3 after global routing
     - no hold violation after clock tree synthesis or global routing, and no
       hold buffer; detailed routing out of its 6 GB limit in its first pass
       (3,346 MB at 10% after 3 minutes, 5.8 GB peak), so no routed net
       count, router DRC count or routed slack
   * - ``make pnr-ntw_atomic_alu``
     - 47e280d
     - ``Width 64``
     - 21,774 placed
     - 2,666
     - 42%
     - 217.7 / 41.5 after global routing
     - detailed routing stopped by hand past 30% of its first pass, at 4.7 GB
       and rising, before it reached the 6 GB limit
   * - ``make pnr-ntw_combine``
     - 47e280d
     - ``Width 16``
     - not recorded
     - 3,394
     - 41%
     - no hold violation after global routing
     - stopped in the pin access of detailed routing, before its memory limit
       was reached, because it would meet the same limit
   * - ``make pnr-ntw_small@ntw_req_port``
     - 12f1c52
     - full
     - 18,304 with 4,194 hold buffers
     - 2,002
     - 14.6%
     - 927.3 / 26.5 after global routing
     - detailed routing out of its 8 GB limit
   * - ``make pnr-ntw_large@ntw_devmem_port``
     - 12f1c52
     - full
     - not counted
     - 1,654 before clock tree synthesis
     - 4%
     - hold -44.4 at WC after 18,441 hold buffers
     - clock tree synthesis stopped at the hold buffer limit

The two runs on 12f1c52 predate the input delays from the clock tree. On
8537038 the device memory port, whose earliest and latest clock sinks were
225.3 ps and 528.4 ps from the clock port, needed no hold buffer, where
18,441 had not been enough before. Its detailed routing stopped at 5.8 GB on
the die of 4% that its pins need. The two
runs on 47e280d were both resumed (``NTW_PNR_RESUME=1``) at clock tree synthesis
after the hook first failed to find the constraint file, and both were
stopped together in detailed routing.

Not run
-------

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - Reason
   * - ``make pnr-ntw_small@ntw_ctrl``
     - small build, 20,340 cells at synthesis
     - not started in the time given; past the routing memory limit at its
       size
   * - ``make pnr-ntw_large@ntw_req_port``
     - full, 19,297 cells at synthesis, 3% utilization
     - not started in the time given
   * - ``make pnr-ntw_small@ntw_tag_pipe``
     - small build, 25,327 cells at synthesis
     - not started in the time given; past the routing memory limit at its
       size
   * - ``make pnr-ntw_data_array``, ``make pnr-ntw_mshr``, ``make
       pnr-ntw_host_agent``, ``make pnr-ntw_bias_tracker``
     - reduced configuration, 59,961 to 82,620 cells at synthesis (Reduced
       sizes)
     - not started; past the routing memory limit at this size

Gate-level test
---------------

``make netlist`` (outside CI) tests a synthesized netlist of ``ntw_top`` at a
reduced configuration, ``CfgNetlist``, which is ``CfgFormal``: two ports, one
bank, two ways, four sets, two MSHRs and one AXI4 manager. The flow cannot
pass a struct literal as a parameter, so a wrapper (``ntw_netlist_top``) holds
the configuration and is synthesized by the flow's synthesis step (``make
netlist-synth``) with the RAM macros of the flow configuration. At four sets
the data array and the tag array are too small for a macro and are built from
flops, so the only macros left are the 16 ``fakeregfile_128x64`` of the host
agent's wait table.

The read and write test cannot run on the netlist in Verilator, which needed
10.9 GB to translate the flattened netlist of the earlier 256-set
configuration. It is therefore split in two runs. The bench runs on the RTL in
Verilator against the reference model and writes, at every falling clock edge,
the design's inputs, its outputs and a mask of the outputs that are defined in
that cycle, together with the reference model's response to every request.
Icarus then applies the recorded inputs to the mapped netlist, starting from
X, and compares the outputs at every falling edge. A data output is defined
only while its valid is high, and no output is defined while reset is
asserted.

The Icarus compile of the 4-set netlist with the platform's cell models ran
out of its 5 GB in 40 seconds, and Yosys ran out of the same limit while it
read the netlist for ``make netlist-flat``. ``make netlist-cells`` therefore
writes a model of every cell the netlist uses from the cell's Liberty function
(the two flop types by hand, loading X on an unknown clock, reset or set), and
compares each with the platform's model in Icarus: the combinational cells
over every input value and the flops over 2,000 random steps of data, clock,
reset and set. It then writes a copy of the netlist in which every cell is
replaced in place by its function, and the flops of one clock, reset and set
share one register vector and one process. Icarus keeps the events and
signals of a scope in lists, so a copy with one process per flop did not
finish elaborating. ``make netlist-reset`` and ``make netlist-test`` compile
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

The tag of a line holds every line address bit above the set index of the
build, so its width follows from the set and bank counts (``line_tag_width``
in ``ntw_pkg``), and it is never narrower than the 32 bits of the 256-set
builds. At the netlist configuration's one bank and four sets the tag is 40
bits wide. Below six bank and set bits together a page's lines in a set have
more than one tag, so the flip page is compared there with the decoded tag and
its in-page bits are left out, instead of with the code word. ``make
netlist-rtl-alias`` places the three lines of a set index 4 sets apart instead
of 256, so below 16 sets they differ only in set index bits above the set
count. ``NETLIST_SETS`` sets the set count of the RTL bench (4 by default),
while the netlist, its vectors and its replay stay at four sets. The netlist of
8da2623 predates the wider tag and was not synthesized again. Below four sets
the data array used to have sub-arrays of depth zero, so it did not elaborate.
It now has one sub-array per set there (1fc7f32), and its bench runs at 4, 2
and 1 sets.

.. list-table::
   :header-rows: 1

   * - Target
     - Source
     - Result
   * - ``make netlist-rtl``
     - 4ab947f
     - passes, 1,117 checks (seed 1)
   * - ``make netlist-rtl`` at 8 and at 4 sets
     - 5354bef
     - passes, seeds 1 to 300 at each
   * - ``make netlist-rtl`` and ``make netlist-rtl-alias`` with
       ``NETLIST_SETS`` of 1, 2, 4 and 8
     - 7a4af5a
     - pass, seeds 1 to 100 of each at each set count (1,117 checks for
       seed 1 at four sets). Before 7a4af5a the alias run failed at four
       sets with 66 errors, and the plain run at two and at one set with 47
       and 46 errors.
   * - ``make netlist-synth``
     - 0d0f925
     - 544,188 cells, of which 86,489 flops (11,326 with asynchronous reset),
       and 16 macros. Yosys took 45 minutes with one core at a machine load
       near 15, most of it in abc, and 2.0 GB.
   * - ``make netlist-cells``
     - netlist of 0d0f925
     - passes: 4,774 checks
   * - ``make netlist-reset``
     - netlist of 0d0f925
     - passes: the ports open 7 cycles after release, and no control output
       is unknown in any of them
   * - ``make netlist-test``
     - netlist of 0d0f925
     - passes with 24 requests per class (seed 1): all 11,947 cycles equal
       to the RTL run and 106 of 106 responses equal to the reference model's.
       With 8 requests per class it passes in 4,662 cycles with 35 of 35
       responses.

The netlist of 8da2623 failed the replay with 8 requests per class. In cycle
1,331 it drove ``axi_ar_valid`` unknown where the RTL run has 0. The unknown
came from ``miss_page_q`` of the bias table unit, which had no reset and was
loaded in every cycle from the head of the miss queue, so the fill decision
compared a new head with a page never written since reset. The compare now
also needs ``miss_valid_q``, a reset copy of the head's valid, and the page is
loaded only with a valid head.

The 256-set netlist of 5159965 had 477,759 cells, 75,381 flops and 116
macros, and its reset test passed. The present netlist is larger because its
arrays are flops and the reply storage has been added since.

The replay was shown to fail against a stand-in for the netlist whose outputs
are left open: every cycle after reset differed from the RTL run and no
response was checked. The reset check was shown to fail on a copy of the
4-set netlist in which ``irq`` is driven from an open data input (unknown in 7
of 7 cycles), as it was on the 256-set netlist. ``make netlist-verilator`` was
not run on this netlist, and a routed netlist has not been simulated.
