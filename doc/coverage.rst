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
it cannot parse without an error. CI does not run coverage yet (see Results).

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

A unit is the set of files below. The figures of the target are those of
``make coverage`` after ``make test COVERAGE=1`` over the whole suite. No such
run has finished (see Results), so the table gives the figures of the unit
tests and the small top-level tests. The tests of the large top level have not
run on a coverage build, so these are not the block's figures.

.. list-table:: Units and their line and branch coverage in the unit and small top-level tests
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
     - 46/46 (100.0%)
     - 56/56 (100.0%)
   * - ``bank``
     - ``ntw_bank``, ``ntw_bank_issue``, ``ntw_bank_lookup``,
       ``ntw_bank_data``, ``ntw_bank_reply``, ``ntw_bank_walker``
     - 137/140 (97.9%)
     - 289/296 (97.6%)
   * - ``tag_pipe``
     - ``ntw_tag_pipe``
     - 40/40 (100.0%)
     - 58/58 (100.0%)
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
     - 60/62 (96.8%)
     - 70/70 (100.0%)
   * - ``bias``
     - ``ntw_bias_tracker``, ``ntw_bias_walker``
     - 112/112 (100.0%)
     - 158/160 (98.8%)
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

Exclusions
==========

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as a
path, a path with a line or line range, or a folder ending in ``/``, followed
by the reason. Only code that cannot be reached by design is excluded. Code
that is reachable but not reached stays in the figures and is listed as a
known issue of its unit.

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

``make test COVERAGE=1`` has not finished a run over the whole suite, so the
figures of the target are not measured and coverage is not in CI. The machine
(8 cores, 24 GB) was shared with other builds and a synthesis run, at load
averages of 10 to 52 and with its memory full for much of the time. The
coverage build of the large top level stopped after 55 minutes in its C++
compile without an error of its own (make reported that its compile jobs had
gone), so no test of the large top level has run on a coverage build, and
neither has ``top_models_selftest``.

The other tests ran on the source of commit 841e3fa, one
``python3 dv/run_tests.py --coverage --filter <area>`` for each unit test area
and for ``top_small_``, never more than two tests at a time. The coverage build
of the small top level was made first through a build slot. It took 14 minutes
and 1.7 GB at a load average of about 15, after 76 minutes spent waiting for the
slot. All 54 unit tests and 81 of the 83 small top-level tests passed. The two
that failed are known issues (``top_small_flip_reacquire_range`` and
``top_small_flip_snoop_during_to_host``) and left no coverage file. The unit
tests took 69 minutes with their builds, most of it the load, and the small
top-level tests took 3.5 minutes on the finished build.

``make coverage`` then failed on the 85 tests without a verdict, as it must, and
on the ``top`` unit. Over the files built, it counts 808 of 822 lines (98.3%)
and 1,292 of 1,302 branches (99.2%), and every cover point is hit. The ``top``
unit is under the target because its only points are the functions of
``ntw_pkg`` (the continuous assignments of ``ntw_top`` and ``rtl/builds/`` give
no line points). The bank selection of ``bank_of`` for a one-bank build is
never hit, because neither build has one bank. The arms of ``segment_key`` are
reported as never hit, although the hot-word tests (``top_small_hot_*``) use every operation
family, so the count of this package function is taken to be lost by the
coverage build. Its cause has not been found, and the points stay in the
figures.

The one exclusion is the SECDED constant functions of ``ntw_pkg``, which are
called only in parameters and types, so the elaborator evaluates them and no
simulation runs them.

.. list-table:: Cover points and their hits in the unit and small top-level tests
   :header-rows: 1
   :widths: 25 55 20

   * - Cover point
     - Case
     - Hits
   * - ``hit_s``
     - Line in S at a hit
     - 1,234
   * - ``hit_e``
     - Line in E at a hit
     - 10,336
   * - ``hit_m``
     - Line in M at a hit
     - 117,119
   * - ``hit_dc``
     - Line in DC at a hit
     - 37,059
   * - ``hit_dd``
     - Line in DD at a hit
     - 106,097
   * - ``miss_victim_i``
     - Miss allocating over an invalid way
     - 49,409
   * - ``miss_victim_s``
     - Miss replacing a line in S
     - 5,048
   * - ``miss_victim_e``
     - Miss replacing a line in E
     - 2,274
   * - ``miss_victim_m``
     - Miss replacing a line in M
     - 13,926
   * - ``miss_victim_dc``
     - Miss replacing a line in DC
     - 688
   * - ``miss_victim_dd``
     - Miss replacing a line in DD
     - 9,911
   * - ``miss_upgrade_s``
     - Write or atomic to a line in S, sent as UPGRADE
     - 900
   * - ``class_host_mem``
     - Hit on a host memory line
     - 90,662
   * - ``class_host_bias``
     - Hit on a host-bias device memory line
     - 38,027
   * - ``class_dev_bias``
     - Hit on a device-bias line
     - 143,156
   * - ``snoop_inv_i``
     - SNP_INV to a line not held
     - 483
   * - ``snoop_inv_s``
     - SNP_INV to a line in S
     - 77
   * - ``snoop_inv_e``
     - SNP_INV to a line in E
     - 61
   * - ``snoop_inv_m``
     - SNP_INV to a line in M
     - 542
   * - ``snoop_shared_i``
     - SNP_SHARED to a line not held
     - 335
   * - ``snoop_shared_s``
     - SNP_SHARED to a line in S
     - 81
   * - ``snoop_shared_e``
     - SNP_SHARED to a line in E
     - 46
   * - ``snoop_shared_m``
     - SNP_SHARED to a line in M
     - 581
   * - ``group_1``
     - Lone atomic
     - 9,553
   * - ``group_2``
     - Group of two ports
     - 1,114
   * - ``group_3``
     - Group of three ports
     - 1,290
   * - ``group_4``
     - Group of four ports
     - 133,258
   * - ``group_5``
     - Group of five ports
     - 147
   * - ``group_6``
     - Group of six ports
     - 168
   * - ``group_7``
     - Group of seven ports
     - 99
   * - ``group_8``
     - Group of eight ports
     - 30
   * - ``chain_append``
     - Atomic appended to the chain of an MSHR that already holds one
     - 1,936
   * - ``fill_with_chain``
     - Fill that applies a chain
     - 3,001
   * - ``snoop_in_mshr``
     - Snoop waiting in an MSHR
     - 252
   * - ``replay_rearm``
     - Replay that re-arms its MSHR
     - 751
   * - ``fill_poison``
     - Device memory read with poison
     - 46
   * - ``fill_error``
     - Device memory read with an error response
     - 26
   * - ``host_poison``
     - Host grant with poison
     - 5
   * - ``axi_read_slverr``
     - AXI4 read with SLVERR
     - 315
   * - ``axi_read_decerr``
     - AXI4 read with DECERR
     - 302
   * - ``axi_read_poison``
     - AXI4 read with RUSER poison
     - 832
   * - ``axi_write_slverr``
     - AXI4 write with SLVERR
     - 204
   * - ``axi_write_decerr``
     - AXI4 write with DECERR
     - 207
   * - ``evict_host_mem_m``
     - Dirty host memory line written back
     - 12,164
   * - ``evict_host_bias_m``
     - Dirty host-bias device memory line written back
     - 1,911
   * - ``evict_dev_bias_dd``
     - Dirty device-bias line written back
     - 12,595
   * - ``flip_to_device``
     - Host-to-device flip
     - 121
   * - ``flip_to_host``
     - Device-to-host flip
     - 30
   * - ``flip_by_snoop``
     - Device-to-host flip started by a snoop
     - 300
   * - ``range_flush``
     - Range flush
     - 122
   * - ``range_invalidate``
     - Range invalidate
     - 145
   * - ``tag_ce``
     - Correctable tag error
     - 17
   * - ``tag_ue``
     - Uncorrectable tag error
     - 14
   * - ``data_ce``
     - Correctable data error
     - 14
   * - ``data_ue``
     - Uncorrectable data error
     - 14
   * - ``reset_mid_traffic``
     - Reset with requests or responses in flight
     - 121
