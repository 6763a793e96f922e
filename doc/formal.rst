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
or 1,500 for the bank tasks) or a task without a status counts as a failure.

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
       the entries pushed in a cycle always fit. The credits, the queued
       entries, the entries in the slot registers and a pop whose credit
       returns in the next cycle add up to ``queue_depth``.

The bound on progress is counted in pops because the router cannot leave a
queue faster than its bank pops it. The bank's own bound is not proved (see
`Not proved`_).

The proof is unbounded. The ``prove`` task runs k-induction of length 3 with
smtbmc and yices. For the proof only, the checker adds the invariants below,
so that any three consecutive states that meet every assertion are followed by
a fourth that meets them too. An entry's place is its index from the queue head, or one of the two
slot registers, which push behind the queued entries. The rank of a place is
the number of entries ahead of it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Invariant
     - Statement
   * - Queue pointers
     - The tail pointer is the head pointer plus the count, modulo
       ``queue_depth``, and slot 1 holds an entry only with slot 0.
   * - Single entries
     - An entry that is not a group carries its head port and no other.
   * - Tag carriers
     - A tag of a port is carried by at most one entry of all places, and only
       while it is in flight.
   * - First token
     - Exactly one place carries the first token, in its own bank. The entry is
       intact, it sits in a slot register in the cycle after acceptance and in
       the queue from then on, and its rank plus the other pops counted so far
       is below ``queue_depth``.
   * - Second token
     - The second token is carried in its bank, at a higher rank than the first
       token while the first is still queued.
   * - Stale token
     - A token that has left is no longer valid and its tag is not in flight.
   * - Refusals
     - A port whose request was refused is still held, and its rank behind its
       bank's rotation pointer plus the refusals counted so far is below
       ``num_ports``.

The invariants read the entry registers of the queue, which the formal
configuration builds from flops, and need a power-of-two ``queue_depth``. A
queue built on RAM halves, as a larger entry count selects, is checked in
simulation only. The ``cover`` task shows within depth 12 that each port's
token leaves after ``queue_depth - 1`` other pops (steps 6 and 7), that a
request is refused once with credit (step 4) and that an ordered pair leaves
(step 4).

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

An allocation may be a hold (``decide_mshr_alloc_hold_s2``), as the bank
makes one for a request that hits a flushed line whose writeback is still in
the eviction buffer. The wrapper gives a hold the eviction wait, no upgrade and
no chain, as the bank does, and the release arrives freely.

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
re-arm, that a fill pass applies a chain, that a chain reply leaves, that a
hold's replay completes and re-arms, and that an MSHR is freed, within its
depth.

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
that the count stays below 44.

The bound follows from ``ntw_mshr``. A snoop parked on an MSHR without a grant
is offered at once, because the host sends no grant while it is held. A snoop
parked on a granted MSHR is offered once the MSHR is active, its fill has
passed S2, no replay of it is in flight and the replays parked ahead of the
snoop (``snoop_ahead``, at most the 4 replay entries) are done. The longest
wait is that of an MSHR granted on a device-bias answer, which still has its
device memory read to make. The rows follow those of the snoop bound in the
interface specification, at the latencies above.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Step
     - Cycles
     - Basis
   * - Device memory read presented and taken
     - 4
     - The other MSHR's read may hold the channel first, 2 cycles each
   * - Device memory read answered
     - 4
     - Answer latency
   * - Fill of the line's MSHR taken at S0
     - 4
     - The other MSHR's fill may go first (round robin), 2 cycles each
   * - Fill pass to S2
     - 2
     - S1 and S2
   * - Requests parked before the snoop
     - 28
     - 4 replay entries, 7 cycles each: the replay is offered and held (1),
       S0 takes the other MSHR's replay, which the round robin puts first
       (1), it is offered again (1), S0 takes a fill of the other MSHR (1, at
       most one in 7 cycles because that MSHR needs at least 9 cycles from
       one fill to the next), S0 takes it (1), then S1 and S2 (2)
   * - Snoop offered at S0
     - 1
     - Held one cycle, then taken
   * - Total
     - 43
     - Counted cycles before the take, so the count stays below 44

The replay row is within the 8 cycles per replay entry of the interface
specification. The specification's other rows (bias lookups, table reads,
eviction writes, other snoops and the snoop pass) are outside the unit or are
not counted here.

The ``snoop_cover`` task shows a snoop parked on a granted MSHR that still has
its device memory read to make, with all 4 replay entries parked ahead of it,
at step 7, so the longest wait can start by that step. To check a wait that
starts there against its whole bound, the ``snoop_bmc`` task would need depth
53 (the park at step 7, the first held cycle at step 8 and 44 counted cycles).
Step 51 of a run to depth 53 did not finish in 20 minutes, so the task runs to
depth 51, which passes in about 3 minutes. It checks the bound for snoops
parked by step 5. A snoop parked at step 6 or 7 is not checked against it,
because its count can reach only 43 or 42 within the depth. The wrapper is not
cut to start the wait earlier, because fewer replay entries or MSHRs would
change the rows of the bound that the task checks. abc ``pdr``, run before the
host rule was added, did not decide the property in 15 minutes. The earlier
bound of 40
was found by search: a run with a bound of 32 failed at step 40 after a wait of
the kind above with three replays ahead.

Bank ownership
==============

The wrapper in ``dv/formal/bank/`` drives ``ntw_bank`` with an abstract host,
device memory and bias tracker. For the ownership tasks it builds the bank with
one set and two ways (``CfgFormal`` with ``num_sets`` of 1), so four lines
(tags 0 to 3) compete for the two ways. Tags 2 and 3 are device memory, and
each of them is a page of its own. The queue head is a single READ, WRITE or
64-bit ADD from either port, held until it is popped. The data array is
replaced in the proof by ``ntw_data_array_stub.sv``, which keeps the real read
timing (data at S4, two cycles after the S2 read) but returns zero data
without check-bit errors, and whose write buffer never reports
``wb_almost_full``. Data from the host and device memory is zero as well. The
wrapper keeps a line by its tag and set bits, the only address bits its lines
use.

The script in ``bank.sby`` then cuts the word data out of the model with Yosys
``cutpoint``, which replaces a signal by a free value in every cycle and lets
the logic that only fed it fall away:

* every register and memory word of 512 bits (line data),
* the operands that S1 hands to the combining unit, the level and segment maps
  of the combining unit and the map pool of the chains,
* the atomic unit's result and start value at S6.

The last two decide only data and whether an atomic writes its word, which is
then free (a write that leaves the value unchanged is skipped). A cut can only
add behaviour, so a property that passes with it also passes without it, and a
failure must be checked against the uncut design. The model that the solver
sees has about 4,600 latches. The environment keeps these rules:

* Every handshake of the bank is taken in the cycle it is presented. Every
  host request, device memory read and write, and bias lookup is answered one
  or two cycles after its handshake.
* A host answer names a request that is waiting and has a kind the grant table
  allows: WB_ACK for WRITEBACK, GRANT_S or GRANT_E for RD_SHARED, GRANT_E or
  GRANT_M otherwise. Grants always carry data.
* The host answers no request for a line while a snoop of that line is
  outstanding, as a home agent that serializes the two, and the answer's two
  cycles count again from the snoop response. This is stricter than the host
  rules of the interface specification, which order only a grant before a
  later snoop.
* Snoops use ids 0 and 1 and are held until taken. A snoop never names a line
  that already has a snoop outstanding or a host request waiting. Snoops of
  device-bias pages reach the bank as well. The host agent hands most of them
  to the tracker, so this adds behaviour.
* A range flush or invalidate of any span of the four lines may be presented
  at any time and is held until taken.
* The tracker keeps a table bit for each device memory page, which starts
  free. A flip to device bias picks a host-bias page, raises
  ``bias_bank_flip_protect`` and sends ``LOP_ACQUIRE`` for its line until the
  bank reports it owned while no snoop of the line is open. It may instead
  give up after an acquisition that does not own the line. It then raises
  ``bias_bank_flip_frozen`` and ``bias_bank_flip_committed``, sends
  ``LOP_TO_DEVICE`` and writes the table bit. A flip to host bias, as the snoop
  context starts it after a snoop of a device-bias page, sends
  ``LOP_INVALIDATE`` for the line and then clears the table bit. The two flips
  never share a page. Each operation is held until the bank takes it.
* A bias answer gives the table bit of the page. A lookup of a page waits from
  the commit of a flip to device bias, and through a flip to host bias, until
  the table bit is written.
* Reset is applied in the first cycle only. The wrapper drives it from a
  register rather than assuming it, so that the solver starts from the reset
  state and can drop the registers that keep their reset value.

The checker ``rtl/assert/ntw_bank_formal_sva.sv`` follows one line, chosen
freely at the start among the wrapper's lines. It records which host requests
are for that line and marks the line owned when one of them is answered GRANT_E
or GRANT_M. A snoop response for the line or a WRITEBACK without ``keep``
clears the mark. It also records which bias lookups are for the line's page and
keeps the last bias answered for them. A ``LOP_TO_DEVICE`` taken by the bank
marks the page device bias as well, because the tracker sends it only once the
flip has committed.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - Host ownership
     - Every tag write of E or M to the line happens while the line is owned.
   * - Device ownership
     - Every tag write of DC or DD to the line happens while its page was last
       answered device bias or converted by its flip.
   * - Writes applied
     - A write, atomic or group that S2 applies to the line (a hit that needs
       ownership) happens while the line is owned or its page is device bias.

A chain is applied only at its fill pass, whose tag write is M or DD, so the
first two properties cover chains. Each property runs as a task of its own
(``own_host``, ``own_device``, ``own_apply``), because abc ``bmc3`` reaches a
single property several steps deeper than the three together in the same time.
A task of depth N checks steps 0 to N-1. The properties are bounded, so a
depth says how far after reset the bank is checked.

The depth must contain the cases below. The checker states them as
reachability points. Covers on this model are slow to reach with smtbmc (a
cover run of all of them spent six minutes on step 11), so each case has a
witness task that states it as an assertion that it never happens. abc
``bmc3`` breaks that assertion at the first step the case is reached, and
``make formal`` counts a witness task as passed only when it fails within its
depth and prints that step.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Task
     - Case
     - First step
   * - ``reach_apply``
     - a write or atomic hit applied at S2 to the line on a device-bias page
     - 13
   * - ``reach_fill``
     - a fill that writes DD, which a chain's fill does, on a device-bias page
     - 11
   * - ``reach_chain``
     - a request that joins or starts a chain at S2 on a device-bias page
     - 7
   * - ``reach_snoop``
     - a write applied to the line, then a snoop answered from it as a
       device-bias line (DC, DD or converted)
     - 14
   * - ``reach_upgrade``
     - a fill of the line in S, an upgrade of it at S2, then a write applied
     - 19
   * - ``reach_convert``
     - a flip's ``LOP_TO_DEVICE`` writing DC or DD to the line while the flip
       is committed, then a write applied
     - 19
   * - ``reach_hold``
     - a request that hits the line while its range-flush writeback is in the
       eviction buffer, held in an MSHR, then a write applied at its replay
     - 21
   * - ``reach_regrant``
     - a snoop response that takes the owned line, a second owning grant for
       it, then a write applied
     - not by step 20

The ownership tasks run to depth 16 (steps 0 to 15), which is as deep as they
finish in CI's time. Steps 13, 14 and 15 of ``own_host`` took 29, 123 and 379
seconds at a load average near 30, so each step takes about three times as
long as the one before. A second attempt with 2 replay entries and 2
combining-buffer entries took 4.6 minutes for step 15 as well. The first four cases are inside that
depth, and the witness tasks for them run to depth 16 in ``make formal``. The
upgrade of a shared fill, the flip's conversion and the held line are reached
only after it, and the second grant after a snoop was not reached by step 20
(the run was stopped in step 21 after 6 minutes), so the ownership properties
are not checked in these four cases, except that a run of ``own_device`` alone
passed steps 0 to 19 and so covers the conversion for device ownership (see
`Results`_). Their witness tasks run to depth 24 in ``make
formal-bank-reach-deep``, which is not part of ``make formal``.

abc ``pdr`` was tried on the earlier four-set model, without flips or range
operations, with all ownership properties and with all progress bounds.
Neither run had converged when it was stopped, the first after 8 minutes at
frame 11 and the second after 6 minutes at frame 9, so no bank property is
unbounded.

Note that read_slang ignores the ``anyconst`` attribute and leaves such a
signal undriven, so it is free in every cycle. The free choices of the checker
and the wrapper are therefore flops that keep their free initial value and are
never written.

In simulation the same properties are concurrent assertions over every line
and page, bound into the bank testbench of ``formal-sva-mshr``.

Bank progress
=============

The progress tasks use the same wrapper with ``BANK_PROGRESS`` defined, at
the 4 sets of ``CfgFormal`` and 16 lines (two set bits and two tag bits). They
drive no range operations or flips, keep each device memory page's bias for
the whole run and send no snoop to a device-bias page. They add the
environment's latencies as assumptions:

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
step 27 and grew by a factor of 1.7 per step). The counters follow every wait
from the cycle it starts, so a task checks every wait that starts early enough
to pass its bound within the depth, whatever the cycle it starts in.

The longest waits start when the bank is full. The ``progress_full`` witness
task shows a queue head waiting while both MSHRs are valid and all 4 replay
entries are taken at step 17, so such a state is reachable by that step. A task
whose depth is that step plus its bound and one more step checks a wait that
starts from the full bank against its whole bound, as long as every cycle of it
is counted. The snoop intake and chain reply tasks run to that depth. The
queue head task would need depth 34, and step 30 alone took 5 minutes, so it
runs to depth 31. The snoop answer, MSHR and chain tasks would need depth 42,
and a run of ``progress_snoop`` to depth 42 took 8 minutes for step 36 alone,
so they stay at the depths below, which include the first step at which each
bound can be exceeded after reset. A wait that the environment's latencies stretch, or one
that starts later, is checked only up to the depth.

.. list-table::
   :header-rows: 1
   :widths: 24 10 14 52

   * - Task
     - Bound
     - Depth
     - Waits checked against the whole bound
   * - ``progress_head``
     - 16
     - 31
     - started by step 14
   * - ``progress_intake``
     - 8
     - 26
     - from the full bank (step 17)
   * - ``progress_snoop``
     - 24
     - 33
     - taken by step 8
   * - ``progress_mshr``
     - 24
     - 34
     - last parked on by step 9
   * - ``progress_chain``
     - 24
     - 36
     - started by step 11
   * - ``progress_reply``
     - 8
     - 26
     - from the full bank (step 17)

The MSHR bound first counted from the allocation alone, and the task failed at
step 33. In the trace an MSHR allocated at step 7 was granted and filled by
step 12, and READs to its line kept arriving from the queue every four or five
cycles. Every request to the line of a valid MSHR parks on it, so each READ
parked, replayed and kept the MSHR valid, and the MSHR had lived 24 counted
cycles at step 33 with every request answered in turn. An MSHR therefore stays
valid without a bound while requests to its line keep arriving, which the known
issues list, and the bound now starts again at each request that parks on the
MSHR or joins its chain. With that change step 33, the last step of the task,
passes in 40 seconds, while step 34 did not finish in 7 minutes. With the change to
``ntw_mshr`` that takes no parked request after an MSHR's first fill pass,
which is not merged here, the bound counted from the allocation alone passed
steps 0 to 33, and step 34 did not finish in 9 minutes. The restart can be
dropped once that change is in.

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
tasks were added, at a load average near 15, and the first three after the
hold input was driven, at a load average near 30 (cover 28 s, bmc 46 s, pdr
19 s). The snoop bmc row was measured again after the derived snoop bound was
added, and the router rows with ``make formal-router`` after the induction
invariants were added.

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
     - all router properties and invariants above
     - smtbmc yices (k-induction)
     - unbounded
     - Pass, 22 s at a load average near 14
     - ``formal-router``
   * - ``ntw_bank_router``
     - 2 ports, 1 bank, depth 4
     - longest wait, refusal, ordered pair
     - smtbmc yices (cover)
     - 12
     - Pass, 7 s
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
     - a held snoop is taken within 44 counted cycles
     - abc bmc3
     - 51
     - Pass, 168 s at a load average near 30
     - ``formal-mshr``

The bank tasks run ``ntw_bank`` at 2 ports, 2 ways and 2 MSHRs with the data
array stand-in and the word data cut, with one set for the ownership and
witness tasks and 4 sets for the progress tasks. The times below were measured
by running each task with SymbiYosys on its own, at most three at a time, on
the machine shared with other jobs at a load average near 30, so they are
upper figures. About two minutes of each task is model preparation.

.. list-table::
   :header-rows: 1
   :widths: 24 36 16 10 14

   * - Task
     - Property or case
     - Engine
     - Depth
     - Status
   * - ``own_host``
     - host ownership
     - abc bmc3
     - 16
     - Pass, 668 s
   * - ``own_device``
     - device ownership
     - abc bmc3
     - 16
     - Pass, 169 s
   * - ``own_apply``
     - writes applied
     - abc bmc3
     - 16
     - Pass, 309 s
   * - ``reach_apply``
     - write or atomic hit on a device-bias line
     - abc bmc3 (witness)
     - 16
     - Reached at step 13, 127 s
   * - ``reach_fill``
     - DD fill on a device-bias page
     - abc bmc3 (witness)
     - 16
     - Reached at step 11, 169 s
   * - ``reach_chain``
     - chain on a device-bias page
     - abc bmc3 (witness)
     - 16
     - Reached at step 7, 165 s
   * - ``reach_snoop``
     - device-bias snoop of a written line
     - abc bmc3 (witness)
     - 16
     - Reached at step 14, 138 s
   * - ``reach_upgrade``
     - upgrade of a shared fill, then a write applied
     - abc bmc3 (witness)
     - 24
     - Reached at step 19, 193 s of bmc
   * - ``reach_regrant``
     - second owning grant, then a write applied
     - abc bmc3 (witness)
     - 24
     - Not reached by step 20, stopped in step 21 after 6 minutes
   * - ``reach_convert``
     - flip's tag conversion, then a write applied
     - abc bmc3 (witness)
     - 24
     - Reached at step 19, 387 s of bmc
   * - ``reach_hold``
     - held line of a range flush, then a write applied
     - abc bmc3 (witness)
     - 24
     - Reached at step 21, 424 s of bmc
   * - ``progress_full``
     - full bank
     - abc bmc3 (witness)
     - 24
     - Reached at step 17, 145 s
   * - ``progress_head``
     - queue head
     - abc bmc3
     - 31
     - Pass, steps 0 to 30 in 612 s of a run to depth 34
   * - ``progress_intake``
     - snoop intake
     - abc bmc3
     - 26
     - Pass, 217 s
   * - ``progress_snoop``
     - snoop answer
     - abc bmc3
     - 33
     - Pass, steps 0 to 32 in 243 s of a run to depth 42
   * - ``progress_mshr``
     - MSHR
     - abc bmc3
     - 34
     - Pass, 212 s
   * - ``progress_chain``
     - chain
     - abc bmc3
     - 36
     - Pass, 698 s
   * - ``progress_reply``
     - chain reply
     - abc bmc3
     - 26
     - Pass, 164 s

A run of ``progress_snoop`` to depth 42 passed steps 0 to 36 and was stopped in
step 37, after step 36 had taken 8 minutes. A run of ``own_device`` to depth 24
passed steps 0 to 19, so device ownership holds through the flip's tag
conversion and the write applied after it (step 19), and took 997 seconds of
bmc for them. ``reach_upgrade``,
``reach_regrant``, ``reach_convert`` and ``reach_hold`` form
``make formal-bank-reach-deep``, which is not part of ``make formal``.

``make formal`` runs in CI. Its proofs are the router induction and cover
tasks, both replay buffer tasks, the five MSHR tasks, the combining unit tasks and the bank tasks
above except those of ``formal-bank-reach-deep``, each under its time-out
(``PROOF_TIMEOUT`` of 600 seconds, 1,500 for the bank tasks).

After the router induction was added, ``make formal-router`` took 25 s, and
``make formal-replay`` and ``make formal-mshr`` together 199 s, at a load
average near 20. ``make formal`` was not run as a whole after these changes. Measured alone at
a load average near 30, its bank tasks add up to 4,036 seconds and the router
and MSHR tasks to 615 seconds. The replay buffer and combining unit tasks were not
run again, and ``formal-sva-router`` and ``formal-sva-mshr`` passed. Spread over three jobs, the bank,
router and MSHR tasks come to about 26 minutes at that load, so ``make
formal`` is at the edge of CI's half hour there. The longest task is
``own_host`` (668 seconds). At the load averages of the earlier runs (8 to 18)
the same tasks took two to four times less.

``formal-sva-router`` runs the router testbench of the large and small builds
with the router checker bound, and ``formal-sva-mshr`` runs six bank tests
(``one_set``, ``snoops_one_set``, ``atomics_snoops``, ``maintenance``,
``maintenance_snoops``, ``flush_race``) with the MSHR, replay buffer, bank
ownership and bank progress checkers bound. The last three send bias line
operations, range walks and requests that hold on a flushed line. In simulation the
router checker watches every accepted request in turn. To show that the
concurrent forms run, a scratch copy of the checkers with every simulation
bound of the bank progress and MSHR snoop checkers set to 2 cycles was built
and run on the three tests. They stopped on the queue head, snoop answer, MSHR,
chain and MSHR snoop assertions. The snoop intake and chain reply assertions
did not fire, because no such wait in these tests exceeded 2 counted cycles.

Top-level bench
---------------

The top-level builds of both configurations compile the router, MSHR file and
replay buffer checkers, which bind themselves into every instance of their
unit. The router bounds follow from the build's ``cfg_t``, and the held snoop
bound is the build's total in the snoop bound table of the interface
specification:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Bound
     - Large build
     - Small build
   * - Refusals with credit (router)
     - 7
     - 3
   * - Other pops before a token leaves (router)
     - 7
     - 15
   * - Held snoop taken (MSHR file)
     - 1,506 cycles
     - 1,514 cycles

The held snoop bound is the build's whole snoop bound from the interface
specification, of which the wait of a held snoop is a part. It therefore
assumes, as the specification does, that the host holds
``host_snp_rsp_ready`` high and that device memory answers within 64 cycles.
Rules that a proof assumes are assertions in simulation: the requester's tag
rule for the router, and the bank's park, pop and read rules for the replay
buffer. The checkers start checking only after they have seen reset at a clock
edge, because in the top-level bench the first edge comes before the reset
synchronizer has cleared and every flop still holds its random start value.

The bank ownership and progress checkers do not wait for reset in this way.
Built into the small top-level bench, the progress checker of every bank fired
at that first edge in ``top_small_random`` and ``top_small_hot_word``, so
neither is part of the top-level builds.

With the three checkers bound, all 97 ``top_small`` tests of the test list
passed, as did ``top_large_random``, ``top_large_hot_cold``,
``top_large_hot_word``, ``top_large_hot_word_mixed``,
``top_large_port_hold_snoop`` and ``top_large_flip_hot_line``. No checker
assertion fired. The other large tests were not run with the checkers.

To show the bounds of the build firing, two faults were planted in scratch
copies. The router testbench of the small build, run on a copy whose rotation
pointer never moves, stopped at 1,879 ns on the refusal bound of port 3 (3
refusals with credit). The small top-level bench, built on a copy whose MSHRs
never offer a snoop held on a granted MSHR, failed ``grant_snoop`` (seed 8)
and ``port_hold_snoop`` (seed 141) on the held snoop bound of 1,514 cycles, at
3,917 ns and 4,153 ns, after the testbench had reported the snoop unanswered
1,515 cycles after its transfer.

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
   * - Credits (sum)
     - a returned credit never added back
     - 5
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
   * - Host ownership (one set, flips)
     - a flip's acquisition that finds the line in S writes it E and reports
       it owned
     - 13
   * - Device ownership (one set, range operations)
     - a range flush writes a dirty host line DC instead of E
     - 12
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
   * - Snoop held in an MSHR (bound 44)
     - the count of replays ahead of a held snoop never drops
     - 49

For the router, replay buffer and MSHR file faults that other properties catch
first, the other assertions were removed from the scratch copy, so that the
failure shows the property under test. Each bank and MSHR snoop fault was run
alone in its own scratch copy with the task of its property, which checks no
other property. The snoop answer, MSHR and chain faults fail only in the last
few steps of their depth, since a wait that starts at step 5 or 7 needs its
full bound and a round trip besides, which is the basis of those depths. The
MSHR fault also fails the MSHR bound as it now stands, because an MSHR that is
never freed exceeds 24 counted cycles after its last park.

The credit sum fault was run with every router assertion in place and failed
the credit sum first. The router faults of the table were run on the earlier
bounded proof. On the induction proof, the fault that reads the queue head one
entry late when two are held leaves the ``prove`` task undecided at length 3
(induction fails, so ``make formal-router`` fails), and a base case of depth 8
fails at step 4 on the tag carriers invariant. A rotation pointer that never
moves fails the refusals invariant at step 4, and a double push that moves the
tail by one place fails the queue pointers invariant at step 3. The two one-set ownership faults were run on the wrapper
with flips, range operations and device-bias snoops, each with the task of its
property at depth 16. The progress faults were run before the progress depths
were raised, and the bank ownership faults of the first two ownership rows on
the earlier four-set wrapper.

In simulation, the bank testbench built with a GRANT_S fill written E (the
host ownership fault above) and run as ``one_set`` stopped at 2,935 ns on the
concurrent host ownership assertion of ``ntw_bank_formal_sva``, before any
check of the testbench. The device ownership and writes-applied forms have not
been shown to fail in simulation.

Not proved
==========

The following were proved only to a bound, or not at all, and are otherwise
checked by simulation:

* Snoops held in an MSHR (``ntw_mshr``) parked after step 5, so the longest
  wait, which can start at step 7, is not checked against its whole bound (see
  `Snoops held in an MSHR`_), and replies still waiting in the combining buffer
  when an MSHR is freed, which the bank tracks outside the unit.
* Exclusive ownership in ``ntw_bank`` beyond step 15 (see `Bank ownership`_).
  The upgrade of a shared fill (step 19), the flip's tag conversion (step 19)
  and the held line of a range flush (step 21), each followed by a write
  applied, are reached only beyond that step, and the second owning grant
  after a snoop was not reached by step 20, so the ownership properties are
  not checked in these cases. Data array errors and write-buffer stalls are
  not driven.
* Bounded completion in ``ntw_bank`` for waits that start after the steps
  given in `Bank progress`_, which for the snoop answer, MSHR and chain bounds
  are earlier than the full bank of the ``progress_full`` witness, or that the
  environment's latencies stretch beyond the depth. Every bound counts only the
  cycles in which the bank waits on nothing outside it, so a wait in time is
  bounded only through the latencies of the wrapper. The progress tasks drive
  no flips, range operations or snoops of device-bias pages. The MSHR bound
  starts again at each request that parks on the MSHR, so the lifetime of an
  MSHR under a stream of requests to its line is not bounded (see the
  known issues). The write buffer of the data array, which can stall the bank,
  is left out by the stand-in, and the cut word data lets an atomic write or
  skip its word freely.
* The progress bounds of `Bank progress`_ are upper figures over the work
  listed for each, not sums derived cycle by cycle as the MSHR snoop bound is.
* No bank property is unbounded. abc ``pdr`` did not converge on the ownership
  or progress properties of the earlier four-set model (see `Bank
  ownership`_).
* The bank ownership and progress checkers run in the bank testbench of
  ``formal-sva-mshr`` only, and not in the top-level testbench (see
  `Top-level bench`_).
