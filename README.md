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
  table read that returns an error is made once more, and one that fails
  (user = 1, or a second error) writes nothing. A flip to device bias then
  ends aborted. A flip to host bias walks its page after a failed probe, and
  a failed update read or table write leaves its page owed host bias until a
  write of the line succeeds or the block is reset. Owed pages are kept for
  four table lines, and a flip that needs a fifth walks again and repeats its
  update until an entry frees or its update succeeds. A bias check whose
  table read fails answers host bias for an owed page. For any other page a
  snoop's check answers host bias and a bank miss waits, and both record the
  page for a walk that gives up only DC and DD lines. Such a miss aborts a
  flip of its page to device bias before the commit.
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
| `make pnr` | Layout unit by unit (`make pnr-<build>@<unit>` for one unit in a build's configuration, `make pnr-<unit>` at the unit's layout size, `make pnr-<split>@<part>` for a part of the bank or the bias tracker after `make pnr-split-<split>`) (outside CI) |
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
| Clock at synthesis, sized, before placement (`make syn-bank-<build>`, `make syn-bank-glue-<build>`, `make syn-unit-<build>@<unit>`) | 320 MHz at the slow corner | router +147.0 ps WC setup (8f8eb55, was -26.1 ps); bias tracker +282.3 ps, +5.2 ps BC hold (74e4b76); bank from its parts +111.8 ps, +0.3 ps BC hold (e105843 RTL); host agent, device memory ports, control block and request port meet it on e105843; the bank and host agent not run on the present RTL (`synth_full`) | router +497.9 ps (8f8eb55); bias tracker +269.1 ps (74e4b76); bank from its parts missed by 430.1 ps on e105843 (bias_bank_flip_abort to bank_router_pop) and met it by 79.4 ps with the bank changes before bbfd45c (`make syn-bank-glue-ntw_small`), not run on the merged RTL; every other unit meets it on e105843 |
| Whole block timed (`make syn-block-<build>`) | 320 MHz at the slow corner | not run | +216.8 ps WC setup, +7.9 ps BC hold on e105843 unit runs, with the bank's model from its failing parts (`synth_full`) |
| Gate-level reset from X in Icarus (`make netlist-reset`, netlist of 4b5d754) | every control output known after reset | passes, ports open 7 cycles after release | |
| Gate-level reads and writes replayed on the netlist (`make netlist-test`, netlist of 4b5d754) | equal to the RTL run and the reference model | 12,411 of 12,411 cycles and 109 of 109 responses equal | |

The figures of every unit and bank part are in `doc/implementation.rst`. The
gate-level tests run at `CfgNetlist` (2 ports, 1 bank, 2 ways, 4 sets, 2
MSHRs, 1 AXI4 manager).

### Layout

A layout passes when every net is routed, the router reports no DRC violation
and no setup or hold slack is negative at WC and BC at 3.125 ns, with separate
minimum and maximum delays on every port. `make pnr` lays out every run of
`NTW_PNR_RUNS` in `syn/syn.mk` from one flow configuration and one SDC, on
every core of the machine. The control block and the tag pipe take the small
build, where they are under 40,000 cells. The router and the host agent run at
the reduced configuration `CfgReduced` of `syn/ntw_pnr_pkg.sv` (2 ports, 2
banks, 4 ways, 256 sets, 8 MSHRs, 8 replay and combining-buffer entries, 4
write-back entries, one AXI4 manager, 4 queue entries and 512 bias entries),
the router with 2 queue entries (`CfgReducedQueue`). The ALU is laid out at
full width and `ntw_combine` at 4 inputs. The bank and the bias tracker are
laid out unit by unit: `make pnr-split-bank` and `make pnr-split-tracker` cut
each at `CfgReduced` into its instances, and each part is a run of its own
(`make pnr-bank@ntw_mshr`, `make pnr-tracker@ntw_bias_table`). The glue of the
two split units and the top level are not laid out. `doc/implementation.rst`
gives the runs, the floorplan settings and the cell counts.

Every flow step runs under a cap on resident memory, a memory cgroup made by
`syn/mem_cap.sh` (`NTW_FLOW_MEMORY`, 20 GB by default).

| Run (make target) | RTL and flow | Cells | Area | Utilization | WC setup / hold | BC setup / hold | Result |
|---|---|---|---|---|---|---|---|
| `make pnr-bank@ntw_fifo_snoop_defer` | e105843 RTL, 1444081 flow | 1,235 | 170 um² | 45% | 1,614.6 / 5.2 ps | 1,915.1 / 2.7 ps | passes, 1.4 GB peak |
| `make pnr-bank@ntw_fifo_snoop_rsp` | e105843 RTL, 1444081 flow | 5,428 | 792 um² | 44% | 1,533.6 / 23.0 ps | 1,872.6 / 10.0 ps | passes, 2.4 GB peak |
| `make pnr-bank@ntw_bank_data` | e105843 RTL, 1444081 flow | 40,371 | 5,293 um² | 47% | 321.1 / 11.2 ps | 802.8 / 3.0 ps | passes, 13.8 GB peak |
| `make pnr-bank@ntw_bank_walker` | e105843 RTL (changed since) | 5,806 | 733 um² | 45% | 193.8 / 5.7 ps | 745.7 / 1.7 ps | passed, not run again on the present RTL |
| `make pnr-bank@ntw_evict_wb` | e105843 RTL (changed since) | 20,644 | 2,558 um² | 43% | 489.8 / 8.6 ps | 890.2 / 4.5 ps | passed, not run again on the present RTL |
| `make pnr-ntw_small@ntw_ctrl` | e105843 | 22,106 | 3,109 um² | 43% | 432.8 / 12.0 ps | 855.6 / 4.4 ps | passes, 8.4 GB peak (not run again, unchanged) |
| `make pnr-ntw_small@ntw_req_port` | 97c7d4a | 15,631 | 1,944 um² | 14% | 932.0 / 40.2 ps | 1,095.1 / 17.3 ps | passes (not run again, unchanged) |
| every other run | | | | | | | no routed result, listed in `pnr_not_run` of `dv/known_issues.txt` |

Slack is after routing and extraction, with recovery and removal checks on,
so it includes the release of each unit's reset at every asynchronous clear.
The cells of a routed run include the buffers of placement and hold repair.
Paths between units are timed by no run (`timing_between_units` in
`dv/known_issues.txt`). Open faults, unmet targets and checks not yet in place
are listed in `dv/known_issues.txt`.
