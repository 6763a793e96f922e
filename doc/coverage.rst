========
Coverage
========

``make coverage`` runs every test of ``dv/**/tests.list`` on builds made for
coverage and reports line, branch and cover-point coverage of the RTL under
``rtl/``. The coverage builds are separate from the test builds. Each test runs
in a folder of its own under ``build/cov/run/``, whose ``build`` link points at
the shared folder ``build/cov/build/``, so the test builds in ``build/`` are
never touched and ``make test`` is not slowed. The make rules call
``dv/coverage/verilator_cov.sh`` in place of Verilator. The script adds
``--coverage-line`` and ``--coverage-user`` and, for the bank and top-level
testbenches, the cover checkers of ``dv/coverage/``.

The coverage files of all tests are merged with ``verilator_coverage``. Line
points count as lines and the ``if``, ``else`` and ``case`` arms that Verilator
marks as branch points count as branches. A point that several modules or
builds share counts once and is hit when any of them hits it. The report gives
the figures per file and in total.

Pass criteria
=============

The target is 90% of the lines and 90% of the branches in total. The run fails
in any of these cases:

* A test outside ``dv/known_issues.txt`` fails, or a test leaves no coverage
  file.
* The merged report is missing, or one of its lines cannot be parsed.
* An exclusion has no reason, or matches no coverage point.
* The total line or branch figure is under 90%, unless ``coverage_line`` or
  ``coverage_branch`` is a known issue.
* A cover point of ``dv/coverage/cover_points.txt`` is not hit, unless
  ``cover_<name>`` is a known issue.

Known issues are read from ``dv/known_issues.txt`` in the same way as the test
runner reads them, and each one that is used is printed.

Exclusions
==========

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as a
path, a path with a line or line range, or a folder ending in ``/``, followed
by the reason. The bound checkers and formal properties in ``rtl/assert/`` are
excluded, because they are verification code.

Cover points
============

The cover points of the test plan are ``cover property`` statements in the
checkers of ``dv/coverage/``, bound into ``ntw_bank``, ``ntw_devmem_port``,
``ntw_bias_tracker`` and ``ntw_top``. Their names and meanings are listed in
``dv/coverage/cover_points.txt``. A cover point is hit when its property
matched at least once in any test.

.. list-table:: Cover checkers
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Cover points
   * - ``ntw_bank_cover``
     - Line state at a hit and at a miss, line class, snoop kind against line
       state, lone atomics and groups of two to eight ports, snoops waiting in
       an MSHR, replay re-arm, poison and errors arriving with a fill or grant,
       dirty evictions by kind, range flush and invalidate, correctable and
       uncorrectable tag and data errors
   * - ``ntw_devmem_cover``
     - SLVERR and DECERR on AXI4 reads and writes, and RUSER poison
   * - ``ntw_bias_cover``
     - Flips to device and to host bias, and flips started by a snoop
   * - ``ntw_top_cover``
     - Reset with requests or responses in flight

The chain cover points (``chain_append`` and ``fill_with_chain``) have no
property yet, because the MSHR chains are not built. They are listed and stay
unmet until the chains and their properties exist.
