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
task reports PASS. A missing tool, a time-out (``PROOF_TIMEOUT``, 600 seconds,
or 900 for the bank tasks) or a task without a status counts as a failure.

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
releases arrive freely for any MSHR index. Snoops are driven only in the snoop
tasks (see `Snoops held in an MSHR`_).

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

Snoops held in an MSHR
----------------------

The snoop tasks build the same wrapper with ``MSHR_SNOOP`` defined. An S2 that
holds no request may park a snoop on any valid MSHR that holds none, and S0 may
take the snoop that the unit offers, in which case it issues nothing else in
that cycle. The wrapper then states the latencies of the bank and its
environment as assumptions:

* S0 takes an offered snoop within 2 cycles, an offered fill within 2 cycles in
  which it takes no snoop, and an offered replay within 2 cycles in which it
  takes no snoop or fill. This is the order of the bank's S0 select.
* The host request, device memory read and bias lookup channels take a request
  within 2 cycles of its valid.
* An MSHR that waits for a host grant, a device memory read, a bias answer or
  an eviction release receives it within 4 cycles.
* The host answers no request of an MSHR while the MSHR holds a snoop of the
  line, as the bank wrapper's home agent does, and the grant's 4 cycles count
  from the cycle S0 takes the snoop. The interface specification's rules for
  the host allow a grant that crosses a snoop of its line, so that case is
  left to simulation.

The checker counts the cycles from the park of a snoop to the cycle S0 takes
it, except the cycles in which S0 takes the snoop of the other MSHR, which the
round-robin order may put first and whose rate only the host limits. It proves
that the count stays below 40. The wait covers the grant, the device memory
read, the fill pass and the replays parked ahead of the snoop (up to 4), each
of which competes with the other MSHR's fill and replays for S0.

The proof is bounded at depth 46, which abc ``bmc3`` finishes in about a minute.
In a run before the host rule was added, step 47 did not finish in 5 minutes.
The first MSHR is valid at step 4, and the ``snoop_cover`` task shows a snoop
parked on a granted MSHR with requests ahead of it at step 6 and a snoop taken
after a wait of 12 cycles at step 17. Only a snoop parked by step 5 can exceed
the bound within the depth, so the bound is checked for the first snoops after
reset. The bound is an upper figure found by search, not a derived one. A run
with a bound of 32 failed at step 40, in a trace in which a snoop parked at step
7 waited 32 counted cycles while its MSHR was granted, read device memory,
filled and replayed the requests parked ahead of the snoop, between fills and
replays of the other MSHR. Before the host rule above was added, a run with a
bound of 32 failed at step 39 in a trace in which the MSHR lost its grant on a
replay, offered the snoop, and was granted again before S0 took it. abc ``pdr``,
run before the host rule was added, did not decide the property in 15 minutes.

Bank ownership
==============

The wrapper in ``dv/formal/bank/`` drives ``ntw_bank`` with an abstract host,
device memory and bias tracker. The queue head is a single READ, WRITE or
64-bit ADD from either port, held until it is popped, to one of 16 lines (two
set bits and two tag bits, the upper two tags in device memory). The data
array is replaced in the proof by ``ntw_data_array_stub.sv``, which keeps the
real read timing (data at S4, two cycles after the S2 read) but returns zero
data without check-bit errors, and whose write buffer never reports
``wb_almost_full``. Data from the host and device memory is zero as well.

The script in ``bank.sby`` then cuts the word data out of the model with Yosys
``cutpoint``, which replaces a signal by a free value in every cycle and lets
the logic that only fed it fall away:

* every register and memory word of 512 bits (line data),
* the operands that S1 hands to the combining unit, the level and segment maps
  of the combining unit and the map pool of the chains,
* the atomic unit's result and start value at S6.

The last two decide only data and whether an atomic writes its word, which is
then free (a write that leaves the value unchanged is skipped). The cut takes
the model that the solver sees from about 10,100 latches to about 5,100. A cut
can only add behaviour, so a property that passes with it also passes without
it, and a failure must be checked against the uncut design. The environment
keeps these rules:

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
  in the first cycle only. The wrapper drives it from a register rather than
  assuming it, so that the solver starts from the reset state and can drop
  the registers that keep their reset value.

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

Each property runs as a task of its own (``own_host``, ``own_device``,
``own_apply``), because abc ``bmc3`` reaches a single property several steps
deeper than the three together in the same time. A task of depth N checks steps
0 to N-1, and each depth stops before the step at which the solver's time per
step grows from seconds to minutes on this machine:

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Task
     - Depth
     - Time per step near the depth
   * - ``own_host``
     - 18
     - step 17 in 32 s, step 18 not finished after 5 minutes
   * - ``own_device``
     - 20
     - step 19 in 43 s, step 20 in 3.6 minutes
   * - ``own_apply``
     - 18
     - step 17 in 46 s, step 18 in 4.4 minutes

The properties are therefore bounded, and a depth says how far after reset
the bank is checked, not how late a case may happen. The checker states the
cases that the depth must reach as cover points, and the ``reach`` and
``reach_host`` tasks (cover mode) report the first step at which each is
reached:

* a request that joins or starts a chain at S2 on a device-bias page,
* a fill that writes DD, which a chain's fill does, on a device-bias page,
* an atomic or write hit applied at S2 to a line of a device-bias page,
* a fill of the line in S, an upgrade of it at S2 and then a tag write of E or
  M,
* a snoop response that takes an owned line, followed by a second owning
  grant for it.

The ``reach`` task reaches the first three at steps 10, 14 and 16, so every
ownership task checks them. The last two take a host round trip, a fill pass,
a snoop or upgrade and a second round trip on the same line. A cover run of
all five cases with smtbmc bitwuzla had not reached either of them by step 16
after 16 minutes. The ``reach_host`` task with smtbmc yices had not reached
either by step 17 after 8 minutes and was stopped in step 18 after 16 minutes.
Neither case is therefore reached within steps 0 to 17, which the host
ownership and writes-applied tasks check, so the proof does not check the
upgrade of a shared fill or a second grant after a snoop, which the known
issues list. ``reach_host`` is not part of ``make formal``.

abc ``pdr`` was tried on the cut model with all ownership properties and with
all progress bounds. Neither run had converged when it was stopped, the first
after 8 minutes at frame 11 and the second after 6 minutes at frame 9, so no
bank property is unbounded.

Note that read_slang ignores the
``anyconst`` attribute and leaves such a signal undriven, so it is free in every
cycle. The free choices of the checker and the wrapper are therefore flops that
keep their free initial value and are never written.

In simulation the same properties are concurrent assertions over every line
and page, bound into the bank testbench of ``formal-sva-mshr``.

Bank progress
=============

The progress tasks use the same wrapper with ``BANK_PROGRESS`` defined, which
add the environment's latencies as assumptions:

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
In the proof each counter is 5 bits wide and stops at its largest value, which
is enough for every bound below (16 bits in simulation).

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
     - An MSHR is freed within 24 counted cycles of its allocation or of the
       last request that parked on it or joined its chain: the presentation
       of its host request or device memory read, the fill pass (S0 to S2),
       the replay of each parked request (4 replay entries, S0 to S2 each), a
       parked snoop, and its chain replies. Requests parked on an MSHR replay
       before it is freed (see `MSHR file`_), so this bounds them.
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

Each bound runs as a task of its own, because abc ``bmc3`` reaches a single
bound far deeper than all six together (one run of all six took 107 seconds to
step 27 and grew by a factor of 1.7 per step). A bounded task checks a wait only
when it can start early enough to pass its bound within the depth, so each depth
includes the first step at which the bound can be exceeded, and most include two
more. That step is where a planted fault that stops the wait first fails (see
`Results`_). The tag sweep ends at step 5, a snoop is taken from step 5, and the
first MSHR is allocated at step 7. The MSHR and chain waits also include a host
or device memory round trip of 2 cycles (the shortest the environment allows)
that is not counted.

.. list-table::
   :header-rows: 1
   :widths: 24 10 16 50

   * - Task
     - Bound
     - Depth
     - Earliest step the bound can be exceeded
   * - ``progress_head``
     - 16
     - 20
     - 17
   * - ``progress_intake``
     - 8
     - 12
     - 9
   * - ``progress_snoop``
     - 24
     - 33
     - 30
   * - ``progress_mshr``
     - 24
     - 34
     - 33
   * - ``progress_chain``
     - 24
     - 36
     - 33
   * - ``progress_reply``
     - 8
     - 28
     - 25

Only the first waits after reset are therefore checked against their full
bound. A wait that starts later, or that longer latencies stretch, is checked
only up to the depth.

The MSHR bound first counted from the allocation alone, and the task failed at
step 33. In the trace an MSHR allocated at step 7 was granted and filled by
step 12, and READs to its line kept arriving from the queue every four or five
cycles. Every request to the line of a valid MSHR parks on it, so each READ
parked, replayed and kept the MSHR valid, and the MSHR had lived 24 counted
cycles at step 33 with every request answered in turn. An MSHR therefore stays
valid without a bound while requests to its line keep arriving, which the known
issues list, and the bound now starts again at each request that parks on the
MSHR or joins its chain. With that change step 33, the last step of the task,
passes in 40 seconds, while step 34 did not finish in 7 minutes.

A first run with a chain reply bound of 2 counted cycles failed at step 22. A
chain reply of port 0 became valid while S7 held a reply for the same port in
two cycles in a row, and the reply register takes S7's reply first. Both
cycles were counted, so the bound was too short for the replies that S7 may
have in flight; it is now 8. The wait is not bounded when S7 keeps producing
replies for the port, which the known issues list.

In simulation the testbench has more snoop ids and MSHRs and random latencies,
and the same counters run with a bound of 5,000 counted cycles, so they catch a
stall only.

Results
=======

The run times were measured with ``make formal`` on an 8-thread machine shared
with other jobs at a load average between 12 and 18, so they are upper figures.
The MSHR rows were measured again with ``make formal-mshr`` after the snoop
tasks were added, at a load average near 15.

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
     - Pass, 9 s
     - ``formal-mshr``
   * - ``ntw_mshr``
     - 2 MSHRs, 4 replay entries, 4 combining-buffer entries
     - one MSHR per line, no MSHR freed with work or a chain reply pending
     - smtbmc yices
     - 20
     - Pass, 7 s
     - ``formal-mshr``
   * - ``ntw_mshr``
     - 2 MSHRs, 4 replay entries, 4 combining-buffer entries
     - one MSHR per line, no MSHR freed with work or a chain reply pending
     - abc pdr
     - unbounded
     - Pass, 3 s
     - ``formal-mshr``
   * - ``ntw_mshr``
     - 2 MSHRs, 4 replay entries, snoops driven
     - reachability of long snoop waits
     - smtbmc yices (cover)
     - 30
     - Pass, 12 s
     - ``formal-mshr``
   * - ``ntw_mshr``
     - 2 MSHRs, 4 replay entries, snoops driven
     - a held snoop is taken within 40 counted cycles
     - abc bmc3
     - 46
     - Pass, 73 s
     - ``formal-mshr``

The bank tasks run ``ntw_bank`` at 2 ports, 2 ways, 4 sets and 2 MSHRs with the
data array stand-in and the word data cut. The times were measured with ``make
formal-bank-own`` and ``make formal-bank-progress``, which run their tasks one
after another. The two targets ran at the same time, on the machine shared
with other jobs at a load average between 8 and 17. One to two minutes of each
bmc task is model preparation.

.. list-table::
   :header-rows: 1
   :widths: 24 36 16 10 14

   * - Task
     - Property
     - Engine
     - Depth
     - Status
   * - ``own_host``
     - host ownership
     - abc bmc3
     - 18
     - Pass, 109 s
   * - ``own_device``
     - device ownership
     - abc bmc3
     - 20
     - Pass, 181 s
   * - ``own_apply``
     - writes applied
     - abc bmc3
     - 18
     - Pass, 301 s
   * - ``reach``
     - chain, DD fill and atomic hit on a device-bias line
     - smtbmc yices (cover)
     - 17
     - Pass, 575 s
   * - ``progress_head``
     - queue head
     - abc bmc3
     - 20
     - Pass, 84 s
   * - ``progress_intake``
     - snoop intake
     - abc bmc3
     - 12
     - Pass, 69 s
   * - ``progress_snoop``
     - snoop answer
     - abc bmc3
     - 33
     - Pass, 59 s
   * - ``progress_mshr``
     - MSHR
     - abc bmc3
     - 34
     - Pass, 65 s
   * - ``progress_chain``
     - chain
     - abc bmc3
     - 36
     - Pass, 161 s
   * - ``progress_reply``
     - chain reply
     - abc bmc3
     - 28
     - Pass, 34 s
   * - ``reach_host``
     - upgrade and second grant
     - smtbmc yices (cover)
     - 30
     - Neither reached by step 17, stopped in step 18 after 16 minutes

``make formal`` runs in CI. Its proofs are the router bmc task, both replay
buffer tasks, the five MSHR tasks, the combining unit tasks and the bank tasks
above except ``reach_host``, each under its time-out (``PROOF_TIMEOUT`` of 600
seconds, 900 for the bank tasks). Run one after another, the bank tasks add
about 27 minutes to ``make formal`` (19 for the ownership tasks and 8 for the
progress tasks). ``own_host`` was run again alone at depth 18, at a load near
8, after its depth was raised from 17. The times vary with the load: the ``reach`` task took 54
seconds in an earlier run at a lower load, and 575 seconds in the run above.

``formal-sva-router`` runs the router testbench of the large and small builds
with the router checker bound, and ``formal-sva-mshr`` runs three bank tests
(``one_set``, ``snoops_one_set``, ``atomics_snoops``) with the MSHR, replay
buffer, bank ownership and bank progress checkers bound. In simulation the
router checker watches every accepted request in turn. To show that the
concurrent forms run, a scratch copy of the checkers with every simulation
bound of the bank progress and MSHR snoop checkers set to 2 cycles was built
and run on the three tests. They stopped on the queue head, snoop answer, MSHR,
chain and MSHR snoop assertions. The snoop intake and chain reply assertions
did not fire, because no such wait in these tests exceeded 2 counted cycles.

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
     - S allowed for a write hit
     - 14
   * - Queue head
     - S0 never takes a queue entry
     - 17
   * - Snoop intake
     - S0 never takes a host snoop
     - 9
   * - Snoop answer
     - a snoop response never enters the response queue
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
   * - Snoop held in an MSHR
     - the count of replays ahead of a held snoop never drops
     - 45

For the router, replay buffer and MSHR file faults that other properties catch
first, the other assertions were removed from the scratch copy, so that the
failure shows the property under test. Each bank and MSHR snoop fault was run
alone in its own scratch copy with the task of its property, which checks no
other property. The snoop answer, MSHR and chain faults fail only in the last
few steps of their depth, since a wait that starts at step 5 or 7 needs its
full bound and a round trip besides, which is the basis of those depths. The
MSHR fault also fails the MSHR bound as it now stands, because an MSHR that is
never freed exceeds 24 counted cycles after its last park.

In simulation, the bank testbench built with a GRANT_S fill written E (the
host ownership fault above) and run as ``one_set`` stopped at 2,935 ns on the
concurrent host ownership assertion of ``ntw_bank_formal_sva``, before any
check of the testbench. The device ownership and writes-applied forms have not
been shown to fail in simulation.

Not proved
==========

The following were proved only to a bound, or not at all, and are otherwise
checked by simulation:

* The router's abc pdr task (``prove`` in ``router.sby``) proved six of its nine
  assertions and left three undecided after ten minutes, so the router proof
  is bounded at depth 10 and the unbounded task is not part of ``make formal``.
* Snoops held in an MSHR (``ntw_mshr``) beyond depth 46, which checks the bound
  of 40 counted cycles only for a snoop parked by step 5 (see `Snoops held in
  an MSHR`_), and replies still waiting in the combining buffer when an MSHR
  is freed, which the bank tracks outside the unit.
* Exclusive ownership in ``ntw_bank`` beyond step 17 for host ownership, step
  19 for device ownership and step 17 for writes applied (see `Bank
  ownership`_). Within these depths the upgrade of a shared fill and a second
  grant after a snoop are not reached, so neither is checked. Line operations,
  range operations, flips, snoops to device-bias pages and data array errors
  are not driven.
* Bounded completion in ``ntw_bank`` beyond the depth of each progress task
  (see `Bank progress`_), so only the first waits after reset are checked
  against their full bound. Every bound counts only the cycles in which the
  bank waits on nothing outside it, so a wait in time is bounded only through
  the latencies of the wrapper. The MSHR bound starts again at each request
  that parks on the MSHR, so the lifetime of an MSHR under a stream of requests
  to its line is not bounded. The write buffer of the data array, which can
  stall the bank, is left out by the stand-in, and the cut word data lets an
  atomic write or skip its word freely.
* No bank property is unbounded. abc ``pdr`` did not converge on the ownership
  or progress properties (see `Bank ownership`_).
