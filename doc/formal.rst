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

In the top-level bench the checker follows every line, and the host may
deliver a grant while a snoop of the same line is open, which the proof's
environment excludes. The interface specification's rules for the host then
record the line as granted when the snoop's answer carries no data, so the
checker leaves the line as that grant left it (owned after GRANT_E or
GRANT_M). Within a clock edge the checker takes snoop answers and releases
first, then grants, then new snoops, in the order the host model takes them.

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
   * - ``reach_regrant_focus``
     - the same in the focused environment below
     - 23
   * - ``reach_upgrade_focus``
     - the upgrade case above in the focused environment below
     - 19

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

The focused environment (``BANK_REACH_FOCUS``) narrows the search to the
checker's line. Every queue head and every snoop names that line, no flip or
range operation is driven, and every host request, device memory read and
write, and bias lookup is answered exactly one cycle after its handshake. Every
trace of it is a trace of the full environment, so a case it reaches at a step
is reached at that step by the full environment, and a property that passes in
it holds for those traces only. In it the second owning grant after a snoop,
followed by a write applied, is reached at step 23, and ``own_host_focus`` and
``own_apply_focus`` check host ownership and writes applied to depth 24, which
includes that step and the upgrade of a shared fill (step 19 in the focused
environment as well). Host ownership and writes applied are therefore checked
in these two cases for the traces of the focused environment, and not for
those with other lines, flips, range operations or longer latencies beyond
step 15. The focused witness tasks ``reach_regrant_focus`` and
``reach_upgrade_focus`` and ``own_host_focus`` run in ``make formal``.
``own_apply_focus`` takes 17 minutes and would take ``make formal`` past CI's
half hour, so it runs in ``make formal-bank-long``, which is not part of
``make formal``. Two attempts were
made to reach the second grant within depth 16: the full environment, which
did not reach it by step 20, and the focused one, which reaches it at step 23.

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
and page, bound into the bank testbench of ``formal-sva-mshr`` and into both
top-level builds.

Bank progress
=============

The progress tasks use the same wrapper with ``BANK_PROGRESS`` defined. They
build the bank with one set, two ways, 2 MSHRs, 2 replay entries and 2
combining-buffer entries, so four lines (tags 0 to 3) compete for the two ways
and every queue of the bank fills within a few steps of reset. They drive no
range operations or flips, keep each device memory page's bias for the whole
run and send no snoop to a device-bias page. They add the environment's
latencies as assumptions:

* Every handshake the bank starts (host request, device memory read and write,
  bias lookup, snoop response, response lanes) completes within 1 cycle of its
  valid.
* Every open host request, device memory read and write, and bias lookup is
  answered one or two cycles after its handshake. A host request whose line
  is being snooped waits for the snoop response first, and its count starts
  again after that response.

A bound that counts every cycle of a wait would have to include these
latencies, the snoops that hold a grant back and every miss ahead of a
request. For a queue head that comes to more cycles than a bounded proof
reaches. The checker ``rtl/assert/ntw_bank_progress_formal_sva.sv``
therefore counts a wait only in the cycles in which the bank waits on nothing
outside it: no host request, writeback, device memory read or write, or bias
lookup of the bank is unanswered, and none of its output channels (host
request, writeback, device memory read and write, bias lookup, snoop response,
response lanes) is held by its receiver. In such a cycle only the bank decides
whether the wait ends. The environment's latencies lengthen a wait but never
enter its bound, so the bounds hold for any latency. Because the environment
answers within its latencies, a counted bound also bounds the wait in time.
In the proof each counter is 6 bits wide and stops at its largest value, which
is enough for every bound below (16 bits in simulation).

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Property
     - Bound
     - Statement
   * - Queue head
     - 18
     - A queue head is popped within 18 counted cycles in which an MSHR is free
       and the issue window is not held after a cancel. A head that waits for
       an MSHR waits for the entries ahead of it, which the MSHR bound covers.
   * - Snoop intake
     - 4
     - A presented snoop is taken within 4 counted cycles.
   * - Snoop answer
     - 24
     - A taken snoop is answered within 24 counted cycles.
   * - MSHR
     - 31
     - An MSHR is freed within 31 counted cycles of its allocation, not
       counting the cycles in which its chain is busy, which the chain bound
       covers.
   * - Chain
     - 53
     - An MSHR's chain is busy for at most 53 counted cycles in a row, from its
       first member at S2 to its last reply.
   * - Chain reply
     - 12
     - A chain reply is taken into its response lane within 12 counted cycles.

Derivation of the bounds
------------------------

Each bound is a sum of the work that the wait can meet, in the manner of the
snoop bound table of the interface specification, and the rows are added
although no single wait meets all of them. The checker computes the sums from
the configuration. S0 takes, in this order, a deferred snoop, a snoop held in
an MSHR, a snoop from the host, a fill pass, a replay, a walker step and then
a queue entry. The wrapper sends no fp32 add and no group, and the data array
stand-in never reports ``wb_almost_full``, so S0 is never held for a sum or a
segment. The figures below use these rows of the design:

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Row
     - Cycles
     - Basis
   * - Tag sweep after reset
     - 2
     - One set swept, then ``sweep_done`` registered
   * - S0 to the decision at S2
     - 3
     - S0, S1 and S2
   * - S0 to the response register
     - 8
     - Snoop pass of the interface specification's snoop bound, and an S7
       reply
   * - Snoops ahead at S0
     - 4
     - 2 snoop ids, each issued at most twice (from the host, then from the
       deferred queue or its MSHR)
   * - Fill pass
     - 8
     - The snoops ahead (4), the other MSHR's fill (1), then S0 to S2 (3)
   * - Presentation
     - 4
     - A host request, or a bias lookup and a device memory read, each of
       which may wait 2 cycles behind the other MSHR's
   * - Upgrade after a shared fill
     - 12
     - A second presentation (4) and fill pass (8)
   * - Replay of a parked request
     - 3
     - S0 to S2. The replays of one MSHR are one at a time, and the other
       MSHR's replays fit between them because the 2 replay entries are shared
       between the MSHRs. This is within the 8 cycles per replay entry of the
       interface specification.

The bounds then come to:

* Queue head, 18: the tag sweep (2), the two queue entries in S1 and S2 that
  hold an MSHR and replay reservation (2), the snoops ahead (4), the fill
  passes of both MSHRs (2), the replays of the 2 replay entries (2), the
  reissue of the 4 entries of the issue window after a cancel (4), and S1 and
  S2 of the last of them (2).
* Snoop intake, 4: the tag sweep (2) and the other snoop id issued twice (2).
  S0 takes a snoop ahead of everything else, and with 2 snoop ids and 2
  snoop response slots a slot is free whenever a snoop is presented.
* Snoop answer, 24: the first pass to its park at S2 (3), the other snoop id
  issued twice (2), the fill passes of both MSHRs at S0 (2) and S1 and S2 of
  its own (2), the 2 replays parked ahead of it (3 cycles each), its second
  issue and pass to the response register (8), and the other snoop's response
  ahead (1).
* MSHR, 31: presentation (4), fill pass (8), the replays of the 2 replay
  entries (6), a parked snoop issued (1) and an upgrade after a shared fill
  (12).
* Chain, 53: presentation (4), fill pass (8), an upgrade after a shared fill
  (12), S2 to S7 of the fill pass that applies the chain (5), and one reply
  of each of the 2 members, each within the chain reply bound (24).
* Chain reply, 12: a reply enters its lane only in a cycle without an S7
  reply for its port and with two free lane slots, and after the replies the
  reply store holds for the port. It waits for the S7 replies of S1 to S7
  (7), one lane drain (1), and the stored replies of the 2 replay entries and
  2 MSHRs (4). A queue entry reserves an MSHR at issue, so the S7 replies of a
  port do not run on longer than the operations in flight at this
  configuration.

Depth
-----

Each bound runs as a task of its own, because abc ``bmc3`` reaches a single
bound deeper than all six together. The counters follow every wait from the
cycle it starts, so a task checks every wait that starts early enough to
pass its bound within the depth, whatever the cycle it starts in. The checker
follows all waits at once rather than one chosen freely, which checks the same
waits and more.

The longest waits start when the bank is full. The ``progress_full`` witness
task shows a queue head waiting while both MSHRs are valid, both replay
entries are taken and both snoop ids are open at step 6, so such a state is
reachable by that step. The other waits need more than that state:

* ``progress_full_intake`` shows a queue head waiting, both MSHRs valid, both
  replay entries taken and a snoop presented and not taken at step 13, because
  a snoop can be presented only with a snoop id free.
* ``progress_full_chain`` shows the full bank with a chain busy at step 10.
* ``progress_full_reply`` shows the full bank with a chain reply waiting at
  step 14, because a chain reply waits only after its chain has been applied.

A task whose depth is the step of its witness plus its bound and one more step
checks a wait that starts from that state against its whole bound, as long as
every cycle of it is counted.

The ``progress_late`` witness task shows a run in which 12 snoops are
answered, which it reaches at step 57, so the environment's assumptions let
the bank keep working at least that deep. It takes 16 minutes and runs in
``make formal-bank-reach-deep``, which is not part of ``make formal``. An
earlier form of it, the full bank again at step 59 or later, was not decided
in 20 minutes.

.. list-table::
   :header-rows: 1
   :widths: 24 10 14 52

   * - Task
     - Bound
     - Depth
     - Waits checked against the whole bound
   * - ``progress_head``
     - 18
     - 25
     - from the full bank (step 6)
   * - ``progress_intake``
     - 4
     - 18
     - from the full bank with a snoop presented (step 13)
   * - ``progress_snoop``
     - 24
     - 31
     - from the full bank (step 6)
   * - ``progress_mshr``
     - 31
     - 38
     - from the full bank (step 6)
   * - ``progress_chain``
     - 53
     - 60
     - started by step 6
   * - ``progress_chain_full``
     - 53
     - 64
     - from the full bank with a chain busy (step 10)
   * - ``progress_reply``
     - 12
     - 27
     - from the full bank with a chain reply waiting (step 14)

``progress_chain_full`` takes 24 minutes, close to its time-out in ``make
formal``, so it runs in ``make formal-bank-long``, which is not part of ``make
formal``, and ``make formal`` runs the same bound as ``progress_chain`` to
depth 60, which checks the chain waits that start by step 6.

The MSHR bound counts from the allocation alone. An MSHR takes no parked
request after its first fill pass, so its replay list only shrinks from then
on and a stream of requests to its line cannot keep it valid.

In simulation the testbenches have more snoop ids and MSHRs and random
latencies. The snoop intake and snoop answer counters run with the build's
snoop bound from the interface specification (2,574 cycles large, 2,582
small). Each is a part of the wait from the snoop's transfer to its response,
and a counted cycle is a cycle of that wait, so the bound holds under the
specification's conditions and the cycles they leave out are not counted. The
specification gives no figure for the queue head, MSHR, chain and chain reply
waits. A queue head can wait behind every snoop that the host sends, and an
MSHR and its chain behind every snoop that takes the line again, so none of
them has a fixed bound, and their counters run with a stall bound of 5,000
counted cycles.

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

The bank tasks run ``ntw_bank`` at 2 ports, one set, 2 ways and 2 MSHRs with
the data array stand-in and the word data cut, and the progress tasks with 2
replay entries and 2 combining-buffer entries. The times below were measured
by running each task with its make target (``formal-bank-task-``,
``formal-bank-witness-`` or ``formal-bank-deep-`` and the task name), at most
three at a time, on the machine shared with other jobs at a load average
between 15 and 30, so they are upper figures. About one and a half minutes of
each task is model preparation.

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
   * - ``own_host_focus``
     - host ownership, focused environment
     - abc bmc3
     - 24
     - Pass, 861 s
   * - ``own_apply_focus``
     - writes applied, focused environment
     - abc bmc3
     - 24
     - Pass, 1,024 s
   * - ``reach_regrant_focus``
     - second owning grant, then a write applied, focused environment
     - abc bmc3 (witness)
     - 24
     - Reached at step 23, 180 s
   * - ``reach_upgrade_focus``
     - upgrade of a shared fill, then a write applied, focused environment
     - abc bmc3 (witness)
     - 24
     - Reached at step 19, 151 s
   * - ``progress_full``
     - full bank
     - abc bmc3 (witness)
     - 16
     - Reached at step 6, 64 s
   * - ``progress_full_reply``
     - full bank, a chain reply waiting
     - abc bmc3 (witness)
     - 30
     - Reached at step 14, 99 s
   * - ``progress_full_chain``
     - full bank, a chain busy
     - abc bmc3 (witness)
     - 30
     - Reached at step 10, 87 s
   * - ``progress_full_intake``
     - full bank but for a snoop id, a snoop presented
     - abc bmc3 (witness)
     - 30
     - Reached at step 13, 112 s
   * - ``progress_late``
     - 12 snoops answered
     - abc bmc3 (witness)
     - 62
     - Reached at step 57, 962 s
   * - ``progress_head``
     - queue head, bound 18
     - abc bmc3
     - 25
     - Pass, 132 s
   * - ``progress_intake``
     - snoop intake, bound 4
     - abc bmc3
     - 18
     - Pass, 129 s
   * - ``progress_snoop``
     - snoop answer, bound 24
     - abc bmc3
     - 31
     - Pass, 106 s
   * - ``progress_mshr``
     - MSHR from allocation, bound 31
     - abc bmc3
     - 38
     - Pass, 133 s
   * - ``progress_chain``
     - chain, bound 53
     - abc bmc3
     - 60
     - Pass, 391 s
   * - ``progress_chain_full``
     - chain, bound 53
     - abc bmc3
     - 64
     - Pass, 1,437 s
   * - ``progress_reply``
     - chain reply, bound 12
     - abc bmc3
     - 27
     - Pass, 93 s

A run of ``own_device`` to depth 24
passed steps 0 to 19, so device ownership holds through the flip's tag
conversion and the write applied after it (step 19), and took 997 seconds of
bmc for them. ``reach_upgrade``,
``reach_regrant``, ``reach_convert``, ``reach_hold`` and ``progress_late``
form ``make formal-bank-reach-deep``, and ``own_apply_focus`` forms ``make
formal-bank-long`` with ``progress_chain_full``. Neither is part of ``make
formal``.

``make formal`` runs in CI. Its proofs are the router induction and cover
tasks, both replay buffer tasks, the five MSHR tasks, the combining unit tasks
and the bank tasks above except those of ``formal-bank-reach-deep`` and
``formal-bank-long``, each under its time-out (``PROOF_TIMEOUT`` of 600
seconds, 1,500 for the bank tasks).

Measured one target at a time at a load average between 15 and 30, the bank
tasks of ``make formal`` add up to 4,283 seconds (``own_host``, ``own_device``,
``own_apply`` and the four full-environment witness tasks were not run again,
because the parts of the wrapper and checker that they build did not change,
and their earlier figures are used). ``make formal-router`` took 25 seconds
after the router induction was added, and ``make formal-replay`` and ``make
formal-mshr`` together 199 seconds. The combining unit tasks were not run
again. The longest task is ``own_host_focus`` (861 seconds).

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

The top-level builds of both configurations compile the router, MSHR file,
replay buffer, bank ownership and bank progress checkers, which bind
themselves into every instance of their unit. The router bounds follow from
the build's ``cfg_t``, and the snoop bounds are the build's total in the snoop
bound table of the interface specification:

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
     - 2,574 cycles
     - 2,582 cycles
   * - Snoop intake and snoop answer (bank progress)
     - 2,574 counted cycles
     - 2,582 counted cycles
   * - Queue head, MSHR, chain and chain reply (bank progress)
     - 5,000 counted cycles
     - 5,000 counted cycles

The held snoop bound is the build's whole snoop bound from the interface
specification, of which the wait of a held snoop is a part. It therefore
assumes, as the specification does, that the host holds
``host_snp_rsp_ready`` high and that device memory answers within 64 cycles.
The bank progress counters leave out the cycles in which the bank waits on
anything outside it (see `Bank progress`_), so their snoop bounds need neither
condition. The same rule can make them weak in busy traffic, where a bank
seldom has no host request, device memory access or bias lookup open and few
cycles are counted. The share of counted cycles in the tests was not
measured. The queue head, MSHR, chain and chain reply bounds are stall
bounds (see `Depth`_). The ownership checker has no bound.

Rules that a proof assumes are assertions in simulation: the requester's tag
rule for the router, and the bank's park, pop and read rules for the replay
buffer. Every checker starts checking only after it has seen its unit's reset
asserted at a clock edge and then released. The unit's reset is the output of
the reset synchronizer, and in the top-level bench the first edge comes before
the synchronizer has cleared, while every flop still holds its random start
value.

With the five checkers bound, ``python3 dv/run_tests.py --filter top_small_
--jobs 2`` passed 101 tests, and the two that failed are known issues
(``top_small_three_reads_chain`` and ``top_small_flip_slow_host_lines``), which
stopped on checks of the testbench and on no checker assertion. This includes
``top_small_random`` (seed 16) and ``top_small_hot_word`` (seed 4), which an
earlier build had stopped on the progress checker at the first edge.
With the same checkers, 60 of the 104 ``top_large`` tests were run and passed:
the 12 that ``python3 dv/run_tests.py --filter top_large_ --jobs 2`` finished
before it was stopped, ``top_large_flip_snoop_in_mshr``, and every other test
with a time limit of 900 seconds or less except
``top_large_three_reads_chain``, a known issue. Those were run by name with
``run_tests.py`` or by their command in the test list, which passed when the
log held the line ``TEST PASSED``. No checker assertion fired. The 44 other large
tests (43 with time limits of 1,200 seconds or more, and
``top_large_three_reads_chain``) were not run with the bank ownership and
progress checkers.

To show the bounds of the build firing, three faults were planted in scratch
copies. The router testbench of the small build, run on a copy whose rotation
pointer never moves, stopped at 1,879 ns on the refusal bound of port 3 (3
refusals with credit). The small top-level bench, built on a copy whose MSHRs
never offer a snoop held on a granted MSHR, failed ``grant_snoop`` (seed 8)
and ``port_hold_snoop`` (seed 141) on the held snoop bound of 1,514 cycles
(the bound of the specification at that time), at 3,917 ns and 4,153 ns, after
the testbench had reported the snoop unanswered 1,515 cycles after its
transfer.
A small top-level bench built on a copy of the bank progress checker whose
snoop bound was 3 counted cycles stopped ``snoop_states`` (seed 7) at time 553
(clock edge 277) on the snoop answer assertion of bank 3.

Every property except those named below the table was shown to fail once on a
fault planted in a scratch copy of the RTL:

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
     - 19
   * - Snoop intake
     - S0 never takes a host snoop
     - 5
   * - Snoop answer
     - a snoop response never enters the response queue
     - 27
   * - MSHR (from allocation)
     - a request to the line of an MSHR past its first fill pass parks on it
       instead of waiting for it to free
     - 37
   * - Chain
     - the response lanes never take a chain reply
     - 59
   * - Chain reply
     - the response lanes never take a chain reply
     - 26
   * - Snoop held in an MSHR (bound 44)
     - the count of replays ahead of a held snoop never drops
     - 49

For the router, replay buffer and MSHR file faults that other properties catch
first, the other assertions were removed from the scratch copy, so that the
failure shows the property under test. Each bank and MSHR snoop fault was run
alone in its own scratch copy with the task of its property, which checks no
other property. The progress faults were run on the one-set progress wrapper,
each with its task at the depth given in `Bank progress`_, except the chain
reply fault, which was run at depth 40. At the first chain reply depth of 19
that fault passed, because no chain reply waits by step 6, and the depth now
starts from the full bank with a chain reply waiting (step 14). The MSHR and
chain faults fail in the last steps of their depth, since a wait that starts
from the full bank needs its whole bound. The MSHR fault is the one that the
change to take no parked request after an MSHR's first fill pass removed. A
further fault, a host snoop taken at S0 only when no fill pass is offered, did
not fail the snoop intake bound of 4 at depth 11 or at the present depth of
18, so that bound is not shown to be tight.

The credit sum fault was run with every router assertion in place and failed
the credit sum first. The router faults of the table were run on the earlier
bounded proof. On the induction proof, the fault that reads the queue head one
entry late when two are held leaves the ``prove`` task undecided at length 3
(induction fails, so ``make formal-router`` fails), and a base case of depth 8
fails at step 4 on the tag carriers invariant. A rotation pointer that never
moves fails the refusals invariant at step 4, and a double push that moves the
tail by one place fails the queue pointers invariant at step 3. The two one-set ownership faults were run on the wrapper
with flips, range operations and device-bias snoops, each with the task of its
property at depth 16. The bank ownership faults of the first two ownership rows
were run on the earlier four-set wrapper.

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
  not checked in these cases with the full environment. The focused
  environment reaches the second grant at step 23 and checks host ownership
  and writes applied to depth 24 there, for its own traces only. Data array
  errors and write-buffer stalls are not driven.
* The chain bound from the full bank with a chain busy in ``make formal``,
  which runs it to depth 60 (waits started by step 6). The run to depth 64 is
  in ``make formal-bank-long``. Writes applied in the focused environment to
  depth 24 is likewise only in ``make formal-bank-long``.
* Bounded completion in ``ntw_bank`` at any configuration other than the
  one-set progress wrapper (2 MSHRs, 2 replay entries, 2 combining-buffer
  entries, 2 snoop ids), with latencies longer than those of the wrapper, or
  for waits that the latencies stretch beyond the depth. Every bound counts
  only the cycles in which the bank waits on nothing outside it, so a wait in
  time is bounded only through the latencies of the wrapper. The progress
  tasks drive no flips, range operations or snoops of device-bias pages. The
  write buffer of the data array, which can stall the bank, is left out by the
  stand-in, and the cut word data lets an atomic write or skip its word
  freely.
* The progress bounds of `Bank progress`_ are sums of rows, added although no
  single wait meets all of them, so a fault that lengthens a wait but keeps it
  within its sum is not caught. The faults that the bounds were shown to fail
  on keep a wait from ending.
* No bank property is unbounded. abc ``pdr`` did not converge on the ownership
  or progress properties of the earlier four-set model (see `Bank
  ownership`_).
* The queue head, MSHR, chain and chain reply waits in simulation, which are
  checked against a stall bound of 5,000 counted cycles only, because the
  interface specification gives no figure for them (see `Depth`_).
