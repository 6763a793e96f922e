# Nottoway-ACC

Nottoway-ACC is a coherent accelerator cache in SystemVerilog. It sits between
the compute clusters, the card's HBM controller and a coherent host link, and
it combines atomics to one word inside the cache: atomics that meet on a word
in one cycle are merged by a segmented parallel prefix over map composition,
and every requester still gets its own old value. The large build holds 4 MiB
in 16 banks with eight 512-bit ports, and the small build holds 512 KiB in 4
banks with four ports. Both come from one `ntw_top` with a configuration
parameter (`rtl/builds/ntw_large.sv`, `rtl/builds/ntw_small.sv`).

```
          clusters: request and response ports
                    |           ^
          +-------------------------------+
          | ntw_req_port x ports          |
          +-------------------------------+
                    |           ^
          +------------------+  |
          | ntw_bank_router  |  |
          +------------------+  |
                    |           |
          +-------------------------------+
          | ntw_bank x banks              |
          | tags, data, combine, ALU,     |
          | MSHRs, replay, eviction       |
          +-------------------------------+
             |            |           |
   +----------------+ +----------------+ +------------------+
   | ntw_devmem_port| | ntw_host_agent |-| ntw_bias_tracker |
   +----------------+ +----------------+ +------------------+
             |            |
        AXI4 to HBM    host link          ntw_ctrl: APB4
```

## Features

* Request ports (`ntw_req_port`) with valid/ready request and response
  channels, 512-bit data, byte enables, line READ and WRITE, and 32- and 64-bit
  atomics (LOAD, STORE, SWAP, ADD, AND, OR, XOR, SMIN, SMAX, UMIN, UMAX, CAS,
  FADD). Misaligned atomics, 64-bit FADD and unknown opcodes are answered
  ERROR at the port. Responses return by tag.
* Bank router (`ntw_bank_router`, `ntw_bank_queue`) with an XOR bank hash,
  credits, per-bank queues taking two entries per cycle, and grouping of
  same-word atomics that arrive in one cycle.
* Bank pipeline (`ntw_bank` with `ntw_bank_issue`, `ntw_bank_lookup`,
  `ntw_bank_data`, `ntw_bank_reply`, `ntw_bank_walker`): eight stages,
  issue-time reservations, cancel and in-order reissue when a set or the
  eviction buffer is full, same-cycle bypass of new MSHRs and victims.
  Replies wait in a lane of ten word entries per port, and READ lines in 16
  line slots that the bank's lanes share, of which one port may hold six.
* Tag pipeline (`ntw_tag_pipe`) with MESI states for host-memory lines and
  bias states for device-memory lines, tree pseudo-LRU, SECDED on every way and
  the invalidating sweep after reset.
* Data array (`ntw_data_array`) of four single-port sub-arrays with SECDED per
  64 bits, poison by a reserved check pattern and a write buffer with
  forwarding.
* Combining unit (`ntw_combine`, `ntw_map_*`): segmented Ladner-Fischer
  prefix, eight wide, for the add and store, Boolean, signed and unsigned
  clamp and load families. A group is combined whole and split only at
  segment boundaries, and a group of S segments takes S consecutive ALU
  cycles reserved at issue, so a hot word of one family runs at one group per
  cycle. Atomic ALU (`ntw_atomic_alu`, `ntw_fp32_add`) with forwarding on a
  hot word, CAS and round-to-nearest-even FP32 add.
* MSHR file (`ntw_mshr`, `ntw_mshr_replay`, `ntw_mshr_chain`): 24 MSHRs per
  bank, merged misses, per-word chains of composed maps in a pool of 32 word
  maps, a 32-entry combining buffer applied by the fill pass, and a 32-entry
  replay buffer with in-order parking, replay at fill priority and re-arm
  with UPGRADE or RD_OWN. Reads that reach a read miss before any write or
  atomic are answered by its fill pass, two per port, and atomics behind them
  join the chain, which a shared fill applies after its UPGRADE. Replies of a
  fill pass or a replay whose port has no word entry, line slot or line share
  in its response lane wait in a reply store with a slot per replay entry and
  per MSHR, so a port that holds its
  responses holds neither the fill, nor a snoop held in the MSHR, nor the
  other ports' requests to the line. An MSHR takes no parked request after its
  first fill pass, which bounds its lifetime from allocation. A request that
  hits a range-flushed line whose writeback is still in the eviction buffer
  parks in an MSHR on the line's way until the buffer releases it.
* Eviction and writeback buffer (`ntw_evict_wb`): 12 entries per bank, one
  outstanding device write per line, snoops answered from the buffer.
* Host coherence agent (`ntw_host_agent`): RD_SHARED, RD_OWN and UPGRADE on
  the request channel, WRITEBACK (with the keep flag of a range flush) on a
  writeback channel of its own, grants and WB_ACK on separate channels, and
  snoop routing with pipelined bias checks for device-memory lines, answered
  by snoop ID in any order.
* Bias tracker (`ntw_bias_tracker` with `ntw_bias_lookup`, `ntw_bias_table`,
  `ntw_bias_snoop_reads` and `ntw_bias_walker`): one cache copy of the
  page bias table per manager group, snoop table reads ahead of miss reads
  (sixteen in flight), host-to-device flips that acquire each line once and
  abort on any loss or snoop before a one-cycle commit, a walk that converts
  the page's tags after the commit, and device-to-host flips by command or by
  a snoop to a device-bias page, which is answered from the line's own state.
  Up to 64 snoop-started pages are recorded and walked in turn. Each bank's
  walker holds a command flip's acquisition apart from its line operations, so
  a walk never waits for a host grant.
* Device memory ports (`ntw_devmem_port`): four 512-bit AXI4 managers in the
  large build and one in the small build, 48 reads in flight each.
* Control (`ntw_ctrl`, `ntw_ctrl_log`, `ntw_ctrl_counters`): APB4 registers for
  range flush and invalidate, bias flips, an error log with interrupt, and
  counters with histograms of combine depth. The register header is
  `sw/ntw_regs.h`.

`dv/known_issues.txt` lists every test that does not yet pass and every check
that is not yet in place, each with its reason.

## Documents

* `doc/interface.rst`: ports, operations, ordering, host link, AXI4, register
  map, errors and reset, written to verify from.
* `doc/architecture.rst`: units, bank pipeline and builds.
* `doc/design_review.rst`: faults found in the architecture, their fixes and
  the tests that cover them.
* `doc/protocol_models.rst`: the Rumur models of the host protocol and of the
  bank pipeline, and what they found.
* `doc/formal.rst`: the SymbiYosys proofs.
* `doc/coverage.rst`: line, branch and cover-point coverage.
* `doc/implementation.rst`: the OpenROAD flow setup and unit timing.

## Building and testing

The tools are Verilator, slang, Yosys with its slang front end, SymbiYosys,
Python 3 and, for the protocol models, Rumur (Debian package `rumur`). The FP32
test vectors were generated with the PyPI package `softfloatpy` and are
committed with their generator (`dv/tests/cases/gen_fp32_add_vectors.py`).

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds |
| `make test` | Every unit and top-level test listed in `dv/**/tests.list` (`COVERAGE=1` runs them on line and branch coverage builds under `build/cov/`) |
| `make elab` | Yosys elaboration of both builds, checking for latches, loops and undriven or multiply driven nets |
| `make mutants` | The drawn one-line faults of `dv/mutants/mutants.tsv` (35 rows, deliberate test bugs; a row whose line has changed reports GONE), each on a copy of the tree (`MUTANT_IDS=M03,M07` picks rows) |
| `make coverage` | Line, branch and cover-point figures for `rtl/`, per unit and in total, from the coverage files of the last `make test COVERAGE=1` |
| `make formal` | The SymbiYosys proofs and the simulation runs of their checkers |
| `make model` | The Rumur models (outside CI) |
| `make synth` | The OpenROAD flow's synthesis of each distinct unit of both builds once, with the bank split at its instances, sized and timed at its ports, and the whole block timed from its glue and the units' timing models (outside CI) |
| `make pnr` | Layout unit by unit (`make pnr-<build>@<unit>` for one unit, with the build's configuration, or `make pnr-<unit>` at the unit's reduced size, whose synthesis alone runs as `make pnr-synth-<unit>`) (outside CI) |
| `make netlist` | Gate-level tests of `ntw_top` at a reduced configuration: reset from X in Icarus, and reads and writes against the reference model in Verilator on the RTL replayed on the netlist in Icarus (`make netlist-synth` first, outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test
COVERAGE=1` followed by `make coverage`, `make mutants` and `make formal`. The
suite thus runs once, on the coverage builds. Each step writes its log to
`build/ci/`, which is printed when the step ends with the step's wall time, the
processor time of its processes and the load average. A failed step, a step
that did not finish or a missing tool fails the run once every step has ended.
`make test` fails on a test that fails outside `dv/known_issues.txt`, and `make
coverage` fails on a failed test, a missing coverage file, an unparsed report
line, an exclusion without a reason or matching nothing, an unhit cover point
or a figure under 90% (`doc/coverage.rst`).

Every step starts at once, with job counts taken from `nproc`. The test step
and the proofs run at normal priority, because both have time limits. Lint,
elaboration and the mutants have none and run at `nice` 10, so they take the
cores that the tests and the proofs leave idle. The large top-level build sets
the length of the run (its tests can start only when it is made), so it gets all
cores but two, and the small and model builds get two each. The large
elaboration peaks above 10 GB, so it waits until the large top-level build is
made. Below four cores the proofs run after the other steps.

The test runner makes each shared build once, before the tests that use it, and
starts the tests with the longest time limits first. Verilator builds do not go
through ccache, because its cached objects met Verilator's precompiled headers
as invalid in a rebuild of the host agent bench.

### CI time

A run of the earlier `.ci/run` on a clean clone with 8 cores (shared with other
builds) took 2,561 s. It ran `make test` (1,660 s) beside `make lint`
(361 s), then `make elab` (763 s), `make mutants` (901 s) and `make formal`
(842 s) side by side. The test step was set by the large top-level build
(1,226 s, of which 403 s were Verilator's own conversion and 770 s the C++
compile) and then by the large tests (434 s), the longest of which is
`top_large_hot_range_race` at about 430 s. Verilator joins the C++ files of a
build into one unit per build job by default, and the unit that held the
testbench took 12.5 minutes to compile where the other three took 6.4, so the
build waited on it alone for six minutes. The top-level builds now compile in
32 groups.

The steps and builds below were measured on their own, at load averages of 13
to 22 on the shared machine, so their wall times are long.

| Step | Processor time | Wall time | Peak memory |
|---|---|---|---|
| Verilator lint, large build | 160 s | 324 s | 1.9 GB |
| Verilator lint, small build | 25 s | 52 s | 0.4 GB |
| slang, large and small builds | under 1 s each | 1.1 s and 0.5 s | 57 MB |
| Yosys elaboration, small build | 83 s | 219 s | 2.4 GB |
| Yosys elaboration, large build, stopped in `opt_clean` | 265 s | 701 s | 10.4 GB |
| Large top-level coverage build, 32 groups, 3 jobs | 1,396 s | 2,058 s | 2.7 GB |
| Small top-level coverage build, one group per job, 2 jobs | 703 s | 1,379 s | 1.8 GB |
| Bank unit bench, plain build at `-Os` / `-O1` / `-O0` | 184 / 136 / 83 s | 370 / 307 / 237 s | 0.8 GB |
| Bank unit bench, coverage build at `-Os` | 162 s | 216 s | 0.6 GB |
| `make test COVERAGE=1`, whole suite with its builds, run by area at 2 jobs | 6,325 s | 79 minutes with the builds beside the unit tests | 2.7 GB |
| Small top-level plain build, 2 jobs, its 144 C++ files compiled one by one, at a load average near 8 | 477 s | 279 s | 0.7 GB |
| Three bank mutants at `-O0` (`MUTANT_IDS=M03,M07,M31`, 2 jobs), all killed | 241 s | 409 s | |

slang takes about a second, so lint and elaboration gain nothing from sharing
one elaboration. In the small build's elaboration, Yosys's `check` and
`opt_clean` take 58% of the time, and the large one had spent 700 s without
finishing `opt_clean`. A coverage build takes about the processor time of a
plain one, and the tests run about as long on it, so the suite runs once, on
the coverage builds. The bank bench is built once for the tests and once for
each of its 14 mutants, and its tests run for about a second, so it is now
compiled at `-O0` (its tests run about seven times slower, at 1 to 4 s each).

From these figures the run on 8 cores is expected to take about 30 minutes
(1,700 to 1,900 s). `.ci/run` on a clean clone of 09de65f with an empty HOME
took 1,258 s on 8 cores with no other build running: `make test COVERAGE=1`
1,149 s, `make coverage` 6 s, `make formal` 894 s, `make mutants` 1,123 s,
`make lint` 946 s (at lower priority) and `make elab` 312 s, all started
together. An earlier run, on aa42aab with a synthesis run and two top-level
builds beside it, took 1,640 s. The large coverage build takes
about 1,400 s of processor time, or about 500 s on six jobs after Verilator's
own conversion (about 160 s of one core), and `top_large_hot_range_race` then
runs for about 520 s. It took 434 s in the last plain CI run, and the small
build's version takes 1.21 times as long on the coverage build (169 s against
140 s, run one after the other at a load average near 7). The proofs, the mutants and elaboration share the
same window. The bank proofs of `make formal` (four ownership
tasks, six witness tasks, four progress witness tasks and six progress tasks) took from 2 to 12 minutes
each when run alone at a load average near 30, and fit in it if they start
first among the proofs. All
steps together take about 12,700 s of processor time (the suite 6,325 s, the
mutants about 2,200 s, the proofs about 3,300 s with the bank proofs, lint and
elaboration about 900 s), so on 2 cores the run is expected to take about 106
minutes, inside the 120-minute limit.

## Measured results

Targets are the requirements' figures. Results are from `make test` on both
builds unless another target is named. The test that measured a figure is named
in its row.

| Measurement | Target | Large | Small |
|---|---|---|---|
| Hot word on a device-bias line, ADD64 / Boolean / signed clamp / unsigned clamp (`top_*_hot_add`, `_boolean`, `_sclamp`, `_uclamp`) | at least 7.5 completions per cycle (large) | 8.00 / 8.00 / 8.00 / 8.00 | 4.00 each (no target) |
| The same on a host line held M (`top_*_hot_*_m`) | at least 7.5 (large) | 8.00 / 8.00 / 8.00 / 8.00 | 4.00 each (no target) |
| Hot word, mixed families and 32-bit two-lane streams (`top_*_hot_mixed_lanes`) | printed | mixed 1.32, two-lane ADD32 8.00, two-lane mixed 1.31 | 1.27, 4.00, 1.27 |
| Old values and final value fit one serial order per word | every run | passes | passes |
| 64 atomics to one word across a miss (`top_*_chain_classes`): cold host line / host line held S / cold host-bias line / device-bias line | printed | 0.28 / 0.24 / 0.16 / 0.52 | 0.21 / 0.22 / 0.17 / 0.50 |
| Uniform random hits (`top_*_perf_hits`) | at least 90% of port bandwidth | 97.5% | 91.4% |
| Device memory reads at 100 ns, four streams on four managers (`top_*_perf_devmem`) | at least 90% of the AXI4 ports | 96.3% | 100% |
| Host reads at 500 ns (`top_*_perf_host`) | at least 85% of 16 GB/s | 100% | 50% of 16 GB/s at the 8 GB/s link (no target) |
| Device reads over a dirty cache (`top_*_perf_dirty_device`) | at least 90% | 96.6% | 100% |
| Host reads over a dirty cache (`top_*_perf_dirty_host`) | at least 85% of 16 GB/s | 100% | 35.8% of 16 GB/s at the 8 GB/s link (no target) |
| Slowest snoop with a host-to-device flip in progress (`top_*_flip_snoop`, `_flip_snoop_starve`, `_flip_abort_traffic`) | 2,574 cycles (large), 2,582 (small) | 14 | 14 |
| 64 snoops to 64 device-bias pages with a cold bias cache (`top_*_flip_snoop_table_reads`) | 2,574 cycles (large), 2,582 (small), 64 table reads ahead | 155 cycles, 64 reads ahead | 156 cycles, 64 reads ahead |
| Flip to device bias under a host that keeps a snoop to the page (`top_*_flip_abort_traffic`) | ends ABORTED | ABORTED after 42 cycles | ABORTED after 42 cycles |
| Device memory port alone, `mem_devmem_port` | 0.90 read beats per cycle | 1.00 | |
| Reply storage of one large bank, `make syn-unit-ntw_large@ntw_bank_reply` (6c21801 before, f4b77cf after) | sized to the traffic | 15,276 flops and 208,346 cells, from 42,048 flops and 234,559 cells with ten full lines per port; +853.8 ps at WC | not run |
| Line and branch coverage of `rtl/` and the cover points, `make coverage` after `make test COVERAGE=1` over the whole suite, as `.ci/run` runs them (source 09de65f) | 90% of lines and of branches, every cover point hit | 99.0% of lines (851/860) and 99.3% of branches (1,390/1,400) over both builds and the unit tests, every cover point hit, every unit at 95.0% or more (`doc/coverage.rst`) | counted with the large build |
| Protocol models, `make model` | pass | the message model passes at 1,561,774 states with the flip abort, the one-step commit, device-bias snoops answered from the line and the split host link; the pipeline model passes at 2,241,276 states | |
| Clock, `make syn-unit-<build>@<run>` and `make syn-bank-<build>` before placement, drivers sized; the whole blocks (`make syn-block-<build>`) are not timed, so each build gives its worst unit; large bank on ac70bc1, bias tracker on a1272b9, host agent and manager 1 on b283a57, other large units on 17c06c8; small units on 6c21801 (small bank 69b3f4e, bias tracker a1272b9) | 320 MHz at the slow corner | worst unit run: the bank from its parts meets it by 21.2 ps at WC, with a hold slack of 1.4 ps at BC (`make syn-bank-glue-ntw_large` with its parts from `make syn-part-ntw_large@<part>`); bias tracker (+138.9 ps on a1272b9, `make syn-unit-ntw_large@ntw_bias_tracker`), device memory manager 1 (+933.9 ps), host agent (+488.2 ps), request port (+805.6 ps), device memory port (+929.4 ps) and control block (+625.6 ps) meet it; router not run; see `doc/implementation.rst` | worst unit: the bank split at its parts, whose glue met it by 43.2 ps with the glue not sized (`make syn-bank-glue-ntw_small` on 69b3f4e) while its walker part missed its port budgets by 49.7 ps, which the split run now accepts only if the same paths meet the clock inside the bank; the small bank from its parts fails it by 197.1 ps on 041d980, where its MSHR part misses by 142.3 ps (`make syn-bank-ntw_small`); request port (+961.2 ps), device memory port (+929.4 ps), control block (+647.3 ps), host agent (+620.6 ps), router (+511.7 ps) and bias tracker (+453.0 ps on a1272b9) meet it |

The device memory streams were moved so that each of the four sits on its own
AXI4 manager at every step; before that, all four shared one manager at each
step and measured 81.9% and 86.8%.

### Layout

Two units at reduced sizes pass their layouts (`make pnr-ntw_atomic_alu`
and `make pnr-ntw_combine`), and `make pnr` as a whole has not. Pass means every net routed, no router DRC
violation and no negative setup or hold slack at WC and BC at 3.125 ns, with
separate minimum and maximum delays on every port. In layout the input delays
start at the clock of the unit's earliest clock tree sink, which removed the
hold failures of the input paths (Implementation, Layout unit by unit). What
stops every run now is detailed routing, which grows by about 1.5 GB for each
tenth of a 20,000-cell unit routed and cannot finish inside the 6 GB limit of
a layout run on this machine. The ALU and `ntw_combine` are therefore laid out
at narrower words and fewer inputs.

| Unit (`make` target, source) | Size laid out | Cells | Area | Utilization | Setup / hold slack (routed, extracted) | Result |
|---|---|---|---|---|---|---|
| Atomic ALU (`make pnr-ntw_atomic_alu`, 30b1f37) | 32-bit word and 2 inputs, because of the routing memory | 4,796 | 611 um² | 43% | WC 1,016.5 / 94.9 ps, BC 1,631.4 / 48.1 ps | passes: every net routed, no DRC violation |
| Combining unit (`make pnr-ntw_combine`, 30b1f37) | 4-bit word (the proof width) and 4 inputs, because of the routing memory | 4,817 | 626 um² | 41% | WC 349.4 / 87.6 ps, BC 804.8 / 44.8 ps | passes: every net routed, no DRC violation |
| Atomic ALU (`make pnr-ntw_atomic_alu` at `Width 64`, 47e280d) | full, 64-bit word | 21,774 placed | 2,666 um² | 42% | 217.7 / 41.5 ps after global routing, flow report | no hold violation after clock tree synthesis or global routing; detailed routing stopped by hand past 30% of its first pass, at 4.7 GB and rising |
| Device memory port, both builds (`make pnr-ntw_large@ntw_devmem_port`, 8537038) | full | 9,122 after synthesis | 1,649 um² | 4% | 256.6 / 43.0 ps after global routing, flow report | no hold violation after clock tree synthesis or global routing; detailed routing ran out of its 6 GB limit at the start of its first pass |
| Small request port (`make pnr-ntw_small@ntw_req_port`, 8537038) | full | 10,150 after synthesis | 1,739 um² | 12% | 710.4 / 49.4 ps after global routing, flow report | no hold violation after clock tree synthesis or global routing; detailed routing ran out of its 6 GB limit past 10% of its first pass (3.3 GB at 10%) |
| Combining unit (`make pnr-ntw_combine` at `Width 16`, 47e280d) | 16-bit word | not recorded | 3,394 um² | 41% | no hold violation after clock tree synthesis or global routing | stopped in the pin access of detailed routing, because it would meet the same memory limit |
| Router (`make pnr-ntw_bank_router`, d598b45) | 2 ports, 2 banks, 2 queue entries (`CfgReducedQueue`) | 29,689 after synthesis | 4,013 um² | 42% | WC 504.2 / 46.3 ps after global routing, flow report | no hold violation after clock tree synthesis or global routing; detailed routing ran out of its 6 GB limit in its first pass (3.3 GB at 10%, 5.8 GB peak), so no routed net count, DRC count or routed slack |

The control block (small build), the large request port, the small tag pipe,
and the data array, MSHR with its replay buffer, host agent and bias tracker at
their reduced configuration are in `NTW_PNR_UNITS` but were not run. The
reduced configuration (`CfgReduced` in `syn/ntw_pnr_pkg.sv`) takes 2 ports, 2
banks, 4 ways, 256 sets, 8 MSHRs, 8 replay and combining-buffer entries, 4
write-back entries, one AXI4 manager with 16 reads, 4 queue entries and 512
bias entries with one copy, at 64-bit words, because each of these units is
past 40,000 cells in both builds (the large router had 952,385 cells). The
router takes 2 queue entries (`CfgReducedQueue`) and is the smallest of them.
At the memory rate above,
only a unit of up to about 8,000 cells routes inside 6 GB, and at these sizes
the units still have 29,689 (router) to 82,620 (bias tracker) cells at
synthesis, because their 512-bit line paths do not shrink with the
configuration (`make pnr-synth-<unit>`, Implementation, Reduced sizes).

### Netlist

`make netlist` tests the flow's synthesized netlist of `ntw_top` at
`CfgNetlist`, which is `CfgFormal` (2 ports, 1 bank, 2 ways, 4 sets, 2 MSHRs
and 1 AXI4 manager, in `dv/netlist/ntw_netlist_pkg.sv`). The reset test runs
in Icarus from X and checks every valid, ready and interrupt output from the
first cycle after reset. For the read and write test the bench runs on the RTL
in Verilator against the reference model of the top-level testbench and
records every cycle's inputs and outputs (`make netlist-rtl`, `make
netlist-vectors`), and Icarus replays the inputs on the netlist from X (`make
netlist-test`), because Verilator needed 10.9 GB for the flattened netlist of
the earlier 256-set configuration. Icarus needs more than 5 GB for this
netlist with the platform's cell models, so it runs a copy in which every cell
is replaced by its Liberty function (`make netlist-cells`, which also checks
each model against the platform's), in 1.5 minutes and 2.8 GB of compile.

| Target | Source | Result |
|---|---|---|
| `make netlist-rtl` | 4ab947f | passes, 1,117 checks (seed 1, 24 requests per class) |
| `make netlist-rtl` at 8 sets | 5354bef | passes, seeds 1 to 300 |
| `make netlist-rtl` and `make netlist-rtl-alias` at `NETLIST_SETS` of 1, 2, 4 and 8 | 7a4af5a | pass, seeds 1 to 100 of each (before 7a4af5a the alias run failed at 4 sets with 66 errors) |
| `make netlist-synth` | 0d0f925 | 544,188 cells, of which 86,489 flops, and 16 `fakeregfile_128x64` macros, in 45 minutes with one core at a machine load near 15 |
| `make netlist-cells` | netlist of 0d0f925 | passes: the models of the cell types used agree with the platform's models (4,774 checks) |
| `make netlist-reset` | netlist of 0d0f925 | passes: the ports open 7 cycles after release, and no control output is unknown before |
| `make netlist-test` | netlist of 0d0f925 | passes: 11,947 cycles equal to the RTL run and 106 of 106 responses equal to the reference model's (24 requests per class, seed 1), and 4,662 cycles and 35 of 35 responses with 8 requests per class; the netlist of 8da2623 had driven `axi_ar_valid` unknown in cycle 1,331, from the bias table unit's `miss_page_q`, which had no reset and was compared before it was written |

A line's tag holds every line address bit above the build's set index, so at
4 sets it is 40 bits wide, and `make netlist-rtl-alias` places the lines of a
set index 4 sets apart so that they differ only above the set count.
`NETLIST_SETS` sets the set count of the RTL bench, while the netlist stays at
4 sets. The netlist of 0d0f925 predates the wider tag. It is larger than the
477,759 cells of the 256-set netlist on 5159965, because at 4 sets the data
and tag arrays are flops instead of macros and the reply storage has been
added since.

Not yet measured: the large router and both whole blocks (`make synth`), and
the layouts of the units listed as `pnr_*` in `dv/known_issues.txt` (`make
pnr`).

Open faults: two tests of the suite fail and are listed, `bank_seven_reads`
(a seventh read of one port to a missing line parks, and the atomics behind it
then park too) and `top_small_reset_traffic` on the coverage build of `make
test COVERAGE=1` (the bank ownership checker fires after the reset in
mid-traffic, cause not found). The weaknesses found by reading, by probes or by the proofs (a
flip time through a marked MSHR not derived against the stated one, and the
others) are listed in `dv/known_issues.txt`.

`make seeds`, which CI does not run, runs the top-level tests `maint_traffic`,
`hot_range_race`, `random` and `backpressure` with 20 seeds each on both builds
(160 runs). The seeds are listed in `dv/top/top.mk`, and none of them is a seed
of the suite. The target prints one line per run and a closing count of passes
and failures, and it fails when a run fails, crashes, times out or leaves no
result. On 6c21801 the small build passed all 80 of its runs, and on 5354bef
the large build passed all 80 (seed 211 of `maint_traffic` among them, which
had failed on 54a32d9 on a WRITEBACK that the host model refused and is the
suite test `top_large_maint_traffic_s211`). No run reported a data error. A large run
made 299,577 to 386,397 checks in `maint_traffic`, about 431,000 in
`hot_range_race`, about 26,000 in `random` and about 20,000 in `backpressure`. The earlier `maint_traffic` data error of
the large build (seed 41, before the fix for a second copy of a range-flushed
line) is therefore closed by this sweep and no longer listed, although the
sweep does not show which fault caused it.
