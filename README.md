# Nottoway-ACC

Nottoway-ACC is a coherent accelerator cache in SystemVerilog. It sits between
the compute clusters, the card's HBM controller and a coherent host link, and
it combines atomics to one word inside the cache: requests to a hot word are
merged as a parallel prefix over map composition, so a word that every port
hits sustains one combined group per bank cycle, and every requester still
gets its own old value. The large build holds 4 MiB in 16 banks with eight
512-bit ports, and the small build holds 512 KiB in 4 banks with four ports.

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

* Request ports with valid/ready request and response channels, 512-bit data,
  byte enables, line READ and WRITE, and 32- and 64-bit atomics (LOAD, STORE,
  SWAP, ADD, AND, OR, XOR, SMIN, SMAX, UMIN, UMAX, CAS, FADD). Responses return
  by tag.
* Bank router with an XOR bank hash, credits and grouping of same-word atomics
  that arrive in one cycle.
* Tag pipeline with MESI states for host-memory lines and bias states for
  device-memory lines, pseudo-LRU replacement and SECDED on tags.
* Data array with SECDED per 64 bits, scrub on correctable errors and poison on
  uncorrectable ones.
* Combining unit (segmented Ladner-Fischer prefix, eight wide) for the add and
  store, Boolean, signed and unsigned clamp and load families, and an atomic
  ALU that also runs CAS and round-to-nearest-even FP32 add serially.
* MSHR file with 24 MSHRs per bank, per-word composed maps and a 32-entry
  combining buffer, so atomics keep combining while a miss is outstanding.
* Host coherence agent (RD_SHARED, RD_OWN, UPGRADE, WRITEBACK) with snoops
  answered within a stated bound.
* Bias tracker caching the 4 KiB page bias table, with page flips in both
  directions.
* Device memory ports: four 512-bit AXI4 managers in the large build, one in
  the small build.
* Eviction and writeback buffer with 12 entries per bank.
* APB4 control: range flush and invalidate, bias flip commands, an error log
  and counters with histograms of combine depth. The register header is
  `sw/ntw_regs.h`.

Units land in stages. `dv/known_issues.txt` lists every feature not yet built
and every test that does not yet pass.

## Documents

* `doc/interface.rst`: ports, operations, ordering, host link, AXI4, register
  map, errors and reset, written to verify from.
* `doc/architecture.rst`: units, bank pipeline and builds.
* `doc/design_review.rst`: faults found in the architecture and their fixes.

## Building and testing

The tools are Verilator, slang, Yosys with its slang front end, Python 3 and,
for the protocol models, Rumur.

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds |
| `make test` | Every unit and top-level test listed in `dv/**/tests.list` |
| `make elab` | Yosys elaboration of both builds, checking for latches, loops and undriven or multiply driven nets |
| `make model` | The Rumur models of the host protocol and the bank pipeline (outside CI) |

CI runs `make lint test elab`.

## Measured results

Targets are the requirements' figures. No result has been measured yet.

| Measurement | Target | Result | Make target |
|---|---|---|---|
| Hot word, 8 ports, one device-bias 64-bit word, 10,000 cycles | at least 7.5 completions per cycle | not yet measured | `make test` |
| Hot word, mixed-family streams | measured and printed | not yet measured | `make test` |
| Returned old values and final value fit one serial order per word | every run | not yet measured | `make test` |
| Uniform random hits | at least 90% of port bandwidth | not yet measured | `make test` |
| Device memory reads at 100 ns | at least 90% of the AXI4 ports | not yet measured | `make test` |
| Host reads at 500 ns, large build | at least 85% of 16 GB/s | not yet measured | `make test` |
| Snoops with delayed grants and injected snoops | every snoop within 1,299 cycles | not yet measured | `make test` |
| Flips, range flushes and reset under traffic, scrub, poison | complete and check | not yet measured | `make test` |
| Line and branch coverage | at least 90% | not yet measured | `make coverage` |
| Formal proofs at 2 ports, 1 bank, 4-bit words, 2 MSHRs | proved, depth stated | not yet measured | `make formal` |
| Mutants | 30 drawn, at most 2 waived | not yet measured | `make mutants` |
| Clock at the ASAP7 slow corner | 320 MHz | not yet measured | `make synth`, `make pnr` |
| Layout | all nets routed, no DRC violation, no negative setup or hold slack | not yet measured | `make pnr` |
| CI run of lint, test and elab | about ten minutes | not yet measured | `make lint test elab` |
