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
set bits and two tag bits, the upper two tags in device memory). The data
array is replaced in the proof by ``ntw_data_array_stub.sv``, which keeps the
real read timing (data at S4, two cycles after the S2 read) but returns zero
data without check-bit errors, and whose write buffer never reports
``wb_almost_full``. Data from the host and device memory is zero as well, so the
data path adds no free bits. The environment keeps these rules:

* A host answer names a request that is waiting and has a kind the grant table
  allows: WB_ACK for WRITEBACK, GRANT_S or GRANT_E for RD_SHARED, GRANT_E or
  GRANT_M otherwise. Grants always carry data.
* The host answers no request for a line while a snoop of that line is
  outstanding, as a home agent that serializes the two. This is stricter than
  the host rules of the interface specification, which order only a grant
  before a later snoop.
* Snoops use ids 0 and 1 and are held until taken. A snoop never names a line
  that already has a snoop outstanding or a host request waiting, nor a line of
  a device-bias page.
* Device memory and bias answers name waiting indices. Each device memory page
  keeps one bias for the whole run.
* Line operations, range operations and flips are not driven. Reset is applied
  in the first cycle only.

The checker ``rtl/assert/ntw_bank_formal_sva.sv`` follows one line, chosen
freely at the start. It records which host requests are for that line and
marks the line owned when one of them is answered GRANT_E or GRANT_M. A snoop
response for the line or a WRITEBACK without ``keep`` clears the mark. It also
records which bias lookups are for the line's page and keeps the last bias
answered for them.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - Host ownership
     - Every tag write of E or M to the line happens while the line is owned.
   * - Device ownership
     - Every tag write of DC or DD to the line happens while its page was last
       answered device bias.
   * - Writes applied
     - A write, atomic or group that S2 applies to the line (a hit that needs
       ownership) happens while the line is owned or its page is device bias.

A chain is applied only at its fill pass, whose tag write is M or DD, so the
first two properties cover chains. Note that read_slang ignores the
``anyconst`` attribute and leaves such a signal undriven, so it is free in every
cycle. The free choices of the checker and the wrapper are therefore flops that
keep their free initial value and are never written.

In simulation the same properties are concurrent assertions over every line
and page, bound into the bank testbench of ``formal-sva-mshr``.

Bank progress
=============

The progress task uses the same wrapper with ``BANK_PROGRESS`` defined, which
adds the environment's latencies as assumptions:

* Every handshake the bank starts (host request, device memory read and write,
  bias lookup, snoop response, response lanes) completes within 2 cycles of
  its valid.
* Every open host request, device memory read and write, and bias lookup is
  answered within 4 cycles of its handshake. A host request whose line is
  being snooped waits for the snoop response first, and its count starts
  again after that response.

The checker ``rtl/assert/ntw_bank_progress_formal_sva.sv`` counts the cycles of
each wait and checks these bounds:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Queue head
     - A queue head is popped within 12 cycles.
   * - Snoop intake
     - A presented snoop is taken within 8 cycles.
   * - Snoop answer
     - A taken snoop is answered within 12 cycles.
   * - Parked requests
     - An MSHR is freed within 16 cycles of its allocation. Requests parked on
       an MSHR replay before it is freed (see `MSHR file`_), so this bounds
       them.
   * - Chains
     - An MSHR's chain is busy for at most 16 cycles in a row, and a chain
       reply is taken by its response lane within 4 cycles.

The task is bounded, so a wait is checked only when it starts early enough to
pass its bound within the depth. At depth 20 this holds for queue heads that
start in the first few cycles after the tag sweep. It does not hold for the
MSHR and chain bounds, because the first MSHR is allocated near step 8, and a
copy of the bank that never sends a snoop response still passed at depth 19,
so the snoop bounds are not checked in practice either.

The task fails. Steps 0 to 18 pass, and at step 19 a queue head has waited 12
cycles. The counterexample has not been analysed, so it is open whether 12
cycles is too short for a head that waits out a miss at these latencies or
whether the head is starved.

In simulation the testbench's latencies are random and have no bound, so the
same counters run with a bound of 5,000 cycles and catch a stall only.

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
   * - ``ntw_bank``
     - 2 ports, 2 ways, 4 sets, 2 MSHRs, data array stand-in
     - host ownership, device ownership, writes applied
     - smtbmc bitwuzla
     - 17
     - Pass, 20 min
     - ``formal-bank``
   * - ``ntw_bank``
     - 2 ports, 2 ways, 4 sets, 2 MSHRs, data array stand-in
     - queue head, snoops, MSHRs, chains within their bounds
     - smtbmc bitwuzla
     - 20
     - Fail at step 19 (queue head), 21 min
     - ``formal-bank``

The two bank rows come from one run of each task at depth 20 (the ownership
row taken once depth 17 had passed), on a machine at a load average between 25 and 35. The
times are the solver's. The ownership task passed step 12 in under 2 minutes,
and steps 14 to 16 took 5 to 6 minutes each. Model preparation took 2 minutes
for the progress task and 20 minutes for the ownership task, which ran while
the machine was swapping.

``make formal`` runs in CI. Its proofs are the router bmc task, both replay
buffer tasks, the three MSHR tasks and the combining unit tasks, each under
``PROOF_TIMEOUT``. The bank tasks (``make formal-bank``) are not part of
``make formal``, because their run times at the depths above are well past a
few minutes (see `Not proved`_).

``formal-sva-router`` runs the router testbench of the large and small builds
with the router checker bound, and ``formal-sva-mshr`` runs three bank tests
(``one_set``, ``snoops_one_set``, ``atomics_snoops``) with the MSHR, replay
buffer, bank ownership and bank progress checkers bound. In simulation the
router checker watches every accepted request in turn. The concurrent forms
were not separately shown to fail.

Every property except those named below the table was shown to fail once on a
fault planted in a copy of the RTL outside the repository:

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
   * - Host ownership
     - a GRANT_S fill written E
     - 12
   * - Device ownership
     - a host-bias answer taken as device bias
     - 14
   * - Writes applied
     - S allowed for a write hit (other bank assertions removed)
     - not reached at depth 16

For the faults that other properties catch first, the other assertions were
removed from the scratch copy, so that the failure shows the property under
test. The writes-applied fault needs a fill in S and a later write hit on the
same line, which takes more than 16 cycles after reset, so that property has
not been shown to fail in the proof. The progress properties and the
concurrent forms of the bank properties have not been shown to fail either.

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
* Exclusive ownership in ``ntw_bank`` beyond the depth of its task (see
  `Bank ownership`_), and with line operations, range operations, flips, snoops
  to device-bias pages and data array errors, none of which the wrapper
  drives.
* Bounded completion in ``ntw_bank`` (see `Bank progress`_), whose task fails
  at step 19 on the queue head bound, and beyond the depth of its task. Note that a wait is counted from the cycle it starts, so a wait
  that starts late in the run is checked only up to the depth. The write
  buffer of the data array, which can stall the bank, is left out by the
  stand-in.
