=============
Formal proofs
=============

The proofs run SymbiYosys on single units at the formal configuration
(``CfgFormal``: 2 ports, 1 bank, 2 ways, 4 sets, 2 MSHRs, a queue depth of 4,
4 replay entries). Yosys reads the sources with ``read_slang``. Each unit has a
proof wrapper in ``dv/formal/<unit>/`` that drives the unit's inputs freely,
states the environment's rules as assumptions and instantiates the unit's
checker. The checker lives in ``rtl/assert/<module>_formal_sva.sv``. Under
``FORMAL`` it states each property as an immediate assertion, which is the form
Yosys takes. Otherwise it states the same property as a concurrent assertion and
is bound into the unit, so Verilator checks it in simulation.

``make formal`` runs every proof and every simulation of the checkers. Each
task prints its status, depth and run time, and the target fails unless every
task reports PASS. A missing tool, a time-out (``PROOF_TIMEOUT``, 600 s) or a
task without a status counts as a failure.

Bank router
===========

The wrapper presents a free request on each port in every cycle and holds it
until it is taken. The bank pops its queue head freely. Only the payload that
the router inspects is free: the opcode, ``size64``, the low 7 address bits (two
lines of eight words) and the low 2 tag bits. The other address, tag, data and
byte-enable bits are zero. A requester never reuses a tag on a port while it is
in flight, which the checker tracks with one bit per port and tag.

Requests are followed as tokens. A free input chooses which accepted request of
a port becomes the first token, and a later accepted request of the same port
to the same line becomes the second. The checker proves:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - Nothing lost
     - From the second cycle after it is accepted, the first token's bank has a
       valid queue head, and at most ``queue_depth - 1`` other entries leave
       that bank before the token does.
   * - Intact
     - The entry that carries the token has the token's line, word, opcode,
       size and half, and a single entry has the token's port.
   * - Nothing duplicated
     - Once the token has left, no entry carrying its port and tag leaves
       until that tag is accepted again.
   * - Per-port order
     - The second token never leaves while the first is still queued.
   * - No starvation
     - A waiting request is refused in at most ``num_ports - 1`` cycles in
       which its bank has a credit.
   * - Credits
     - The queue count and the credit count never exceed ``queue_depth``, and
       the entries pushed in a cycle always fit.

The bound on progress is counted in pops because the router cannot leave a
queue faster than its bank pops it. The bank's own bound is not proved (see
`Not proved`_).

MSHR replay buffer
==================

The wrapper appends, pops and reads the replay lists freely. Each parked
entry is known by its line and the tag of its head port, with one free line
bit and two free tag bits. The environment keeps the bank's rules: a park uses
a free entry, only a nonempty list is popped or read, a list is not read in the
cycle its head leaves, and a park and a pop never come in the same cycle,
because S2 holds one operation. Note that the list counts in
``ntw_mshr_replay`` rely on the last rule, because a park and a pop on one list
in the same cycle lose the count.

The checker keeps reference lists in parking order and proves that every list
count equals the reference count, that the free count plus all list counts is
the number of entries, and that every read returns the reference head. Together
these show that a parked request replays in parking order and exactly once.

MSHR file
=========

The wrapper models the bank around ``ntw_mshr`` with one operation per stage.
In every cycle S0 issues a request to any line (two free line bits), a fill
pass or a replay pass that the unit offers, or nothing. The request's S1 match
is registered into S2, where the bank's rules decide: a request whose MSHR is
still valid parks on it, and any other request may allocate a free MSHR and
park on it. A fill pass completes at S2, and a replay pass completes or
re-arms its MSHR. Host grants, device memory reads, bias answers and eviction
releases arrive freely for any MSHR index. Snoops are not driven, so the proof
covers no snoop held in an MSHR.

The wrapper also instantiates ``ntw_mshr_chain``. A request may be marked as a
single combinable segment with a free member set, word and key, and at S2 it
joins the chain of its MSHR when the MSHR's chain is open and the chain unit
finds room and a fitting key, or of the MSHR it allocates. Maps, fill data and
the response lanes' readiness are free.

The checker proves that no two valid MSHRs hold one line, and that an MSHR is
never free while requests are parked on it, while a fill or replay pass for it
is between S0 and S2, or while a reply of its chain is still in the combining
buffer or a reply register. A cover task shows that both MSHRs are allocated,
that requests park on a live MSHR or join its chain, that replays complete and
re-arm, that a fill pass applies a chain, that a chain reply leaves, and that
an MSHR is freed, within its depth.

Bank ownership
==============

The wrapper in ``dv/formal/bank/`` drives ``ntw_bank`` with an abstract host,
device memory and bias tracker. The queue head is a single READ, WRITE or
64-bit ADD from either port, held until it is popped, to one of 16 lines (two
set bits and two tag bits, the upper two tags in device memory). Data is zero
throughout, so the data path adds no free bits. The environment keeps these
rules:

* A host answer names a request that is waiting and has a kind the grant table
  allows: WB_ACK for WRITEBACK, GRANT_S or GRANT_E for RD_SHARED, GRANT_E or
  GRANT_M otherwise. Grants always carry data.
* Snoops use ids 0 and 1 and are held until taken. A snoop never names a line
  that already has a snoop outstanding or a host request waiting, nor a line of
  a device-bias page.
* Device memory and bias answers name waiting indices. Each device memory page
  keeps one bias for the whole run.
* Line operations and range operations are not driven. Reset is applied in the
  first cycle only.

The checker ``rtl/assert/ntw_bank_formal_sva.sv`` follows one line, chosen
freely at the start. It records which host requests are for that line and
marks the line owned when one of them is answered GRANT_E or GRANT_M. A
snoop response for the line or a WRITEBACK without ``keep`` clears the mark.
The property is that every tag write of E or M to the line happens while the
mark is set. In simulation the same property is a concurrent assertion over
every line, bound into the bank testbench of ``formal-sva-mshr``.

Results
=======

The run times were measured with ``make formal`` on an 8-thread machine shared
with other jobs at a load average between 12 and 18, so they are upper figures.

.. list-table::
   :header-rows: 1
   :widths: 14 16 22 12 12 10 14

   * - Unit
     - Size
     - Property
     - Engine
     - Depth
     - Status
     - Target
   * - ``ntw_bank_router``
     - 2 ports, 1 bank, depth 4
     - all router properties above
     - smtbmc yices
     - 10
     - Pass, 97 s
     - ``formal-router``
   * - ``ntw_mshr_replay``
     - 2 lists, 4 entries
     - counts, free count, replay order
     - smtbmc yices
     - 12
     - Pass, 94 s
     - ``formal-replay``
   * - ``ntw_mshr_replay``
     - 2 lists, 4 entries
     - counts, free count, replay order
     - abc pdr
     - unbounded
     - Pass, 118 s
     - ``formal-replay``
   * - ``ntw_mshr``
     - 2 MSHRs, 4 replay entries, 4 combining-buffer entries
     - reachability of the cases below
     - smtbmc yices (cover)
     - 24
     - Pass, 75 s
     - ``formal-mshr``
   * - ``ntw_mshr``
     - 2 MSHRs, 4 replay entries, 4 combining-buffer entries
     - one MSHR per line, no MSHR freed with work or a chain reply pending
     - smtbmc yices
     - 20
     - Pass, 71 s
     - ``formal-mshr``
   * - ``ntw_mshr``
     - 2 MSHRs, 4 replay entries, 4 combining-buffer entries
     - one MSHR per line, no MSHR freed with work or a chain reply pending
     - abc pdr
     - unbounded
     - Pass, 53 s
     - ``formal-mshr``

``make formal`` runs in CI. Its proofs are the router bmc task, both replay
buffer tasks, the three MSHR tasks and the combining unit tasks, each under
``PROOF_TIMEOUT``. The bank ownership proof (``make formal-bank``) is not part
of ``make formal``, because it has not yet finished within a time CI can
afford (see `Not proved`_).

``formal-sva-router`` runs the router testbench of the large and small builds
with the router checker bound, and ``formal-sva-mshr`` runs three bank tests
(``one_set``, ``snoops_one_set``, ``atomics_snoops``) with the MSHR, replay
buffer and bank ownership checkers bound. In simulation the router checker watches every accepted request
in turn. The concurrent forms were not separately shown to fail.

Every property was shown to fail once on a fault planted in a copy of the RTL
outside the repository:

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Property
     - Fault
     - Failing step
   * - Nothing lost (head)
     - queue head valid only with two entries
     - 3
   * - Nothing lost (pops)
     - queue head read one entry late when two are held
     - 7
   * - Intact
     - group member opcode taken from the head port
     - 3
   * - Nothing duplicated
     - queue head kept when the last entry is popped
     - 4
   * - Per-port order
     - queue head read one entry late when two are held
     - 4
   * - No starvation
     - rotation pointer never moves
     - 6
   * - Credits (count)
     - credits reset to ``queue_depth + 1``
     - 1
   * - Credits (push)
     - a returned credit counted twice
     - 6
   * - Replay list count
     - park count taken from the pop list
     - 3
   * - Replay free count
     - a popped entry not freed
     - 3
   * - Replay order
     - replay read at the list tail
     - 4
   * - One MSHR per line
     - S2 allocation not bypassed into the S1 match
     - 5
   * - No MSHR freed with work pending
     - MSHR freed with a nonempty replay list
     - 10
   * - No MSHR freed with a chain reply pending
     - MSHR free condition without the chain's busy flag (bmc)
     - 10

For the two faults that other properties catch first, the other assertions
were removed from the scratch copy, so that the failure shows the property
under test.

Not proved
==========

The following were proved only to a bound, or not at all, and are otherwise
checked by simulation:

* The router's abc pdr task (``prove`` in ``router.sby``) proved six of its nine
  assertions and left three undecided after ten minutes, so the router proof
  is bounded at depth 10 and the unbounded task is not part of ``make formal``.
* Snoops held in an MSHR (``ntw_mshr``), and replies still waiting in the
  combining buffer when an MSHR is freed, which the bank tracks outside the
  unit.
* Exclusive ownership in ``ntw_bank`` (see `Bank ownership`_). The wrapper
  and checker elaborate with ``read_slang``. With ``prep`` alone or with
  ``opt``, the smt2 back end stops on a logic loop reported at the entry index
  function of ``ntw_evict_wb`` (``index_of``). With ``opt -full``, with and
  without ``memory_map``, model preparation had not finished after 25 minutes
  on a machine at a load average near 45. No depth has been reached (the task
  is set to depth 12), so the property is checked only by the concurrent
  assertion in simulation.
* Bounded completion of queue entries and snoops (``ntw_bank``). No proof has
  been written.
