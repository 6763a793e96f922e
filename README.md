# Nottoway-ACC

Nottoway-ACC is a coherent accelerator cache in SystemVerilog. It sits between
the compute clusters, the card's HBM controller and a coherent host link, and
it combines atomics to one word inside the cache. Atomics that meet on a word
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
  `ntw_bank_data`, `ntw_bank_reply` and `ntw_bank_walker`) of eight stages,
  with reservations at issue, cancel and in-order reissue when a set or the
  eviction buffer is full, and same-cycle bypass of new MSHRs and victims.
  Replies wait in a lane of ten word entries per port, and READ lines in 16
  line slots shared by the bank's lanes, of which one port may hold six.
* Tag pipeline (`ntw_tag_pipe`) with MESI states for host-memory lines and
  bias states for device-memory lines, tree pseudo-LRU, SECDED on every way and
  an invalidating sweep after reset.
* Data array (`ntw_data_array`) of four single-port sub-arrays with SECDED per
  64 bits, poison by a reserved check pattern and a write buffer with
  forwarding.
* Combining unit (`ntw_combine`, `ntw_map_*`), a segmented Ladner-Fischer
  prefix eight wide for the add and store, Boolean, signed and unsigned clamp
  and load families. A group is combined whole and split only at segment
  boundaries. A group of S segments takes S consecutive ALU cycles reserved at
  issue, so a hot word of one family runs at one group per cycle.
* Atomic ALU (`ntw_atomic_alu`, `ntw_fp32_add`) with forwarding on a hot word,
  CAS and round-to-nearest-even FP32 add.
* MSHR file (`ntw_mshr`, `ntw_mshr_replay`, `ntw_mshr_chain`) with 24 MSHRs
  per bank, merged misses, per-word chains of composed maps in a pool of 32
  word maps, a 32-entry combining buffer applied by the fill pass, and a
  32-entry replay buffer with in-order parking, replay at fill priority and
  re-arm with UPGRADE or RD_OWN. Up to six reads per port that reach a read
  miss before any write or atomic are answered by its fill pass, and atomics
  behind them join the chain. Replies of a fill pass or replay whose port has
  no room in its response lane wait in a reply store, so a port that holds its
  responses never holds the fill, a held snoop or the other ports. An MSHR
  takes no parked request after its first fill pass, which bounds its
  lifetime from allocation.
* Eviction and writeback buffer (`ntw_evict_wb`) of 12 entries per bank, with
  one outstanding device write per line and snoops answered from the buffer.
  A request that hits a range-flushed line still in the buffer parks in an
  MSHR until the buffer releases the line.
* Host coherence agent (`ntw_host_agent`) with RD_SHARED, RD_OWN and UPGRADE
  on the request channel, WRITEBACK (with the keep flag of a range flush) on a
  writeback channel of its own, grants and WB_ACK on separate channels, and
  snoop routing with pipelined bias checks for device-memory lines, answered
  by snoop ID in any order.
* Bias tracker (`ntw_bias_tracker` with `ntw_bias_lookup`, `ntw_bias_table`,
  `ntw_bias_snoop_reads` and `ntw_bias_walker`) with one cache copy of the
  page bias table per manager group and snoop table reads ahead of miss reads
  (sixteen in flight). A host-to-device flip acquires each line once, aborts
  on any loss or snoop before a one-cycle commit, and then converts the
  page's tags in a walk. A device-to-host flip is started by command or by a
  snoop to a device-bias page, which is answered from the line's own state.
  Up to 64 snoop-started pages are recorded and walked in turn. A flip's
  table read that returns an error is made once more; one that fails (user
  = 1, or a second error) ends the flip without a table write, and a flip to
  host bias then leaves its page owed host bias (four table lines of owed
  pages) until a write of its line succeeds. A bias check whose table read
  fails records its page for a walk that gives up only DC and DD lines.
* Device memory ports (`ntw_devmem_port`), four 512-bit AXI4 managers in the
  large build and one in the small build, each with 48 reads in flight.
* Control (`ntw_ctrl`, `ntw_ctrl_log`, `ntw_ctrl_counters`) with APB4
  registers for range flush and invalidate, bias flips, an error log with
  interrupt, and counters with histograms of combine depth. The register
  header is `sw/ntw_regs.h`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, operations, ordering, host link, AXI4, register map, errors and reset |
| `doc/architecture.rst` | Units, bank pipeline and builds |
| `doc/design_review.rst` | Faults found in the architecture, their fixes and the tests that cover them |
| `doc/protocol_models.rst` | Rumur models of the host protocol and of the bank pipeline |
| `doc/formal.rst` | SymbiYosys proofs |
| `doc/coverage.rst` | Line, branch and cover-point coverage |
| `doc/implementation.rst` | OpenROAD flow, synthesis and layout figures, gate-level test |

`dv/known_issues.txt` lists every test that does not pass yet, every check that
is not in place and every target that is not met, one line and a reason each.

## Building and testing

The tools are Verilator, slang, Yosys with its slang front end, SymbiYosys,
Icarus Verilog, Python 3, the OpenROAD flow with the ASAP7 platform
(`FLOW_HOME`) and, for the protocol models, Rumur (Debian package `rumur`).
The FP32 test vectors were generated with the PyPI package `softfloatpy` and
are committed with their generator (`dv/tests/cases/gen_fp32_add_vectors.py`).

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds |
| `make elab` | Yosys elaboration of both builds, checking for latches, loops and undriven or multiply driven nets |
| `make test` | Every unit and top-level test of `dv/**/tests.list` (`COVERAGE=1` runs them on line and branch coverage builds under `build/cov/`) |
| `make coverage` | Line, branch and cover-point figures of `rtl/`, per unit and in total, from the last `make test COVERAGE=1` |
| `make mutants` | The one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree against its test (`MUTANT_IDS=M03,M07` picks rows) |
| `make formal` | The SymbiYosys proofs and the simulation runs of their checkers |
| `make model` | The Rumur models (outside CI) |
| `make seeds` | `maint_traffic`, `hot_range_race`, `random` and `backpressure` with 20 seeds each on both builds (outside CI); `make seeds-coverage` runs them on the coverage builds and `make seeds-reset` runs `reset_traffic` on 20 seeds of both, plain and coverage |
| `make synth` | Synthesis of each distinct unit of both builds, the bank split at its instances, each timed at its ports, and the whole blocks timed from the units' models (outside CI) |
| `make pnr` | Layout unit by unit (`make pnr-<build>@<unit>` for one unit in a build's configuration, `make pnr-<unit>` at the unit's layout size) (outside CI) |
| `make netlist` | Gate-level tests of `ntw_top` at a reduced configuration (`make netlist-synth` first, outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test
COVERAGE=1`, `make coverage`, `make mutants` and `make formal`, so the suite
runs once, on the coverage builds. A failed step, a step that did not finish
or a missing tool fails the run. `make test` fails on any failing test not
named in `dv/known_issues.txt`. `make coverage` fails on a failed test, a
missing coverage file, an unparsed report line, an exclusion without a reason
or matching nothing, an unhit cover point or a figure under 90%.

## Measured results

Targets are the requirements' figures. Every `make test` figure is printed by
the test named in its row, on both builds.

| Measurement (make target, test) | Target | Large | Small |
|---|---|---|---|
| Hot word on a device-bias line, ADD64 / Boolean / signed clamp / unsigned clamp (`make test`, `top_*_hot_add`, `_boolean`, `_sclamp`, `_uclamp`) | at least 7.5 completions per cycle (large) | 8.00 / 8.00 / 8.00 / 8.00 | 4.00 each (no target) |
| The same on a host line held M (`make test`, `top_*_hot_*_m`) | at least 7.5 (large) | 8.00 / 8.00 / 8.00 / 8.00 | 4.00 each (no target) |
| Hot word, mixed families and 32-bit two-lane streams (`make test`, `top_*_hot_mixed_lanes`) | printed | mixed 1.32, two-lane ADD32 8.00, two-lane mixed 1.31 | 1.27, 4.00, 1.27 |
| Old values and final value fit one serial order per word (`make test`, hot-word tests) | every run | passes | passes |
| 64 atomics to one word across a miss, cold host line / host line held S / cold host-bias line / device-bias line (`make test`, `top_*_chain_classes`) | printed | 0.28 / 0.24 / 0.16 / 0.52 | 0.21 / 0.22 / 0.17 / 0.50 |
| Uniform random READ hits over 256 lines (large 512) (`make test`, `top_*_perf_hits`) | at least 90% of port bandwidth | 97.5% (abeded4) | 91.4% (seed 27, abeded4) |
| Uniform random WRITE hits with random byte enables over 1,024 lines (`make test`, `top_*_perf_write_hits`) | at least 90% of port bandwidth | 97.5% (seed 32, abeded4) | missed, 88.0% at seed 32 (abeded4; 87.2% to 89.6% over seeds 32 to 35 on 6b7e334), because a WRITE hit takes its data sub-array twice (listed in `dv/known_issues.txt`) |
| Uniform random ADD64 hits over the same lines (`make test`, `top_*_perf_write_hits`) | printed | 97.6% (seed 32, abeded4) | 86.9% at seed 32 (abeded4; 86.9% to 89.7% over seeds 32 to 35 on 6b7e334) |
| Device memory reads at 100 ns, one stream per AXI4 manager (`make test`, `top_*_perf_devmem`) | at least 90% of the AXI4 ports | 96.3% | 100% |
| Host reads at 500 ns (`make test`, `top_*_perf_host`) | at least 85% of 16 GB/s | 100% | 50% of 16 GB/s at the 8 GB/s link (no target) |
| Device reads over a dirty cache (`make test`, `top_*_perf_dirty_device`) | at least 90% | 96.6% | 100% |
| Host reads over a dirty cache (`make test`, `top_*_perf_dirty_host`) | at least 85% of 16 GB/s | 100% | 35.8% of 16 GB/s at the 8 GB/s link (no target) |
| Device memory port alone (`make test`, `mem_devmem_port`) | 0.90 read beats per cycle | 1.00 | |
| Slowest snoop with a host-to-device flip in progress (`make test`, `top_*_flip_snoop`, `_flip_snoop_starve`, `_flip_abort_traffic`) | 3,118 cycles (large), 3,126 (small) | 14 | 14 |
| 64 snoops to 64 device-bias pages with a cold bias cache (`make test`, `top_*_flip_snoop_table_reads`) | 3,118 cycles (large), 3,126 (small) | 155 cycles, 64 table reads ahead | 156 cycles, 64 table reads ahead |
| Flip to device bias while the host keeps a snoop to the page (`make test`, `top_*_flip_abort_traffic`) | ends ABORTED | ABORTED after 42 cycles | ABORTED after 42 cycles |
| A flip's table line that answers every read with SLVERR, with a snoop and a READ that need other table lines (`make test`, `top_*_table_read_fails`, 1cade96) | snoop within 3,118 cycles (large), 3,126 (small); flip to host bias within 3,361 / 3,365; a later snoop-started flip's table write within 112,868 / 113,128 | snoop 89, READ 166, flip DONE after 188, later flip written 220 cycles after its snoop | 89, 158, 188, 220 |
| Line and branch coverage of `rtl/` and the cover points (`make test COVERAGE=1` and `make coverage` in `.ci/run`, fa99801) | 90% of lines and of branches, every cover point hit | 98.9% of lines (934/944) and 99.5% of branches (1,463/1,470) over both builds and the unit tests, every cover point hit, every unit at 95.0% or more | counted with the large build |
| Mutants (`make mutants`) | every row killed, at most two waived | 37 rows: 35 killed, M36 and M37 waived in `dv/known_issues.txt` (`.ci/run` on fa99801) | |
| Seed sweep (`make seeds`) | every run passes | 60 of 60 on 2f6b989: maint_traffic, random and backpressure 20 of 20 each; hot_range_race not run to the end | 80 of 80 on 2f6b989 |
| Reset in mid-traffic, 20 seeds (`make seeds-reset`, `make seeds-coverage SEED_TESTS=reset_traffic`) | every run passes | plain 20 of 20 (bbf7523), coverage 20 of 20 (f5d01ff, not run again) | plain 20 of 20 (bbf7523), coverage 20 of 20 (f5d01ff, not run again) |
| Flip to device bias reaching a marked MSHR (`make test`, `top_*_flip_marked_mshr`, `_mark_read_after_fill`) | 8,356 cycles (large), 7,372 (small), plus four host answers | not recorded (the tests run in CI) | 1,062 and 804 cycles from GO |
| Protocol models (`make model`) | pass | message model passes at 1,561,774 states, pipeline model at 2,241,276 states | |
| Clock at synthesis, sized, before placement (`make syn-bank-glue-<build>`, `make syn-bank-<build>`, `make syn-unit-<build>@<unit>`) | 320 MHz at the slow corner | worst unit is the bank from its parts, +21.2 ps WC setup and +1.4 ps BC hold (`make syn-bank-glue-ntw_large`, ac70bc1); its parts ntw_bank_walker (+21.1 ps, c685d4f) and ntw_mshr (+343.1 ps, 2f6b989) meet it (`make syn-part-ntw_large@<part>`), the glue not run with those parts; the bias tracker meets it on 74e4b76 (+282.3 ps, +5.2 ps BC hold, `make syn-unit-ntw_large@ntw_bias_tracker`); every other unit run meets it, the router not run | not known: the bank from its parts missed by 197.1 ps on 041d980 (`make syn-bank-ntw_small`); with registered macro write inputs its part ntw_tag_pipe meets it on 52eba85 and its parts ntw_mshr (+339.0 ps, 2f6b989) and ntw_bank_walker (+94.5 ps, c685d4f) (`make syn-part-ntw_small@<part>`), the glue not run; the bias tracker meets it on 74e4b76 (+269.1 ps, +5.2 ps BC hold, `make syn-unit-ntw_small@ntw_bias_tracker`); every other unit meets it |
| Whole block timed (`make synth`) | 320 MHz at the slow corner | not run | not run |
| Gate-level reset from X in Icarus (`make netlist-reset`, netlist of 4b5d754) | every control output known after reset | passes, ports open 7 cycles after release | |
| Gate-level reads and writes replayed on the netlist (`make netlist-test`, netlist of 4b5d754) | equal to the RTL run and the reference model | 12,411 of 12,411 cycles and 109 of 109 responses equal | |

The figures of every unit and bank part are in `doc/implementation.rst`. The
gate-level tests run at `CfgNetlist` (2 ports, 1 bank, 2 ways, 4 sets, 2
MSHRs, 1 AXI4 manager).

### Layout

A layout passes when every net is routed, the router reports no DRC violation
and no setup or hold slack is negative at WC and BC at 3.125 ns, with separate
minimum and maximum delays on every port. `make pnr` lays out each unit of
`NTW_PNR_UNITS` in `syn/syn.mk` from one flow configuration and one SDC. The
control block and the tag pipe take the small build, where they are under
40,000 cells. The router, data array, MSHR, host agent and bias tracker are
past 40,000 cells in both builds and run at the reduced configuration
`CfgReduced` of `syn/ntw_pnr_pkg.sv` (2 ports, 2 banks, 4 ways, 256 sets, 8
MSHRs, 8 replay and combining-buffer entries, 4 write-back entries, one AXI4
manager, 4 queue entries and 512 bias entries), the router with 2 queue
entries (`CfgReducedQueue`). The ALU and `ntw_combine` are laid out at full
width.

Every flow step runs under a cap on resident memory, a memory cgroup made by
`syn/mem_cap.sh` (`NTW_FLOW_MEMORY`, 20 GB by default). Earlier runs had a
6 GB cap on address space, which stopped detailed routing in every run but
the two reduced-size ones below.

| Unit (make target, commit) | Size laid out | Cells | Area | Utilization | WC setup / hold | BC setup / hold | Result |
|---|---|---|---|---|---|---|---|
| Atomic ALU (`make pnr-ntw_atomic_alu`) | full | | | | | | not routed yet |
| Atomic ALU (`make pnr-ntw_atomic_alu NTW_PNR_PARAMS_ntw_atomic_alu="Width 32 Inputs 2"`, 97c7d4a) | 32-bit word, 2 inputs | 4,799 | 612 um² | 43% | 1,014.9 / 16.6 ps | 1,635.2 / 8.7 ps | passes |
| Combining unit (`make pnr-ntw_combine`) | full | | | | | | not routed yet |
| Combining unit (`make pnr-ntw_combine NTW_PNR_PARAMS_ntw_combine="Width 4 Inputs 4"`, 7ab9859) | 4-bit word, 4 inputs | 4,822 | 627 um² | 41% | 425.0 / 26.1 ps | 847.3 / 14.0 ps | passes (without the margin, on 97c7d4a, BC hold missed by 0.3 ps on a reset removal path) |
| Control block (`make pnr-ntw_small@ntw_ctrl`) | small build | | | | | | not routed: on d9356c0 detailed routing was killed at 90% of its first pass (7.6 GB, 5,791 violations) when the machine ran out of memory |
| Device memory port (`make pnr-ntw_large@ntw_devmem_port`) | full | | | | | | not routed yet (on 8537038 detailed routing ran out of the former address-space cap) |
| Small request port (`make pnr-ntw_small@ntw_req_port`, 97c7d4a) | full | 15,631 | 1,944 um² | 14% | 932.0 / 40.2 ps | 1,095.1 / 17.3 ps | passes, 9.6 GB peak in detailed routing |
| Large request port (`make pnr-ntw_large@ntw_req_port`) | full | | | | | | not routed yet |
| Tag pipe (`make pnr-ntw_small@ntw_tag_pipe`) | small build | | | | | | not routed yet |
| Data array (`make pnr-ntw_data_array`) | `CfgReduced` | | | | | | not routed yet |
| MSHR with its replay buffer (`make pnr-ntw_mshr`) | `CfgReduced` | | | | | | not routed yet |
| Router (`make pnr-ntw_bank_router`) | `CfgReducedQueue` | | | | | | not routed: on d9356c0 detailed routing was killed at 50% of its first pass (8.2 GB, 1,595 violations) when the machine ran out of memory |
| Host agent (`make pnr-ntw_host_agent`) | `CfgReduced` | | | | | | not routed yet |
| Bias tracker (`make pnr-ntw_bias_tracker`) | `CfgReduced` | | | | | | not routed yet |

Slack is after routing and extraction, with recovery and removal checks on,
so it includes the release of each unit's reset at every asynchronous clear
(the worst hold path of the request port and of the combining unit is such a
removal check). The rows at 97c7d4a were laid out with the present constraints
and RTL of their units. The request port's cell count grew from 12,896 under
the former constraints, mostly by buffers for its port loads and hold repair.
Paths between units are timed by no run (`timing_between_units` in
`dv/known_issues.txt`). On d9356c0 the router and the control block
were stopped in the first pass of detailed routing when the machine ran out of memory
beside other builds, at 8.2 GB and 7.6 GB resident, and were not run again. Open
faults, unmet targets and checks not yet in place are listed in
`dv/known_issues.txt`.
