========
Coverage
========

Line, branch and cover-point coverage is collected from the same run of the
suite that ``make test`` makes. ``make test COVERAGE=1`` builds every
testbench of ``dv/**/tests.list`` with Verilator's ``--coverage-line`` and
``--coverage-user`` in a tree of its own (``build/cov/build/``), so the plain
builds in ``build/`` are left alone and stay fast. Each test runs in its own
folder ``build/cov/run/<test>/``, whose ``build`` link points at that tree, so
the commands of ``tests.list`` are unchanged. A test leaves its coverage file
(``coverage.dat``) and its verdict there. The suite passes or fails on the same
rules as a plain ``make test``. Each test's time limit is doubled for the
slower builds, and a test whose command builds and runs in one step also gets
the hour allowed to a separate build step.

``make coverage`` then reads every coverage file, merges them with
``verilator_coverage`` and reports the figures per file, per unit and in total.
Each file is read before the merge because ``verilator_coverage`` skips a line
it cannot parse without an error. CI runs both, so the suite runs once, on the
coverage builds.

The make rules call ``dv/coverage/verilator_cov.sh`` in place of Verilator. It
adds the coverage options, the configuration ``dv/coverage/cover.vlt`` and, for
the bank, device memory port, bias tracker and top-level testbenches, the cover
checkers of ``dv/coverage/``.
The configuration turns line coverage off in ``dv/`` and ``rtl/assert/``,
because testbenches, models and bound checkers are verification code, and
counting them would only make the builds larger. Coverage builds are made
again when the wrapper, the configuration or a cover checker changes.

Line points count as lines, and the ``if``, ``else`` and ``case`` arms that
Verilator marks as branch points count as branches. A point of the source
counts once and is hit when any instance in any build hits it, so a line of
``ntw_bank`` counts once for its 16 instances of the large build, its 4 of the
small build and the bank testbench. The points never hit are written to
``build/cov/missed.txt``.

Pass criteria
=============

The target is 90% of the lines and 90% of the branches of the RTL, in total
and for each unit. ``make coverage`` fails in any of these cases:

* A test of ``dv/**/tests.list`` has no verdict from the last
  ``make test COVERAGE=1``. The tests without one are counted on one line.
* A test outside ``dv/known_issues.txt`` failed, or a test outside it left no
  coverage file.
* A coverage file holds no points, or a line of it cannot be parsed.
* The merged report is missing, or one of its lines cannot be parsed.
* An exclusion has no reason, or matches no coverage point.
* The total line or branch figure is under 90%.
* A unit's line or branch figure is under 90%, unless ``coverage_<unit>`` is a
  known issue.
* A cover point of ``dv/coverage/cover_points.txt`` is not hit, unless
  ``cover_<name>`` is a known issue.

Known issues are read from ``dv/known_issues.txt`` in the same way as the test
runner reads them, and each one that is used is printed.

Units
=====

A unit is the set of files below. The figures are those of ``make coverage``
after ``make test COVERAGE=1`` over the whole suite on b283a57, the last run
whose figures per unit were recorded. The totals of the latest run are given
under Results.

.. list-table:: Units and their line and branch coverage over the whole suite (b283a57)
   :header-rows: 1
   :widths: 16 44 20 20

   * - Unit
     - Files
     - Lines
     - Branches
   * - ``req_port``
     - ``ntw_req_port``
     - 11/11 (100.0%)
     - 18/18 (100.0%)
   * - ``router``
     - ``ntw_bank_router``, ``ntw_bank_queue``
     - 48/48 (100.0%)
     - 70/70 (100.0%)
   * - ``bank``
     - ``ntw_bank``, ``ntw_bank_issue``, ``ntw_bank_lookup``,
       ``ntw_bank_data``, ``ntw_bank_reply``, ``ntw_bank_walker``
     - 147/149 (98.7%)
     - 295/302 (97.7%)
   * - ``tag_pipe``
     - ``ntw_tag_pipe``
     - 47/47 (100.0%)
     - 70/70 (100.0%)
   * - ``data_array``
     - ``ntw_data_array``
     - 34/34 (100.0%)
     - 48/48 (100.0%)
   * - ``combine``
     - ``ntw_combine``, ``ntw_map_*``
     - 89/89 (100.0%)
     - 124/124 (100.0%)
   * - ``alu``
     - ``ntw_atomic_alu``, ``ntw_fp32_add``
     - 40/40 (100.0%)
     - 76/76 (100.0%)
   * - ``mshr``
     - ``ntw_mshr``, ``ntw_mshr_chain``, ``ntw_mshr_replay``
     - 70/74 (94.6%)
     - 158/158 (100.0%)
   * - ``evict_wb``
     - ``ntw_evict_wb``
     - 25/25 (100.0%)
     - 64/64 (100.0%)
   * - ``host_agent``
     - ``ntw_host_agent``
     - 61/63 (96.8%)
     - 72/72 (100.0%)
   * - ``bias``
     - ``ntw_bias_tracker``, ``ntw_bias_lookup``, ``ntw_bias_table``,
       ``ntw_bias_snoop_reads``, ``ntw_bias_walker``
     - 118/118 (100.0%)
     - 164/166 (98.8%)
   * - ``devmem_port``
     - ``ntw_devmem_port``
     - 27/27 (100.0%)
     - 48/48 (100.0%)
   * - ``ctrl``
     - ``ntw_ctrl``, ``ntw_ctrl_log``, ``ntw_ctrl_counters``
     - 92/92 (100.0%)
     - 84/84 (100.0%)
   * - ``common``
     - ``rtl/common/``
     - 15/15 (100.0%)
     - 38/38 (100.0%)
   * - ``top``
     - ``ntw_top``, ``ntw_pkg``, ``rtl/builds/``
     - 10/15 (66.7%)
     - 3/4 (75.0%)
   * - Total
     -
     - 834/847 (98.5%)
     - 1,332/1,342 (99.3%)

Exclusions
==========

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as a
path, a path with a line or line range, or a folder ending in ``/``, followed
by the reason. Only code that cannot be reached by design is excluded. Code
that is reachable but not reached stays in the figures and is listed as a
known issue of its unit.

The exclusions are of two kinds:

* Constant functions that are called only in parameters, types and port
  widths, so the elaborator evaluates them and no simulation runs them (the
  SECDED functions, ``line_tag_width`` and ``acquire_slots`` of ``ntw_pkg``,
  and ``tile_count`` and ``best_kind`` of the RAM wrappers).
* The one-bank arm of ``bank_of``, which only the formal configuration
  reaches.

Cover points
============

The cover points of the test plan are ``cover property`` statements in the
checkers of ``dv/coverage/``, bound into ``ntw_bank``, ``ntw_devmem_port``,
``ntw_bias_tracker`` and ``ntw_top``. Their names and meanings are listed in
``dv/coverage/cover_points.txt``. A cover point is hit when its property
matched at least once in any test. Only the cover statements of
``dv/coverage/`` count, so the cover statements of the assertion checkers in
``rtl/assert/`` are not read as cover points. A cover statement of
``dv/coverage/`` that the list does not name (``flip_aborted``) is printed with
its count and does not fail the run.

.. list-table:: Cover checkers
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Cover points
   * - ``ntw_bank_cover``
     - Line state at a hit and at a miss, line class, snoop kind against line
       state, lone atomics and groups of two to eight ports, atomics joining
       the chain of an MSHR, fills that apply a chain, snoops waiting in an
       MSHR, replay re-arm, poison and errors arriving with a fill or grant,
       dirty evictions by kind, range flush and invalidate, correctable and
       uncorrectable tag and data errors
   * - ``ntw_devmem_cover``
     - SLVERR and DECERR on AXI4 reads and writes, and RUSER poison
   * - ``ntw_bias_cover``
     - Flips to device and to host bias, and flips started by a snoop
   * - ``ntw_top_cover``
     - Reset with requests or responses in flight

``chain_append`` is hit when a queue entry joins the open chain of an MSHR
that already exists (``do_chain_s2`` without a new allocation), and
``fill_with_chain`` when a fill pass applies at least one chained entry (the
``chain_valid`` event of ``bank_ctrl_events``).

Results
=======

``.ci/run`` on a clean clone of 09de65f ran ``make test COVERAGE=1`` and then
``make coverage``. All 244 tests passed. ``make coverage`` counts 851 of the
860 lines (99.0%) and 1,390 of the 1,400 branches (99.3%) of ``rtl/``, every
cover point of the test plan is hit, and every unit is at 95.0% or more. The
MSHR unit's lines are the lowest, and the bank's branches are at 97.9%. The
``top`` unit counts 15 of 15 lines and 2 of 2 branches.

Verilator 5.052 drops the counts of the ``case`` arms of a function that end
in ``return`` when it inlines the function, so such arms read as never hit
although they run. Written with an assignment in each arm and one ``return``
after the ``case``, a function has each arm counted at every call site. On
b283a57 this loss hid the arms of ``grant_allowed`` in ``ntw_host_agent`` (2
lines) and ``grant_state`` in ``ntw_mshr`` (3 lines), which every host grant
passes through, and it may hide the ownership arm of ``state_allows`` in
``ntw_bank_lookup``, which was not checked.

The points never hit are written to ``build/cov/missed.txt``. On b283a57 the
others were a range operation in the bank walker that retries because the
eviction buffer has no free entry for a dirty line, the ``default`` arm of the
walker's line operation, three arms of the conditional that picks the new line
state of a range operation, the display-buffer forward of ``ntw_bank_data``,
two arms of the bias tracker's table drop, and the ``ntw_mshr`` arm for a host
grant without data to an MSHR without a copy, which keeps the line poisoned.

The hits below are from ``make coverage`` on b283a57.

.. list-table:: Cover points and their hits over the whole suite
   :header-rows: 1
   :widths: 25 55 20

   * - Cover point
     - Case
     - Hits
   * - ``hit_s``
     - Line in S at a hit
     - 1,889
   * - ``hit_e``
     - Line in E at a hit
     - 49,022
   * - ``hit_m``
     - Line in M at a hit
     - 295,953
   * - ``hit_dc``
     - Line in DC at a hit
     - 155,777
   * - ``hit_dd``
     - Line in DD at a hit
     - 247,919
   * - ``miss_victim_i``
     - Miss allocating over an invalid way
     - 250,823
   * - ``miss_victim_s``
     - Miss replacing a line in S
     - 5,380
   * - ``miss_victim_e``
     - Miss replacing a line in E
     - 3,675
   * - ``miss_victim_m``
     - Miss replacing a line in M
     - 24,382
   * - ``miss_victim_dc``
     - Miss replacing a line in DC
     - 790
   * - ``miss_victim_dd``
     - Miss replacing a line in DD
     - 34,747
   * - ``miss_upgrade_s``
     - Write or atomic to a line in S, sent as UPGRADE
     - 1,449
   * - ``class_host_mem``
     - Hit on a host memory line
     - 249,390
   * - ``class_host_bias``
     - Hit on a host-bias device memory line
     - 97,474
   * - ``class_dev_bias``
     - Hit on a device-bias line
     - 403,696
   * - ``snoop_inv_i``
     - SNP_INV to a line not held
     - 1,053
   * - ``snoop_inv_s``
     - SNP_INV to a line in S
     - 123
   * - ``snoop_inv_e``
     - SNP_INV to a line in E
     - 94
   * - ``snoop_inv_m``
     - SNP_INV to a line in M
     - 778
   * - ``snoop_shared_i``
     - SNP_SHARED to a line not held
     - 733
   * - ``snoop_shared_s``
     - SNP_SHARED to a line in S
     - 108
   * - ``snoop_shared_e``
     - SNP_SHARED to a line in E
     - 117
   * - ``snoop_shared_m``
     - SNP_SHARED to a line in M
     - 771
   * - ``group_1``
     - Lone atomic
     - 19,648
   * - ``group_2``
     - Group of two ports
     - 1,327
   * - ``group_3``
     - Group of three ports
     - 1,462
   * - ``group_4``
     - Group of four ports
     - 133,346
   * - ``group_5``
     - Group of five ports
     - 161
   * - ``group_6``
     - Group of six ports
     - 169
   * - ``group_7``
     - Group of seven ports
     - 121
   * - ``group_8``
     - Group of eight ports
     - 127,478
   * - ``chain_append``
     - Atomic appended to the chain of an MSHR that already holds one
     - 3,478
   * - ``fill_with_chain``
     - Fill that applies a chain
     - 5,779
   * - ``snoop_in_mshr``
     - Snoop waiting in an MSHR
     - 276
   * - ``replay_rearm``
     - Replay that re-arms its MSHR
     - 1,058
   * - ``fill_poison``
     - Device memory read with poison
     - 91
   * - ``fill_error``
     - Device memory read with an error response
     - 58
   * - ``host_poison``
     - Host grant with poison
     - 10
   * - ``axi_read_slverr``
     - AXI4 read with SLVERR
     - 337
   * - ``axi_read_decerr``
     - AXI4 read with DECERR
     - 302
   * - ``axi_read_poison``
     - AXI4 read with RUSER poison
     - 840
   * - ``axi_write_slverr``
     - AXI4 write with SLVERR
     - 205
   * - ``axi_write_decerr``
     - AXI4 write with DECERR
     - 207
   * - ``evict_host_mem_m``
     - Dirty host memory line written back
     - 23,023
   * - ``evict_host_bias_m``
     - Dirty host-bias device memory line written back
     - 2,691
   * - ``evict_dev_bias_dd``
     - Dirty device-bias line written back
     - 42,110
   * - ``flip_to_device``
     - Host-to-device flip
     - 311
   * - ``flip_to_host``
     - Device-to-host flip
     - 59
   * - ``flip_by_snoop``
     - Device-to-host flip started by a snoop
     - 866
   * - ``range_flush``
     - Range flush
     - 6,388
   * - ``range_invalidate``
     - Range invalidate
     - 6,648
   * - ``tag_ce``
     - Correctable tag error
     - 33
   * - ``tag_ue``
     - Uncorrectable tag error
     - 37
   * - ``data_ce``
     - Correctable data error
     - 104
   * - ``data_ue``
     - Uncorrectable data error
     - 103
   * - ``reset_mid_traffic``
     - Reset with requests or responses in flight
     - 274
