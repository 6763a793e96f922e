=============
Formal proofs
=============

The proofs run SymbiYosys on single units. Yosys reads the sources with
``read_slang``. Each unit has a proof wrapper in ``dv/formal/<unit>/`` that
drives the unit's inputs freely, states the rules of the unit's environment as
assumptions and instantiates the unit's checker. A checker lives in
``rtl/assert/<module>_formal_sva.sv`` (``ntw_combine_sva.sv`` for the combining
unit). Under ``FORMAL`` it states each property as an immediate assertion,
which is the form Yosys takes. Otherwise it states the same property as a
concurrent assertion and is bound into every instance of its unit, so that
Verilator checks it in the unit testbenches and in both top-level builds (see
`Checkers in simulation`_).

A bounded task of depth N checks steps 0 to N-1, where step 0 is the reset
cycle. A ``prove`` task is unbounded. A witness task states a case that the
proof must reach as an assertion that it never happens, so that abc ``bmc3``
breaks it at the first step the case is reached. It passes only when that
assertion fails within its depth, and it prints that step.

Note that ``read_slang`` ignores the ``anyconst`` attribute and leaves such a
signal undriven, so it is free in every cycle. A free choice that must hold
for the whole run is therefore a flop that keeps its free initial value and is
never written.

Targets
=======

Each task prints its status and depth, and every task but those of the
combining unit its run time. A target fails unless every task it runs reports
PASS (for a witness task, REACHED). A missing tool,
a time-out or a task without a status is a failure.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Target
     - Tasks
     - Time-out per task
   * - ``formal-router``
     - router induction and cover
     - 600 s
   * - ``formal-replay``
     - replay buffer bmc and pdr
     - 600 s
   * - ``formal-mshr``
     - MSHR cover, bmc and pdr, snoop cover and snoop bmc
     - 600 s
   * - ``formal-combine``
     - combining unit bmc and pdr
     - none
   * - ``formal-bank-own``
     - ``own_host``, ``own_device``, ``own_apply``
     - 1,500 s
   * - ``formal-bank-reach``
     - ownership witness tasks within the ownership depth
     - 1,500 s
   * - ``formal-bank-progress``
     - ``progress_full`` and the six progress bound tasks
     - 1,500 s
   * - ``formal-sva-router``
     - router testbench of both builds with the router checker bound
     - none
   * - ``formal-sva-mshr``
     - six bank testbench tests with the MSHR, replay buffer, bank ownership
       and bank progress checkers bound
     - none
   * - ``formal-bank-reach-deep``
     - ownership witness tasks beyond the ownership depth, ``progress_late``
     - 3,600 s
   * - ``formal-bank-long``
     - ``own_host_focus``, ``own_apply_focus``
     - 3,600 s

``make formal`` runs every target above except ``formal-bank-reach-deep`` and
``formal-bank-long``, and runs in CI as ``make -j3 formal``, which must finish
within half an hour. Each bank task has a make target of its own
(``formal-bank-task-``, ``formal-bank-witness-``, ``formal-bank-deep-`` or
``formal-bank-long-`` followed by the task name), so that ``make -j`` spreads
them over the cores, and the longest ownership task is listed first, so that it
starts first.

Configurations
==============

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Wrapper
     - Configuration
   * - Router
     - ``CfgFormal``: 2 ports, 1 bank, queue depth 4. Only the opcode,
       ``size64``, the low 7 address bits and the low 2 tag bits of a request
       are free, and the other payload bits are zero.
   * - Replay buffer
     - ``CfgFormal``: 2 lists, 4 entries, one free line bit and two free tag
       bits.
   * - MSHR file
     - ``CfgFormal``: 2 MSHRs, 2 ways, 4 replay entries, 4 combining-buffer
       entries, two free line bits.
   * - Combining unit
     - 2 inputs, 4-bit words.
   * - Bank ownership
     - ``CfgFormal`` with 1 set: 2 ports, 2 ways, 2 MSHRs, 4 replay entries,
       4 combining-buffer entries, 2 eviction entries, 4-bit words. Four lines
       (tags 0 to 3) compete for the two ways, and tags 2 and 3 are device
       memory pages.
   * - Bank progress
     - As bank ownership, with 2 replay entries and 2 combining-buffer entries.

Bank router
===========

The wrapper presents a free request on each port in every cycle and holds it
until it is taken. The bank pops its queue head freely. A requester never
reuses a tag on a port while it is in flight, which the checker tracks with
one bit per port and tag.

Requests are followed as tokens. A free input chooses which accepted request of
a port becomes the first token, and a later accepted request of the same port
to the same line becomes the second.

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

The progress bound is counted in pops, because the router cannot leave a
queue faster than its bank pops it. The router's longest wait is the first
token's: ``queue_depth - 1`` pops of other entries, each taken by the bank,
after at most ``num_ports - 1`` refusals with credit.

The ``prove`` task runs k-induction of length 3 with smtbmc and yices and is
unbounded. For the proof only, the checker adds the invariants below. An
entry's place is its index from the queue head, or one of the two slot
registers, which push behind the queued entries. The rank of a place is the
number of entries ahead of it.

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

The wrapper appends, pops and reads the replay lists freely. Each parked entry
is known by its line and the tag of its head port. The environment keeps the
bank's rules: a park uses a free entry, only a nonempty list is popped or
read, a list is not read in the cycle its head leaves, and a park and a pop
never come in the same cycle, because S2 holds one operation. Note that the
list counts in ``ntw_mshr_replay`` rely on the last rule, because a park and a
pop on one list in the same cycle would lose the count.

The checker keeps reference lists in parking order and proves that every list
count equals the reference count, that the free count plus all list counts is
the number of entries, and that every read returns the reference head.
Together these show that a parked request replays in parking order and exactly
once.

MSHR file
=========

The wrapper models the bank around ``ntw_mshr`` with one operation per stage.
In every cycle S0 issues a request to any line, a fill pass or a replay pass
that the unit offers, or nothing. The request's S1 match is registered into
S2, where the bank's rules decide: a request whose MSHR is still valid parks
on it, and any other request may allocate a free MSHR and park on it. A fill
pass completes at S2, and a replay pass completes or re-arms its MSHR. Host
grants, device memory reads, bias answers and eviction releases arrive freely
for any MSHR index.

An allocation may be a hold (``decide_mshr_alloc_hold_s2``), as the bank
makes one for a request that hits a flushed line whose writeback is still in
the eviction buffer. The wrapper gives a hold the eviction wait, no upgrade and
no chain, as the bank does, and the release arrives freely.

The wrapper also instantiates ``ntw_mshr_chain``. A request may be marked as a
single combinable segment with a free member set, word and key, and at S2 it
joins the chain of its MSHR when the MSHR's chain is open and the chain unit
finds room and a fitting key, or of the MSHR it allocates. Maps, fill data and
the response lanes' readiness are free.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - One MSHR per line
     - No two valid MSHRs hold one line.
   * - No MSHR freed with work pending
     - An MSHR is never free while requests are parked on it or a fill or
       replay pass for it is between S0 and S2.
   * - No MSHR freed with a chain reply pending
     - An MSHR is never free while a reply of its chain is still in the
       combining buffer or a reply register.
   * - Snoop held in an MSHR
     - A snoop held in an MSHR is taken at S0 within 44 counted cycles (see
       `Snoops held in an MSHR`_).

The ``cover`` task shows that both MSHRs are allocated, that requests park on
a live MSHR or join its chain, that replays complete and re-arm, that a fill
pass applies a chain, that a chain reply leaves, that a hold's replay
completes and re-arms, and that an MSHR is freed, within its depth.

Snoops held in an MSHR
----------------------

The snoop tasks build the same wrapper with ``MSHR_SNOOP`` defined. An S2 that
holds no request may park a snoop on any valid MSHR that holds none, and S0 may
take the snoop that the unit offers, in which case it issues nothing else in
that cycle. The wrapper states the latencies of the bank and its environment
as assumptions:

* S0 takes an offered snoop within 2 cycles, an offered fill within 2 cycles in
  which it takes no snoop, and an offered replay within 2 cycles in which it
  takes no snoop or fill. This is the order of the bank's S0 select.
* The host request, device memory read and bias lookup channels take a request
  within 2 cycles of its valid.
* An MSHR that waits for a host grant, a device memory read, a bias answer or
  an eviction release receives it within 4 cycles.
* The host answers no request of an MSHR while the MSHR holds a snoop of the
  line, as the bank wrapper's home agent does, and the grant's 4 cycles count
  from the cycle S0 takes the snoop. The interface specification's host rules
  allow a grant that crosses a snoop of its line, so that case is left out.

The checker counts every cycle of a held snoop except those in which S0 takes
the snoop of the other MSHR first. A snoop parked on an MSHR without a grant
is offered at once. A snoop parked on a granted MSHR is offered once the MSHR
is active, its fill has passed S2, no replay of it is in flight and the
replays parked ahead of the snoop (``snoop_ahead``, at most the 4 replay
entries) are done. The longest wait is that of an MSHR granted on a
device-bias answer, which still has its device memory read to make. The rows
are those of the snoop bound in the interface specification that a held snoop
can meet, at the wrapper's latencies:

.. list-table::
   :header-rows: 1
   :widths: 26 24 8 42

   * - Step
     - Row of the snoop bound
     - Cycles
     - Basis
   * - Device memory read presented and taken
     - Fill of the line's MSHR
     - 4
     - The other MSHR's read may hold the channel first, 2 cycles each
   * - Device memory read answered
     - Fill of the line's MSHR
     - 4
     - Answer latency
   * - Fill of the line's MSHR taken at S0
     - Other work of the bank at S0
     - 4
     - The other MSHR's fill may go first (round robin), 2 cycles each
   * - Fill pass to S2
     - Fill pass and chain replies
     - 2
     - S1 and S2
   * - Requests parked before the snoop
     - Requests parked before the snoop
     - 28
     - 4 replay entries, 7 cycles each: the replay is offered and held (1),
       S0 takes the other MSHR's replay, which the round robin puts first
       (1), it is offered again (1), S0 takes a fill of the other MSHR (1, at
       most one in 7 cycles because that MSHR needs at least 9 cycles from
       one fill to the next), S0 takes it (1), then S1 and S2 (2)
   * - Snoop offered at S0
     - Snoop pass
     - 1
     - Held one cycle, then taken
   * - Total
     -
     - 43
     - Counted cycles before the take, so the count stays below 44

The replay row is within the specification's 8 cycles per replay entry. The
specification's other rows (snoop input register, bias lookups and table
reads, device memory writes, responses of other snoops and the output
register) lie outside the unit or after the take.

The ``snoop_cover`` task shows a snoop parked on a granted MSHR that still has
its device memory read to make, with all 4 replay entries parked ahead of it,
at step 7, so the longest wait can start by that step. A wait parked at step
7 is first held at step 8 and needs 44 counted cycles, so the ``snoop_bmc``
task would need depth 53 to check it against its whole bound.
``snoop_bmc`` runs to depth 51, which checks the bound for every snoop parked
by step 5. A snoop parked at step 6 or 7 is checked only for the 43 or 42
counted cycles that remain within the depth. Step 51 takes longer than all the
steps before it, and depth 53 does not finish within CI's half hour. Fewer
replay entries or MSHRs would start the wait earlier, but would change the
rows of the bound that the task checks.

Combining unit
==============

The wrapper drives ``ntw_combine`` with a free group at S1 in every cycle and a
free carry-in map at S4. The checker ``ntw_combine_sva`` divides the group into
segments by key as a reference, follows it through S2 to S5 and applies the
members serially to a start word, which is free in every cycle in the proof
(a free-running LFSR in simulation). Two rules of the bank are assumptions:
every member of a group is combinable, and the carry-in map is well formed and
fits the key of the group's first segment.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - Latency
     - A group at S1 leaves S5 exactly 4 cycles later, and nothing else
       leaves S5.
   * - S1 summary
     - The segment count, lead key and narrow flag that S1 reports match the
       reference segmentation.
   * - Segments
     - The segment count, each member's segment and each segment's key at S5
       match the reference.
   * - Prefix serial
     - Each member's prefix map, applied to the word at the start of its
       segment, gives the word that the serial application leaves before the
       member.
   * - Segment serial
     - Each segment's composed map, applied to the word at the start of the
       segment, gives the word that the serial application leaves after it.

``bmc_inputs2`` runs to depth 8 with smtbmc and yices, and ``prove_inputs2``
is unbounded with abc ``pdr``. At eight inputs neither yices nor bitwuzla
decided step 5, the first step at which a group reaches S5, within ten
minutes, so eight inputs are checked in simulation only.

Bank ownership
==============

The wrapper in ``dv/formal/bank/`` drives ``ntw_bank`` with an abstract host,
device memory and bias tracker. The queue head is a single READ, WRITE or
64-bit ADD from either port, held until it is popped. The data array is
replaced by ``ntw_data_array_stub.sv``, which keeps the real read timing (data
at S4, two cycles after the S2 read) but returns zero data without check-bit
errors, and whose write buffer never reports ``wb_almost_full``. Data from the
host and device memory is zero as well.

The script in ``bank.sby`` cuts the word data out of the model with Yosys
``cutpoint``, which replaces a signal by a free value in every cycle:

* every register and memory word of 512 bits (line data),
* the operands that S1 hands to the combining unit, the level and segment maps
  of the combining unit and the map pool of the chains,
* the atomic unit's result and start value at S6.

The last two decide only data and whether an atomic writes its word, which is
then free (a write that leaves the value unchanged is skipped). A cut only adds
behaviour, so a property that passes with it also passes without it, and a
failure must be checked against the uncut design. The model has about 4,600
latches. The environment keeps these rules:

* Every handshake of the bank is taken in the cycle it is presented. Every
  host request, device memory read and write, and bias lookup is answered one
  or two cycles after its handshake.
* A host answer names a request that is waiting and has a kind the grant table
  allows: WB_ACK for WRITEBACK, GRANT_S or GRANT_E for RD_SHARED, GRANT_E or
  GRANT_M otherwise. Grants always carry data.
* The host answers no request for a line while a snoop of that line is
  outstanding, as a home agent that serializes the two, and the answer's
  latency counts again from the snoop response. This is stricter than the
  host rules of the interface specification, which order only a grant before
  a later snoop.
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
  register, so that the solver starts from the reset state.

The checker ``rtl/assert/ntw_bank_formal_sva.sv`` follows one line, chosen
freely at the start among the wrapper's lines. It records which host requests
are for that line and marks the line owned when one of them is answered
GRANT_E or GRANT_M. A snoop response for the line or a WRITEBACK without
``keep`` clears the mark. It also records which bias lookups are for the
line's page and keeps the last bias answered for them. A ``LOP_TO_DEVICE``
taken by the bank marks the page device bias as well, because the tracker
sends it only once the flip has committed.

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
single property several steps deeper than the three together.

The proof must reach the cases below. Each has a witness task.

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Task
     - Case
     - First step
   * - ``reach_chain``
     - a request that joins or starts a chain at S2 on a device-bias page
     - 7
   * - ``reach_fill``
     - a fill that writes DD, which a chain's fill does, on a device-bias page
     - 11
   * - ``reach_apply``
     - a write or atomic hit applied at S2 to the line on a device-bias page
     - 13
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
     - not reached by step 20
   * - ``reach_upgrade_focus``
     - the upgrade case in the focused environment
     - 19
   * - ``reach_regrant_focus``
     - the second owning grant case in the focused environment
     - 23

The witness tasks of the first four cases run to depth 16 and those of the
focused environment to depth 24 in ``make formal-bank-reach``. ``reach_upgrade``,
``reach_convert``, ``reach_hold`` and ``reach_regrant`` run to depth 24 in
``make formal-bank-reach-deep``.

The ownership tasks run to depth 16 (steps 0 to 15). Each further step takes
about three times as long as the one before (steps 13, 14 and 15 of
``own_host`` took 29, 123 and 379 seconds in ``make formal-bank-task-own_host``
at a load average near 30), so depth 16 is as deep as they finish within CI's
half hour. The first four cases lie
within that depth. The upgrade of a shared fill, the flip's tag conversion and
the held line of a range flush are reached only after it, and the second owning
grant after a snoop is not reached by step 20, so the ownership properties are
not checked in these four cases in this environment. A run of the
``own_device`` task with its depth raised to 24 passed steps 0 to 19 and so
covers the tag conversion for device ownership.

The focused environment (``BANK_REACH_FOCUS``) narrows the search to the
checker's line. Every queue head and every snoop names that line, no flip or
range operation is driven, and every host request, device memory read and
write, and bias lookup is answered exactly one cycle after its handshake. Every
trace of it is a trace of the full environment, so a case it reaches at a step
is reached at that step by the full environment, and a property that passes in
it holds for those traces only. ``own_host_focus`` and ``own_apply_focus``
check host ownership and writes applied to depth 24 there, which includes the
second owning grant after a snoop (step 23) and the upgrade of a shared fill
(step 19). Both run in ``make formal-bank-long`` only, because each takes
longer than the time-out of a task in ``make formal``. The witness tasks of the
focused environment run in ``make formal``.

abc ``pdr`` did not converge on the ownership properties of the bank wrapper
at ``CfgFormal`` (four sets, without flips or range operations), so every bank
property is bounded.

In simulation the same properties are concurrent assertions over every line
and page. The host rules let a grant cross a snoop of its line, and a snoop
answer without data that arrives after the grant leaves the line as the grant
left it, so the simulation checker takes, in each cycle, snoop answers and
releases first, then grants, then new snoops. ``make bank-ownership`` (part of
``make formal``) runs the checker alone: the two crossed orders must pass, and
an answer with data, a snoop after the grant, a grant and snoop in one cycle
and a reset must each stop it at the following write hit.

Bank progress
=============

The progress tasks use the bank wrapper with ``BANK_PROGRESS`` defined, at the
progress configuration (2 MSHRs, 2 replay entries, 2 combining-buffer
entries, one set), so that every queue of the bank fills within a few steps of
reset. They drive no range operations or flips, keep each device memory page's
bias for the whole run and send no snoop to a device-bias page. They add the
environment's latencies as assumptions:

* Every handshake the bank starts (host request, device memory read and write,
  bias lookup, snoop response, response lanes) completes within 1 cycle of its
  valid.
* Every open host request, device memory read and write, and bias lookup is
  answered one or two cycles after its handshake. A host request whose line
  is being snooped waits for the snoop response first, and its latency counts
  again from that response.

The checker ``rtl/assert/ntw_bank_progress_formal_sva.sv`` counts a wait only
in the cycles in which the bank waits on nothing outside it: no host request,
writeback, device memory read or write, or bias lookup of the bank is
unanswered, and none of its output channels (host request, writeback, device
memory read and write, bias lookup, snoop response, response lanes) is held by
its receiver. In such a cycle only the bank decides whether the wait ends. The
environment's latencies lengthen a wait but never enter its bound, so the
bounds hold for any latency, and because the environment answers within its
latencies, a counted bound also bounds the wait in time. In the proof each
counter is 6 bits wide and stops at its largest value (16 bits in simulation).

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
     - 27
     - An MSHR's chain is busy for at most 27 counted cycles in a row, from its
       first member at S2 until the fill pass that applies it bases its
       entries at S5. The replies of a based chain drain after that, each
       within the chain reply bound.
   * - Chain reply
     - 12
     - A chain reply is taken into its response lane within 12 counted cycles.

The MSHR bound counts from the allocation alone. An MSHR takes no parked
request after its first fill pass, so its replay list only shrinks from then
on and a stream of requests to its line cannot keep it valid.

Derivation of the bounds
------------------------

Each bound is a sum of the work that the wait can meet, in the manner of the
snoop bound of the interface specification and the MSHR lifetime of the
architecture document, and the rows are added although no single wait meets
all of them. The checker computes the sums from the configuration. S0 takes,
in this order, a deferred snoop, a snoop held in an MSHR, a snoop from the
host, a fill pass, a replay, a walker step and then a queue entry. The wrapper
sends no fp32 add and no group, and the data array stand-in never reports
``wb_almost_full``, so S0 is never held for a sum or a segment.

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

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
     - The snoop pass row of the snoop bound, and an S7 reply
   * - Snoops ahead at S0
     - 4
     - 2 snoop ids, each issued at most twice (from the host, then from the
       deferred queue or its MSHR), as in the snoop bound's row for the other
       work of the bank at S0
   * - Fill pass
     - 8
     - The snoops ahead (4), the other MSHR's fill (1), then S0 to S2 (3)
   * - Presentation
     - 4
     - A host request, or a bias lookup and a device memory read, each of
       which may wait 2 cycles behind the other MSHR's
   * - Upgrade after a shared fill
     - 12
     - A second presentation (4) and fill pass (8), the re-arm row of the MSHR
       lifetime
   * - Replay of a parked request
     - 3
     - S0 to S2. The replays of one MSHR are one at a time, and the other
       MSHR's replays fit between them because the 2 replay entries are shared
       between the MSHRs. This is within the 8 cycles per replay entry of the
       snoop bound.

The bounds then come to:

* Queue head, 18: the tag sweep (2), the two queue entries in S1 and S2 that
  hold an MSHR and replay reservation (2), the snoops ahead (4), the fill
  passes of both MSHRs (2), the replays of the 2 replay entries (2), the
  reissue of the 4 entries of the issue window after a cancel (4), and S1 and
  S2 of the last of them (2). The interface specification gives no bound for
  a queue head, which can wait behind every snoop the host sends.
* Snoop intake, 4: the tag sweep (2) and the other snoop id issued twice (2).
  S0 takes a snoop ahead of everything else, and with 2 snoop ids and 2 snoop
  response slots a slot is free whenever a snoop is presented.
* Snoop answer, 24: the first pass to its park at S2 (3), the other snoop id
  issued twice (2), the fill passes of both MSHRs at S0 (2) and S1 and S2 of
  its own (2), the 2 replays parked ahead of it (3 cycles each), its second
  issue and pass to the response register (8), and the other snoop's response
  ahead (1).
* MSHR, 31: presentation (4), fill pass (8), the replays of the 2 replay
  entries (6), a parked snoop issued (1) and an upgrade after a shared fill
  (12).
* Chain, 27: presentation (4), fill pass (8), an upgrade after a shared fill
  (12), and S3 to S5 of the fill pass that applies the chain (3). A shared
  fill under a chain asks again with UPGRADE and does not apply the chain.
* Chain reply, 12: a reply enters its lane only in a cycle without an S7
  reply for its port and with two free lane slots, and after the replies the
  reply store holds for the port. It waits for the S7 replies of S1 to S7
  (7), one lane drain (1), and the stored replies of the 2 replay entries and
  2 MSHRs (4). A queue entry reserves an MSHR at issue, so the S7 replies of a
  port do not run on longer than the operations in flight at this
  configuration.

The rows match those of the specification's tables as follows. The rows that
wait on the host, device memory or the bias tracker (bias lookup, table read,
device memory read and write, WRITEBACK, the host's answers) are cycles that
the checker does not count.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Table row
     - Progress rows
   * - Snoop bound: other work of the bank at S0
     - Snoops ahead at S0, the other MSHR's fill in the fill pass row
   * - Snoop bound: fill pass and chain replies
     - Fill pass, S3 to S5 of the chain's fill pass, chain reply
   * - Snoop bound: requests parked before the snoop
     - Replay of a parked request
   * - Snoop bound: snoop pass
     - S0 to the response register
   * - Snoop bound: responses of other snoops ahead
     - The other snoop's response in the snoop answer bound
   * - MSHR lifetime: request presented to the host agent
     - Presentation
   * - MSHR lifetime: fill pass issued, fill pass
     - Fill pass
   * - MSHR lifetime: replays
     - Replay of a parked request
   * - MSHR lifetime: one re-arm
     - Upgrade after a shared fill

Depth
-----

Each bound runs as a task of its own, because abc ``bmc3`` reaches a single
bound deeper than all six together. The counters follow every wait from the
cycle it starts, so a task of depth D checks against its whole bound B every
wait that starts by step D - B - 1, whatever the cycle in which it starts.
This checks the same waits as a free input that picks one wait to track, and
all of them at once.

The longest waits start when every entry of the bank is in use. The
``progress_full`` witness task shows a queue head waiting while both MSHRs are
valid, both replay entries and both combining-buffer entries are taken and both
snoop ids are open at step 14. A wait that starts from that state is checked
against its whole bound at a depth of the bound plus 15. Note that a snoop can
be presented only while a snoop id is free, so the longest snoop intake wait
starts after that state.

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 34 24

   * - Task
     - Bound
     - Depth
     - Waits checked against the whole bound
     - Depth needed from the full bank
   * - ``progress_head``
     - 18
     - 25
     - started by step 6
     - 33
   * - ``progress_intake``
     - 4
     - 19
     - started by step 14
     - 19
   * - ``progress_snoop``
     - 24
     - 31
     - started by step 6
     - 39
   * - ``progress_mshr``
     - 31
     - 38
     - started by step 6
     - 46
   * - ``progress_chain``
     - 27
     - 36
     - started by step 8
     - 42
   * - ``progress_reply``
     - 12
     - 27
     - started by step 14
     - 27

The snoop intake and chain reply bounds are therefore checked for waits that
start from the full bank. The queue head, snoop answer, MSHR and chain bounds
are checked for waits that start by step 6 or 8, which is before the full bank,
and a wait that starts from the full bank is checked only for the counted
cycles that remain within the depth. For each of these four tasks, the step at
which the earliest long wait could first reach the bound takes longer than all
the steps before it, and every later step longer again, so the depths needed
from the full bank lie beyond CI's half hour.

The ``progress_late`` witness task shows a run in which 12 snoops are
answered, which it reaches at step 57, so the environment's assumptions let
the bank keep working at least that deep. It runs in ``make
formal-bank-reach-deep``.

In simulation the testbenches have more snoop ids and MSHRs and random
latencies, and the counters run with the bounds of `Checkers in simulation`_.

Checkers in simulation
======================

Every checker of the proofs is bound into its unit in both top-level builds
(``TOP_FORMAL_SVA`` in ``dv/top/top.mk``): the router, MSHR file, replay
buffer, bank ownership, bank progress and combining unit checkers. Rules that
a proof assumes are assertions in simulation: the requester's tag rule for the
router, the bank's park, pop and read rules for the replay buffer, and the
combinable members and carry-in key for the combining unit. Every checker
starts checking only after it has seen its unit's reset asserted at a clock
edge and then released. The unit's reset is the output of the reset
synchronizer, and in the top-level bench the first edge comes before the
synchronizer has cleared, while every flop still holds its random start value.

``formal-sva-router`` runs the router testbench of the large and small builds
with the router checker bound, and ``formal-sva-mshr`` runs six bank tests
(``one_set``, ``snoops_one_set``, ``atomics_snoops``, ``maintenance``,
``maintenance_snoops``, ``flush_race``) with the MSHR, replay buffer, bank
ownership and bank progress checkers bound. The last three send bias line
operations, range walks and requests that hold on a flushed line. In simulation
the router checker watches every accepted request in turn. The unit testbench
of the combining unit binds its checker at eight inputs.

The router bounds follow from the build's ``cfg_t``. The snoop waits use the
build's total in the snoop bound table of the interface specification:

.. list-table::
   :header-rows: 1
   :widths: 44 28 28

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
     - 3,118 cycles
     - 3,126 cycles
   * - Snoop intake and snoop answer (bank progress)
     - 3,118 counted cycles
     - 3,126 counted cycles
   * - Queue head, MSHR, chain and chain reply (bank progress)
     - 5,000 counted cycles
     - 5,000 counted cycles

The held snoop bound is the build's whole snoop bound, of which the wait of a
held snoop is a part. It therefore assumes, as the specification does, that
the host holds ``host_snp_rsp_ready`` high and that device memory answers
within 64 cycles. The bank progress counters leave out the cycles in which the
bank waits on anything outside it, so their snoop bounds need neither
condition. The same rule makes them weak in busy traffic, where a bank seldom
has no host request, device memory access or bias lookup open and few cycles
are counted. The specification gives no figure for the queue head, MSHR, chain
and chain reply waits. A queue head can wait behind every snoop that the host
sends, and an MSHR and its chain behind every snoop that takes the line again,
so their counters run with a stall bound of 5,000 counted cycles, which only a
wait that never ends reaches. The ownership checker has no bound.

With every checker bound, ``python3 dv/run_tests.py --filter top_small_ --jobs
2`` passed all 103 small top-level tests. The large build with the combining
unit checker bound has not been run.

Planted faults
==============

Each property below was shown to fail on a fault planted in a scratch copy of
the RTL, with the task of its property at the depth given above. For the
router, replay buffer and MSHR file faults that other properties catch first,
the other assertions were removed from the copy, so that the failure shows the
property under test. Each bank fault was run alone in its own copy with the
task of its property, which checks no other property. The bank progress, held
snoop and combining unit rows were run on the RTL and checkers that this
document describes, and the other rows on earlier revisions of their units.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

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
   * - Snoop held in an MSHR
     - the count of replays ahead of a held snoop never drops
     - 49
   * - Prefix serial, segment serial
     - a flexible lead segment never adopts the carry-in map's key
     - 5
   * - Host ownership
     - a GRANT_S fill written E
     - 12
   * - Device ownership
     - a host-bias answer taken as device bias
     - 14
   * - Host ownership (flips)
     - a flip's acquisition that finds the line in S writes it E and reports
       it owned
     - 13
   * - Device ownership (range operations)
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
     - a fill pass never applies its MSHR's chain
     - 33
   * - Chain reply
     - the response lanes never take a chain reply
     - 26

The router faults were run on a bounded form of the router proof. On the
induction proof, the fault that reads the queue head one entry late when two
are held leaves the ``prove`` task undecided at length 3, so ``make
formal-router`` fails, and a base case of depth 8 fails at step 4 on the tag
carriers invariant. A rotation pointer that never moves fails the refusals
invariant at step 4, and a double push that moves the tail by one place fails
the queue pointers invariant at step 3. The first two ownership faults were
run on the bank wrapper at ``CfgFormal`` (four sets, without flips or range
operations), and the other ownership faults on the one-set wrapper at depth
16.

A fault that takes a host snoop at S0 only when no fill pass is offered does
not fail the snoop intake bound within its depth, so that bound is not shown
to be tight. The progress faults keep a wait from ending, so a fault that
lengthens a wait but keeps it within its bound is not caught.

In simulation, the bank testbench built with a GRANT_S fill written E and run
as ``one_set`` stops at 2,935 ns on the concurrent host ownership assertion,
before any check of the testbench. The router testbench of the small build, on
a copy whose rotation pointer never moves, stops at 1,879 ns on the refusal
bound of port 3. A small top-level bench on a copy whose MSHRs never offer a
snoop held on a granted MSHR fails ``grant_snoop`` (seed 8) and
``port_hold_snoop`` (seed 141) on the held snoop assertion with a bound of
1,514 cycles, and one on a copy of
the bank progress checker whose snoop bound is 3 counted cycles stops
``snoop_states`` (seed 7) on the snoop answer assertion of bank 3. The bank testbench, built with every simulation bound of the bank progress and
MSHR snoop checkers set to 2 cycles and run on ``maintenance``,
``maintenance_snoops`` and ``flush_race``, stops on the queue head, snoop
answer, MSHR, chain and held snoop assertions. The snoop intake and chain reply
assertions do not fire there, because no such wait in these tests exceeds 2
counted cycles. The device ownership and writes-applied assertions have not
been shown to fail in simulation.

Results
=======


The figures below are from one run of ``make -j3 formal`` on the 8-thread
machine shared with other jobs, at a load average between 7 and 22 (15 on
average). The run passed and took 2,267 s, so on this machine it does not stay
within CI's half hour. The times are wall times of each task and are upper
figures. ``formal-sva-router`` and ``formal-sva-mshr`` passed every run.

.. list-table::
   :header-rows: 1
   :widths: 24 26 22 14 14

   * - Target
     - Task
     - Depth
     - Result
     - Time
   * - ``formal-bank-own``
     - ``own_device``
     - 16
     - PASS
     - 336 s
   * - ``formal-bank-reach``
     - ``reach_apply``
     - 16
     - Reached
     - 174 s
   * - ``formal-bank-own``
     - ``own_apply``
     - 16
     - PASS
     - 605 s
   * - ``formal-bank-reach``
     - ``reach_fill``
     - 16
     - Reached
     - 181 s
   * - ``formal-bank-own``
     - ``own_host``
     - 16
     - PASS
     - 799 s
   * - ``formal-bank-reach``
     - ``reach_chain``
     - 16
     - Reached
     - 200 s
   * - ``formal-bank-reach``
     - ``reach_snoop``
     - 16
     - Reached
     - 199 s
   * - ``formal-bank-reach``
     - ``reach_upgrade_focus``
     - 24
     - Reached
     - 150 s
   * - ``formal-bank-progress``
     - ``progress_full``
     - 16
     - Reached
     - 117 s
   * - ``formal-bank-reach``
     - ``reach_regrant_focus``
     - 24
     - Reached
     - 259 s
   * - ``formal-bank-progress``
     - ``progress_head``
     - 25
     - PASS
     - 194 s
   * - ``formal-bank-progress``
     - ``progress_intake``
     - 19
     - PASS
     - 166 s
   * - ``formal-bank-progress``
     - ``progress_snoop``
     - 31
     - PASS
     - 154 s
   * - ``formal-bank-progress``
     - ``progress_mshr``
     - 38
     - PASS
     - 716 s
   * - ``formal-bank-progress``
     - ``progress_reply``
     - 27
     - PASS
     - 591 s
   * - ``formal-router``
     - ``prove``
     - unbounded, k-induction 3
     - PASS
     - 17 s
   * - ``formal-router``
     - ``cover``
     - 12
     - PASS
     - 9 s
   * - ``formal-bank-progress``
     - ``progress_chain``
     - 36
     - PASS
     - 722 s
   * - ``formal-mshr``
     - ``cover``
     - 24
     - PASS
     - 10 s
   * - ``formal-mshr``
     - ``bmc``
     - 20
     - PASS
     - 13 s
   * - ``formal-mshr``
     - ``prove``
     - unbounded
     - PASS
     - 8 s
   * - ``formal-replay``
     - ``bmc``
     - 12
     - PASS
     - 38 s
   * - ``formal-mshr``
     - ``snoop_cover``
     - 30
     - PASS
     - 12 s
   * - ``formal-combine``
     - ``bmc_inputs2``
     - 8
     - PASS
     - not printed
   * - ``formal-mshr``
     - ``snoop_bmc``
     - 51
     - PASS
     - 51 s
   * - ``formal-replay``
     - ``prove``
     - unbounded
     - PASS
     - 79 s
   * - ``formal-combine``
     - ``prove_inputs2``
     - unbounded
     - PASS
     - not printed

``formal-bank-reach-deep`` and ``formal-bank-long`` were not run on the RTL
and checkers that this document describes. In the run of ``make -j3 formal``
before the move of ``own_host_focus`` to ``formal-bank-long``, that task passed
steps 0 to 22 in 700 s of bmc and did not finish step 23 within the time-out of
1,500 s.

Limits
======

The following are proved only to a bound, or not at all, and are otherwise
checked by simulation:

* Snoops held in an MSHR that are parked after step 5. The longest wait can
  start at step 7 and needs depth 53, and ``snoop_bmc`` runs to depth 51.
  Replies still waiting in the combining buffer when an MSHR is freed are
  tracked by the bank outside the unit and are not checked by the MSHR proof.
* Exclusive ownership in ``ntw_bank`` beyond step 15. The upgrade of a shared
  fill (step 19), the flip's tag conversion (step 19) and the held line of a
  range flush (step 21), each followed by a write applied, lie beyond that
  step, and the second owning grant after a snoop is not reached by step 20.
  The focused environment checks host ownership and writes applied to depth
  24 for its own traces only. Data array errors and write-buffer stalls are
  not driven.
* The queue head, snoop answer, MSHR and chain bounds for waits that start
  from the full bank (see `Depth`_), and every progress bound for waits that
  start after step 14.
* Bounded completion at any configuration other than the progress
  configuration, with latencies longer than those of the wrapper, or for waits
  that the latencies stretch beyond the depth. Every bound counts only the
  cycles in which the bank waits on nothing outside it, so a wait in time is
  bounded only through the latencies of the wrapper. The progress tasks drive
  no flips, range operations or snoops of device-bias pages, and the full-bank
  cover leaves out the issue window and the eviction buffer.
* The progress bounds are sums of rows, added although no single wait meets
  all of them, so a fault that lengthens a wait but keeps it within its sum is
  not caught.
* No bank property is unbounded.
* The combining unit at more than two inputs. Its latency, S1 summary and
  segment properties have not been shown to fail on a planted fault.
* The queue head, MSHR, chain and chain reply waits in simulation, which are
  checked against a stall bound of 5,000 counted cycles only, because the
  interface specification gives no figure for them.
