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
``wb_almost_full``. Data from the host and device memory is zero as well. The
script in ``bank.sby`` then cuts the data path: every register and memory word
of 512 bits (line data) is replaced by a free value in every cycle (Yosys
``cutpoint``), and the logic that only fed them is removed, which takes the
model from about 14,800 flop bits to about 8,800. The cut can only add
behaviour, so a property that passes with it also passes without it, and a
failure must be checked against the uncut design. The environment keeps these
rules:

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
first two properties cover chains.

The task is set to depth 30. The checker also states the cases that the
depth must reach as cover points, and the ``reach`` task (cover mode) reports
the first step at which each is reached:

* a fill of the line in S, an upgrade of it at S2 and then a tag write of E or
  M,
* a snoop response that takes an owned line, followed by a second owning
  grant for it,
* an atomic or write hit applied at S2 to a line of a device-bias page,
* a fill that writes DD, which a chain's fill does, on a device-bias page,
* a request that joins or starts a chain at S2 on a device-bias page.

The ``reach`` task reached the chain on a device-bias page at step 10, the DD
fill at step 14 and the atomic hit on a device-bias line at step 16, and had
not reached the upgrade of a shared fill or the second grant after a snoop by
step 16, when it was stopped after 18 minutes. The ``own`` task found no
failure up to step 16 in 7 minutes (abc ``bmc3``, 3 minutes of them model
preparation) and was then stopped to free its core. Its checked steps
therefore cover the three device-bias cases but not the other two, and the
proof is bounded at step 16 until a run reaches depth 30.

Note that read_slang ignores the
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

A bound that counts every cycle of a wait would have to include these
latencies, the snoops that hold a grant back and every miss ahead of a
request. For a queue head that comes to far more cycles than a bounded proof
reaches (see below). The checker ``rtl/assert/ntw_bank_progress_formal_sva.sv``
therefore counts a wait only in the cycles in which the bank waits on nothing
outside it: no host request, writeback, device memory read or write, or bias
lookup of the bank is unanswered, and none of its output channels (host
request, writeback, device memory read and write, bias lookup, snoop response,
response lanes) is held by its receiver. In such a cycle only the bank decides
whether the wait ends. The environment's latencies lengthen a wait but never
enter its bound, so the bounds hold for any latency. Because the environment
answers within its latencies, a counted bound also bounds the wait in time.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Property
     - Bound
     - Statement and basis
   * - Queue head
     - 16
     - A queue head is popped within 16 counted cycles in which an MSHR is free
       and the issue window is not held after a cancel. A head that waits for
       an MSHR waits for the entries ahead of it, which the MSHR bound covers.
       Otherwise it waits for the tag sweep after reset (5 cycles) or for work
       that S0 takes first: the two queue entries in S1 and S2 that hold an
       MSHR reservation, the fill of each MSHR and the replays of the 4 replay
       entries.
   * - Snoop intake
     - 8
     - A presented snoop is taken within 8 counted cycles. It waits for a snoop
       response slot (2) and for the MSHR snoops and deferred snoops that S0
       takes first.
   * - Snoop answer
     - 24
     - A taken snoop is answered within 24 counted cycles: the snoop pass from
       S0 to the response register (8), and for a snoop parked in a granted
       MSHR, the fill pass and the replays ahead of it.
   * - MSHR
     - 24
     - An MSHR is freed within 24 counted cycles of its allocation: the
       presentation of its host request or device memory read, the fill pass
       (S0 to S2), the replay of each parked request (4 replay entries, S0 to
       S2 each), a parked snoop, and its chain replies. Requests parked on an
       MSHR replay before it is freed (see `MSHR file`_), so this bounds them.
   * - Chain
     - 24
     - An MSHR's chain is busy for at most 24 counted cycles in a row, from its
       first member at S2 to its last reply.
   * - Chain reply
     - 8
     - A chain reply is taken into its response lane within 8 counted cycles.
       It waits while S7 holds a reply for its port and until its lane has two
       free slots.

Analysis of the earlier failure
-------------------------------

With bounds that counted every cycle, the task failed at step 19 on the queue
head. In the counterexample an ADD (step 5) and a WRITE (step 6) to two lines
of set 2 missed, allocated both MSHRs at S2 (steps 7 and 8) and parked on
them. The next head, a READ presented at step 7, could not issue, because a
queue entry reserves an MSHR at issue and none was free. The host took the two
requests within 2 cycles each and granted them at steps 11 and 13, a snoop of
the first line parked in its granted MSHR at step 14, the fills passed S2 at
steps 15 and 16, and the first replay issued at step 18. At step 19 the head
had waited 12 cycles, all of them with both MSHRs busy. The head was not
starved: the bound was shorter than the MSHR waits it includes. Counting every
cycle, a head's bound must include the MSHR lifetimes ahead of it (with a full
issue window, more than one round of both MSHRs) and the environment's
latencies (a host, device memory or bias round trip of up to 7 cycles each,
and a snoop that holds a grant back). That is more than the 30 or so steps a
bmc run of this bank reaches, which is the reason for the counted form above.

Depth
-----

A bounded task checks a wait only when it can start early enough to pass its
bound within the depth. The tag sweep ends at step 5, a snoop is taken from
step 5, and the first MSHR is allocated at step 7. The progress task runs to
depth 36, so a snoop taken at step 5 can exceed its bound of 24 counted
cycles at step 30, and an MSHR allocated at step 7 can exceed its 24 counted
cycles at step 33, with a host or device memory round trip of 2 cycles (the
shortest the environment allows) uncounted in between. Later waits, and waits
stretched by longer latencies, are checked only up to the depth.

A first run with a chain reply bound of 2 counted cycles failed at step 22. A
chain reply of port 0 became valid while S7 held a reply for the same port in
two cycles in a row, and the reply register takes S7's reply first. Both
cycles were counted, so the bound was too short for the replies that S7 may
have in flight; it is now 8. The wait is not bounded when S7 keeps producing
replies for the port, which the known issues list.

With the bounds in the table, abc ``bmc3`` found no failure up to step 29
before the run was stopped at 36 minutes, at a load average between 15 and 45.
The task therefore has not passed at depth 36. Within step 29 the queue head,
snoop intake and chain reply bounds are checked (their faults fail at steps
17, 9 and 25), but the snoop answer, MSHR and chain bounds, which can first be
exceeded at steps 30, 33 and 33, are not yet checked on the bank without
faults.

In simulation the testbench has more snoop ids and MSHRs and random latencies,
and the same counters run with a bound of 5,000 counted cycles, so they catch a
stall only.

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
     - 2 ports, 2 ways, 4 sets, 2 MSHRs, data array stand-in, line data cut
     - host ownership, device ownership, writes applied
     - abc bmc3
     - 30
     - No failure to step 16, stopped after 7 minutes, not a pass
     - ``formal-bank``
   * - ``ntw_bank``
     - 2 ports, 2 ways, 4 sets, 2 MSHRs, data array stand-in, line data cut
     - reachability of the ownership cases
     - smtbmc bitwuzla (cover)
     - 30
     - 3 of 5 reached (steps 10, 14, 16), stopped at step 16, not a pass
     - ``formal-bank``
   * - ``ntw_bank``
     - 2 ports, 2 ways, 4 sets, 2 MSHRs, data array stand-in, line data cut
     - queue head, snoop intake and answer, MSHRs, chains and chain replies
       within their counted bounds
     - abc bmc3
     - 36
     - No failure to step 29, stopped after 36 minutes, not a pass
     - ``formal-bank``

The bank rows were measured with ``make formal-bank`` task by task, on the
same machine at a load average between 15 and 45. Model preparation took 3 to
7 minutes for the bmc tasks, whose script maps the bank to gates for abc, and
22 seconds for the cover task. The rest is the solver, whose time per step
grows quickly past step 25. With ``smtbmc bitwuzla`` and the line data kept,
the ownership task took 20 minutes to depth 17 and the progress task 21
minutes to depth 20 at a similar load.

``make formal`` runs in CI. Its proofs are the router bmc task, both replay
buffer tasks, the three MSHR tasks and the combining unit tasks, each under
``PROOF_TIMEOUT``. The bank tasks (``make formal-bank``, with a time-out of an
hour per task) are not part of ``make formal``, because each took more than 15
minutes on the loaded machine (see `Not proved`_).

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
   * - Queue head
     - S0 never takes a queue entry
     - 17
   * - Snoop intake
     - S0 never takes a host snoop
     - 9
   * - Snoop answer
     - the snoop response register never presents its head
     - 30
   * - MSHR
     - an MSHR is never freed
     - 33
   * - Chain
     - the response lanes never take a chain reply
     - 33
   * - Chain reply
     - the response lanes never take a chain reply
     - 25

For the faults that other properties catch first, the other assertions were
removed from the scratch copy, so that the failure shows the property under
test. The writes-applied fault needs a fill in S and a later write hit on the
same line, which takes more than 16 cycles after reset, and it was not run
again at the ownership task's new depth, so that property has not been shown
to fail in the proof.

The progress faults were planted together in one scratch copy of the bank,
each switched on by its own flop that keeps a free initial value, and one run
of abc ``bmc3 -a`` to depth 36 reported every assertion that fails and the
first step at which it does. Each property failed, at the step in the table,
in a trace that the solver chose, so a trace may have more than one fault
switched on. The MSHR and chain properties fail only in the last few steps of
the depth, since an MSHR allocated at step 7 needs 24 counted cycles and at
least one host or device memory round trip besides.

In simulation, the bank testbench built with a GRANT_S fill written E (the
host ownership fault above) and run as ``one_set`` stopped at 2,935 ns on the
concurrent host ownership assertion of ``ntw_bank_formal_sva``, before any
check of the testbench. The other concurrent forms have not been shown to
fail.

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
* Exclusive ownership in ``ntw_bank`` beyond step 16, the last step its
  task reached (see `Bank ownership`_), and with line operations, range
  operations, flips, snoops to device-bias pages and data array errors, none of
  which the wrapper drives.
* Bounded completion in ``ntw_bank`` beyond step 29, the last step its
  task reached (see `Bank progress`_). The MSHR and chain bounds are therefore
  not checked on the bank without faults. Every bound counts only the cycles in
  which the bank waits on nothing outside it, so a wait in time is bounded only
  through the latencies of the wrapper. A wait is counted from the cycle it
  starts, so a wait that starts late in the run is checked only up to the
  depth. The write buffer of the data array, which can stall the bank, is left
  out by the stand-in.
