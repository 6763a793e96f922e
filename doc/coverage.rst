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

A unit is the set of files below. The figures are to be those of
``make coverage`` after ``make test COVERAGE=1`` over the whole suite. No such
run has finished yet, so the table holds no figures, and the cost of the
coverage build of the large top level (memory and run time against the plain
build) is not measured either.

.. list-table:: Units and their line and branch coverage
   :header-rows: 1
   :widths: 16 44 20 20

   * - Unit
     - Files
     - Lines
     - Branches
   * - ``req_port``
     - ``ntw_req_port``
     - not measured
     - not measured
   * - ``router``
     - ``ntw_bank_router``, ``ntw_bank_queue``
     - not measured
     - not measured
   * - ``bank``
     - ``ntw_bank``, ``ntw_bank_issue``, ``ntw_bank_lookup``,
       ``ntw_bank_data``, ``ntw_bank_reply``, ``ntw_bank_walker``
     - not measured
     - not measured
   * - ``tag_pipe``
     - ``ntw_tag_pipe``
     - not measured
     - not measured
   * - ``data_array``
     - ``ntw_data_array``
     - not measured
     - not measured
   * - ``combine``
     - ``ntw_combine``, ``ntw_map_*``
     - not measured
     - not measured
   * - ``alu``
     - ``ntw_atomic_alu``, ``ntw_fp32_add``
     - not measured
     - not measured
   * - ``mshr``
     - ``ntw_mshr``, ``ntw_mshr_chain``, ``ntw_mshr_replay``
     - not measured
     - not measured
   * - ``evict_wb``
     - ``ntw_evict_wb``
     - not measured
     - not measured
   * - ``host_agent``
     - ``ntw_host_agent``
     - not measured
     - not measured
   * - ``bias``
     - ``ntw_bias_tracker``, ``ntw_bias_walker``
     - not measured
     - not measured
   * - ``devmem_port``
     - ``ntw_devmem_port``
     - not measured
     - not measured
   * - ``ctrl``
     - ``ntw_ctrl``, ``ntw_ctrl_log``, ``ntw_ctrl_counters``
     - not measured
     - not measured
   * - ``common``
     - ``rtl/common/``
     - not measured
     - not measured
   * - ``top``
     - ``ntw_top``, ``ntw_pkg``, ``rtl/builds/``
     - not measured
     - not measured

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
