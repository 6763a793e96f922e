===============
Protocol models
===============

Two Murphi models check the ownership protocol with Rumur. The message model
(``dv/model/ntw_messages.m``) covers the six host link channels, the MSHR's
view of them, the eviction buffer, device memory writes and page flips. The
pipeline model (``dv/model/ntw_pipeline.m``) covers one bank cycle by cycle
where it reads line state and writes it later. Both are checked exhaustively
at the smallest size where requests collide. ``make model`` translates each
model with Rumur, compiles the verifier with ``cc -O2 -mcx16 -pthread``, runs
it with a five-minute limit and prints the result. The target installs nothing
and is not part of CI. It fails when rumur is missing, when a model does not
translate, compile or finish, when the verifier output cannot be parsed, and
when any property fails or any cover point is not reached.

Results
=======

The figures below are from ``make model`` on an 8-thread machine shared with
other jobs, so the run times are upper figures. Each verifier uses every
hardware thread, and the run time covers the verifier only, not the
translation and the C compile.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 14 26

   * - Model
     - States
     - Rules fired
     - Run time
     - Result
   * - ``ntw_messages``
     - 1,561,774
     - 9,757,715
     - 104.6 s
     - Pass
   * - ``ntw_pipeline``
     - 2,241,276
     - 5,291,474
     - 76.7 s
     - Pass

Message model
=============

Contents
--------

The model holds one device cache, one host home agent and one host CPU cache.
Each line has the following state.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Part
     - State
   * - Device line
     - I, S, E, M for host memory and host-bias lines, DC and DD for
       device-bias lines, and the data. E and M remain on a device-bias line
       from the commit until the conversion walk reaches it.
   * - MSHR
     - Phase (idle, waiting for the bias lookup of a page flipping to host
       bias, waiting for a grant, grant received and fill pending, device
       memory read), the request sent, a chained write, a flip's need for
       ownership, and the grant received
   * - Eviction entry
     - The data of a dirty host-bias victim until WB_ACK, and whether its
       WRITEBACK has been sent
   * - Device memory write
     - At most one per line, with its data, from a DD victim, a host-bias
       victim of device memory or a walker flush, until its write response
   * - Channels
     - One slot per line on each of the request, writeback, response,
       writeback acknowledge, snoop and snoop response channels. The slots of
       a line are taken in any order, so the two channels of each direction
       are not ordered against each other.
   * - Snoop
     - Op, whether a grant to the line was in flight when it was sent, and the
       bias found at its bias check
   * - Host directory
     - Device not holding, sharer or owner, and the snoop outstanding
   * - Host CPU cache
     - I, S, M and the data
   * - Memory
     - The line's data in host memory or device memory
   * - Page
     - Bias, the flip in progress and the ABORTED status bit. During a flip
       to device bias, a loss report on its way to the tracker and per line
       the tracker's owned bit and whether the line's acquisition was sent.
       During a flip to host bias, the flushed bit per line.

Every data value is held as its age, the number of writes it is behind the
latest write, saturating at 1, so each copy is either current or stale. A
write by the device or the host CPU ages every other copy of the line,
including copies held in messages, memory, the eviction entry and a device
memory write. Payload fields of an empty slot are undefined, so reading one is
an error and idle slots do not multiply states.

Size
----

There are two start states, checked in one run. In the first, both lines are
device memory lines of one 4 KiB page, so the two lines collide in flips, in
the walkers and in the commit. In the second, one host memory line is checked
alone. A host memory line shares no resource with the page in this model, so
checking it alongside the page would only multiply the two state spaces.

Device requests are reads and writes to either line. A write hit on E, M, DC
or DD writes the line. A miss allocates the line's MSHR, and a write can join
an MSHR whose chain is still open. The device can drop a line or range flush
it at any time when the line has no MSHR and no write in flight. A drop stands
for a victim, a range invalidate and an uncorrectable tag error. Victim choice
skips the page during a flip to device bias, but range invalidates and tag
errors do not, so the model lets the page's lines be dropped during the flip.
The host CPU can read, write and evict at any time, and it snoops the device
when its directory requires. A flip to device bias can start whenever the
page is host bias and no flip runs, and a flip to host bias whenever the page
is device bias and no flip runs.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - One writable copy
     - A device line in E, M, DC or DD has no host CPU copy, and a host CPU
       line in M has no device copy.
   * - Every copy holds the latest write
     - Every valid device copy and host CPU copy has age 0, so every read sees
       the latest write.
   * - Host records device ownership
     - A device line in E, M, DC or DD is recorded as owned by the device, and
       one in S is recorded as at least shared.
   * - Line state matches page bias
     - A device-bias line is never in S, and DC and DD appear only on
       device-bias lines. Outside a flip to host bias, a device-bias line has
       no host CPU copy and is recorded as owned by the device.
   * - A flip to device bias keeps each line it owns
     - While the flip runs and no loss report is on its way, every line the
       tracker counts as owned is held in E or M with no MSHR, eviction entry
       or write, and a line whose acquisition has completed is counted as
       owned. A flip sends at most one acquisition per line, and this
       property shows that none is needed again.
   * - Expected messages
     - An assertion fires for a grant without a waiting MSHR, GRANT_S for an
       ownership request, a WB_ACK without a sent WRITEBACK, a dataless grant
       where the device has no data to use, a snoop response without a snoop,
       RSP_S to SNP_INV, a WRITEBACK whose data flag does not match the line
       class, a WRITEBACK for a line of a device-bias page, a request sent for
       a line in the eviction buffer, a second device memory write of one
       line, and a second message in an occupied slot.
   * - Progress
     - From every reachable state a state is reachable with no MSHR active, no
       message or snoop outstanding, no eviction entry or device memory write
       and no flip in progress (Rumur ``liveness``). A state with no enabled
       rule is also an error.

Rumur's liveness check asks only that an end be reachable, so it does not by
itself rule out a flip that a host keeps from ending. That case is covered by
the rules instead: a flip to device bias needs only its own acquisitions, the
property above shows that none is repeated, and every snoop to the page before
the commit aborts the flip.

Cover points make the run fail unless it reaches these cases: a snoop waiting
for a GRANT_S fill, a snoop meeting an outstanding UPGRADE, an UPGRADE granted
with data, a kept line written before its WB_ACK, a snoop answered from the
eviction buffer, a WRITEBACK reaching the host after a snoop took the line, a
WRITEBACK taken while a snoop to its line is outstanding, a host-bias snoop
and a device-bias snoop each waiting for a device memory write of their line,
a device-bias snoop answered with data, the host keeping that data dirty in
its cache, a snoop answered while its line's MSHR waits for the bias lookup, a
miss waiting for the table write while the host holds its line in M, the
walker passing an MSHR that waits for the lookup, a device-bias snoop answered
after the table write, a flip to device bias aborted by a snoop checked before
it started, one aborted with every line owned, an owned line written during
the flip, an unconverted M line after the commit and a snoop to an unconverted
line.

Rules the model follows
-----------------------

The model follows the interface specification (sections Host link and Bias
flips and the host). The rules below were chosen where the architecture left a
choice. Where the opposite choice breaks a property, the counterexample is
listed under Counterexamples.

* After any grant, GRANT_S included, a snoop to the line waits until that
  grant's fill has completed. A fill that needs more ownership re-arms the MSHR
  with UPGRADE, which ends the wait, so a snoop never waits for a later
  UPGRADE grant. A line held in S with UPGRADE outstanding is answered at once,
  and the host then grants the UPGRADE with data.
* The host delivers a grant before any snoop to the line that it issued after
  the grant, and sends at most one snoop per line at a time. A snoop issued
  before a grant may arrive on either side of it.
* The host takes a request for a line only when no snoop to that line is
  outstanding. It takes a WRITEBACK at any time and returns WB_ACK on its own
  channel.
* A miss and a flip acquisition wait until their line has no eviction entry and
  no device memory write, so no request overtakes the line's WRITEBACK on the
  other channel. A host-bias victim of device memory writes device memory
  first and sends its dataless WRITEBACK after the write response.
* A range flush of a host memory line in M sends WRITEBACK with data and
  ``keep`` = 1 and leaves the line in E. The host writes memory and still
  records the device as owner.
* A host-bias snoop to a line that has an eviction entry is answered with
  data. The data comes from the cached copy when the line is still held
  (after a range flush it may have been written again), and from the entry
  otherwise. When the host receives a WRITEBACK for a line whose ownership it
  no longer records, it returns WB_ACK and discards the WRITEBACK's data.
* Every snoop waits for a device memory write of its line, whichever bias its
  check found.
* A snoop to a device memory line checks the page's bias once, and that result
  decides its answer. A host-bias snoop checked while a flip to device bias
  runs aborts the flip, and a flip to device bias that starts while any snoop
  to the page is between its check and its answer aborts at once.
* A flip to device bias counts the lines in E or M at its start as owned and
  acquires each other line once, through the line's MSHR. An MSHR already
  waiting for a grant is marked to end with ownership and re-arms with UPGRADE
  if it fills in S. A line with no MSHR gets one that asks for UPGRADE from S
  and RD_OWN otherwise. Any fill of a page line in E or M during the flip
  counts the line as owned. Misses to the page go to the host as host-bias
  misses while the flip runs.
* A drop of a line of the page, or a snoop answer for one, during the flip
  records a loss. The loss report reaches the tracker in a later step and
  aborts the flip, and the page stays host bias with its acquired lines in E
  or M.
* The commit is one step, taken when every line of the page is counted as
  owned and no loss report is on its way. A conversion step per line
  then turns E into DC and M into DD, and until it has, the line is neither
  dropped nor range flushed. A flip to host bias may start before every line
  is converted, and its walker then treats E as DC and M as DD.
* A device-bias snoop is answered RSP_I from the line's own state, with data
  for DD and for an M line not yet converted, and the line is dropped. It
  waits only for a device memory read or write of its line. A snoop to a line
  whose MSHR waits for the bias lookup is answered at once. The first
  device-bias snoop to a page starts a flip to host bias.
* A device-bias snoop checked before the table write may be answered after it.
  It is still answered from the line's state, while a new miss to the line
  waits for its first grant, which the host sends after the answer.
* A flip to host bias keeps misses to the page waiting for the table write.
  Its walker flushes the page's lines in any order, writing DD to device
  memory and dropping DC, waits for an MSHR reading device memory, and passes
  over an MSHR waiting for the lookup. The table is written once every line
  is flushed and every device memory write of the page has its response. No
  step of this flip waits for the host, and no snoop waits for it.
* The host either writes the data of an RSP_I answer to memory or keeps it
  dirty in its CPU cache. The data of an RSP_S answer is written to memory.

What it leaves out
------------------

* Parked requests and their order. Requests that reach a line while its fill
  is pending wait and then issue as new requests, which shows the same line
  states. Per-port order is checked by the pipeline model.
* Atomic chains as word maps. A chained write is one write applied at the
  fill.
* A second page, other banks, more than one host agent and the host link's
  own flow control. Channels are per line, so messages of different lines are
  never ordered against each other. With one page, the record of pages
  started by snoops and the order of page walks are not modelled.
* The bias cache, table reads and the snoop check pipeline. A bias check is
  one step.
* Time. The model shows that every snoop and every flip can end, not within
  what bound. That a snoop never waits for a host message follows from the
  rules above, not from a property.
* The length of the banks' loss-report delay. A report reaches the tracker
  in some later step, which stands for any delay, and a snoop check takes
  effect in the step that makes it.
* Poison, ECC, errors other than the tag loss, and reset.
* The device memory write of a range flush completes in the step that flushes
  the line.
* A victim's WRITEBACK is always presented, so the case where a snoop cancels
  an unpresented writeback is not explored.
* A flip's grant data written to device memory instead of the cache. Grants
  are always installed in the cache, and flip acquisitions use the line's
  MSHR rather than host IDs of their own.

Pipeline model
==============

Contents
--------

The model is one bank, advanced by a clock rule. Each clock runs S2, then the
S1 match of the operation moving to S2, then the S0 select. This order is the
bypass the architecture states: an S1 lookup sees the tag state, MSHR
allocation and victim written at S2 in the same cycle. S3 to S7 are left out
because they write no line state in this model (see below). Ports, the host
and WB_ACK act between clocks in any order.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Part
     - State
   * - Tag array
     - One set with one way, holding a line, its state (I, S, E, M) and data
   * - S1, S2
     - The operation (queue request, fill pass, replay or snoop) and the
       matches taken at S1: MSHR, eviction entry, parked requests, tag state
   * - MSHRs
     - Line, phase (waiting for an eviction, waiting for a grant, granted,
       fill pass issued, replaying, draining replies), request sent, upgrade
       after the shared grant, grant and its data, and the merged reads and
       chained atomics in order
   * - Replay buffer
     - Parked requests in arrival order, each marked when issued
   * - Eviction buffer
     - One entry with line, data and whether a snoop took the data
   * - Bank queue
     - Requests in port arrival order, with the issue pointer used for
       cancellation
   * - Parked snoop
     - The snoop waiting in an MSHR and the count of replays parked before it
   * - Host
     - One outstanding snoop, the directory and memory per line

S0 selects, in priority order, a snoop (new or parked and ready), a fill pass
of a granted MSHR, the next replay of a replaying MSHR, and the queue head. The
queue head issues only when there are more free MSHRs and more free replay
entries than queue requests in S1 and S2, which is its worst-case reservation.

At S2 a queue request hits, joins its line's MSHR, parks, or misses. A read
joins as a merged read until an atomic has joined, and an atomic joins the
chain until the fill pass has run. A request to a line with parked requests
parks. A miss takes the way (dropping a clean victim or writing a dirty one to
the eviction entry) and allocates an MSHR. A miss whose way is pending, or
whose dirty victim finds the eviction entry full, is cancelled with the queue
request in S1 and both are issued again in order. A miss to a line in the
eviction buffer allocates its MSHR but sends nothing until WB_ACK.

The fill pass sets the phase to fill-issued at S0, which closes the chain for
later lookups. At S2 it installs the grant, answers merged reads and applies
the chain. If the grant was GRANT_S and atomics are chained, it answers the
reads and sends UPGRADE. A replay takes effect at S2 only if its MSHR is still
replaying and it is the oldest parked request of its line. A replay that lacks
the state it needs re-arms the MSHR, and every parked request of the line is
issued again after the next grant. A snoop waits in the MSHR while a grant's
fill pass is pending or replays parked before it remain, and requests parked
after it replay after it. After its last replay the MSHR drains its replies
for one cycle and is freed.

Size
----

Two lines collide in the one way, so each miss needs a victim. There are two
MSHRs, two replay entries, one eviction entry and a bank queue of two. Two
ports each send two requests, each a READ, WRITE (a plain write, which parks)
or ADD (a combinable atomic) to either line. The host grants in any order (S
or E for RD_SHARED), sends one snoop (SNP_INV or SNP_SHARED) to either line at
any time, and returns WB_ACK at any time. Data is held as its age, 0 or 1.
Lines are a scalarset, so Rumur explores one of each pair of symmetric states.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - Per-port order
     - When a request takes effect, every earlier request of its port to the
       same line has taken effect.
   * - Read data
     - A read takes effect on data of age 0, whether it hits, is answered at
       the fill or replays.
   * - Every held line holds the latest write
     - A valid way has data of age 0.
   * - Ownership is recorded by the host
     - A way in E or M is owned in the host directory, and one in S is at
       least shared.
   * - One MSHR per line
     - No two valid MSHRs hold the same line.
   * - Exactly once
     - A request never takes effect twice, and when the bank is idle every
       request sent has taken effect.
   * - Reservations
     - The replay buffer, the MSHR table and the member lists never overflow.
   * - Progress
     - From every reachable state an idle bank is reachable (Rumur
       ``liveness``), and a state with no enabled rule is an error. A finished
       run starts again, so its end is not taken for a deadlock.

Cover points make the run fail unless it reaches a victim written back while
its line is requested again, a snoop parked behind a fill, a replay that
re-arms its MSHR, two requests to one line in S1 and S2, and a queue request
that meets a pending way.

Rules the model follows
-----------------------

* A group at S2 when the fill pass is in S1 hands its append to the fill pass,
  modelled as joining an MSHR whose fill pass has issued.
* A request that meets an MSHR draining its replies takes the hit path when
  the line's state is enough. Otherwise it is cancelled and issued again,
  because a second MSHR for the line is not allowed.
* WB_ACK can free the eviction entry between a snoop's S1 match and its S2. The
  snoop then answers from the line state at S2, which is invalid, with RSP_I.
* A replay issued before its MSHR re-armed is dropped at S2 and stays parked.

What it leaves out
------------------

* The walker and range operations. Their line handling (wait for the MSHR,
  write back, invalidate) is checked in the message model. With a walker the
  state space grew sixfold and the run did not finish in five minutes.
* The data array, its write buffer and forwarding. A write takes effect at S2,
  which the forwarding network makes true for every later read.
* Combining groups, segments, the combining buffer and its capacity. Each
  queue entry is one request, and the chain keeps requests rather than word
  maps.
* Response lanes. Replies drain in the cycle after the pass that produced
  them.
* CAS, FADD, ECC, poison, bias lookups, flips and reset.
* More than one way, PLRU, more than one snoop per run and more than two
  requests per port. With one way, a request to a line just chosen as victim
  always finds the way pending and is cancelled, so the bypass of a new victim
  into the eviction-buffer match (the second case of design review case O5) is
  never needed. A fault planted there passed, and that case is left to its
  directed test.

Counterexamples
===============

Each case below is a counterexample that the model gives without the rule in
its row. Each one must become a directed RTL test.

.. list-table::
   :header-rows: 1
   :widths: 5 45 25 25

   * - Id
     - Case
     - Rule
     - Directed test
   * - M1
     - Host memory line, device I, host CPU holds S. The device reads (RD_SHARED)
       and gets GRANT_S. The host CPU writes, so the host sends SNP_INV after
       the grant. If the snoop is answered before the fill, the device answers
       RSP_I from state I, the host CPU takes M and writes, and the fill then
       installs a stale S copy beside the CPU's M copy.
     - A snoop waits for the fill of any grant, GRANT_S included.
     - Hold the GRANT_S fill (device memory or data path) and send SNP_INV in
       the next cycle. Expect RSP_I after the fill and the line invalid.
   * - M2
     - Host memory line in M. A range flush sends WRITEBACK with ``keep`` = 0
       but keeps the line in E. The host drops the device's ownership, the
       host CPU writes without snooping, and two writable copies exist.
     - A kept line is written back with ``keep`` = 1.
     - Range flush of an M host line, then host write to the line. Expect
       ``keep`` = 1 and a snoop before the host write.
   * - M3
     - Host memory line, device I, host CPU holds S. A read misses (RD_SHARED),
       a write joins, GRANT_S fills S and the MSHR sends UPGRADE. The host CPU
       writes and sends SNP_INV. If the snoop waits for the UPGRADE grant, the
       host never takes the UPGRADE because its snoop is outstanding, and both
       sides wait forever.
     - A snoop never waits for a later UPGRADE grant.
     - Design review case O2, and check that the UPGRADE is then granted with
       data and the chain applies to that data.
   * - M4
     - Host memory line in M. A range flush sends WRITEBACK with ``keep`` = 1
       and leaves E. The device writes the line again (M). The host CPU reads
       and sends SNP_SHARED before WB_ACK. Answered from the eviction entry,
       the response carries the data from before the write.
     - A snoop to a line with an eviction entry answers with the cached copy
       when the line is still held.
     - Range flush, write hit, SNP_SHARED before WB_ACK. Expect RSP_S with the
       written data.
   * - M5
     - Host memory line in M is evicted (WRITEBACK with data in flight). The
       host CPU reads, snoops, and takes the data from the eviction entry,
       then writes and evicts its copy to memory. The old WRITEBACK then
       arrives and, if the host writes its data, memory goes back to the value
       before the CPU's write.
     - The host discards the data of a WRITEBACK whose ownership it no longer
       records. This is a rule for the host and for the testbench's host
       model.
     - Evict an M host line and hold the WRITEBACK in the host model while it
       snoops, writes and evicts. Expect memory to keep the host's write.
   * - M6
     - A page in host bias with the host CPU holding a line in S. A flip to
       device bias that commits without checking ownership moves the page to
       device bias while the host still holds a copy.
     - The commit waits until every line of the page is held in E or M.
     - Design review case L1.
   * - M7
     - A device-bias page. A write misses on line 0 during a flip to host bias
       and its MSHR waits for the flip's lookup. If the walker waits for that
       MSHR, the flip never ends.
     - The walker passes over an MSHR waiting for the flip's lookup.
     - Design review case L3.
   * - M8
     - Host memory line, host CPU in M. The device misses (RD_OWN) and the
       host answers GRANT_M with the CPU's dirty data, leaving memory stale.
       The host CPU then reads and sends SNP_SHARED. If the snoop overtakes the
       grant, the device answers RSP_I from I, and the host CPU reads stale
       memory while the device fills M.
     - The host delivers a grant before a later snoop to the line.
     - Host model ordering check. Grant and snoop in the same cycle are taken
       as grant first.
   * - M9
     - A device-bias page. A snoop to line 1 is checked as device bias and
       starts a flip to host bias. The walker flushes both lines and the table
       is written before the snoop is answered. A read miss to line 1 then
       sends RD_SHARED as a host-bias miss, and the host holds it behind its
       snoop, so the snoop meets an MSHR waiting for its first grant.
     - A device-bias snoop is answered from the line's state while the line's
       MSHR waits for a grant, and waits only for a device memory read or
       write of its line.
     - Snoop to a device-bias page whose walk and table write end before the
       snoop's answer, with a miss to the snooped line in the cycle after the
       table write. Expect RSP_I without data, then the grant.
   * - M10
     - Device memory page in host bias. A SNP_INV to line 0 is checked as host
       bias and waits for the fill of line 0's grant. A flip to device bias
       starts while the snoop waits, finds both lines in E or M and commits.
       The snoop then takes line 0 from a device-bias page, and the host CPU
       holds it.
     - A flip to device bias that starts while a snoop to the page is between
       its check and its answer aborts.
     - Design review case G2 (a snoop waiting in an MSHR when the flip
       starts). Expect DONE with ABORTED and the page host bias.
   * - M11
     - During a flip to device bias, line 0 is owned and the host CPU's
       SNP_SHARED to it is checked as host bias. The acquisition of line 1
       completes and the flip commits before the snoop is answered, and the
       snoop then leaves line 0 in S on a device-bias page.
     - A snoop checked as host bias during a flip to device bias aborts it.
     - Snoop checked one cycle before the commit, in its cycle and one cycle
       after. Expect ABORTED for the first two and a device-bias answer for
       the third.
   * - M12
     - A page commits to device bias with line 0 still tagged M. SNP_SHARED to
       line 0 is checked as device bias and answered RSP_I without data, and
       the host reads device memory older than the device's copy.
     - A device-bias snoop to DD, or to an M line not yet converted, is
       answered with data, and the host keeps or writes that data.
     - Snoop to a DD line of a device-bias page, and a snoop to a line of the
       page in the cycles just after the commit. Expect RSP_I with the
       device's data and that data in the host's next read.
   * - M13
     - Host memory line in M is evicted and its WRITEBACK waits on the
       writeback channel. A read miss to the line sends RD_SHARED on the
       request channel, and the host takes it first and grants the older data
       from memory.
     - A miss or flip acquisition to a line whose WRITEBACK is queued or
       unacknowledged waits for its WB_ACK.
     - Design review case G4, for a host memory line and a
       host-bias device memory line.
   * - M14
     - A page commits with line 1 in M. A snoop to line 1 is checked as device
       bias and starts a flip to host bias, and the walker flushes line 1 with
       a device memory write. Answered before the write's response, the snoop
       finds line 1 dropped and answers RSP_I without data, and the host reads
       device memory older than the write.
     - A snoop waits for the response of a device memory write of its line.
     - Design review case G5, and a snoop to a line
       whose walk write is in flight.
   * - M15
     - A page commits with line 0 in M. Before the conversion reaches line 0,
       it is chosen as a victim and leaves by the host-bias path with a
       WRITEBACK on a device-bias page.
     - Lines of a page not yet converted stay out of victim choice and range
       walks.
     - Design review case G3.
   * - M16
     - Both lines of a device-bias page are snooped. The walk and the table
       write end, and misses to both lines send RD_OWN, which the host holds
       behind its snoops. A snoop that waits for its line's MSHR to finish
       waits for the host, which waits for the snoop.
     - A snoop to a line whose MSHR has sent nothing or waits for its first
       grant is answered at once.
     - Design review case G1 (miss and snoop to one line of a cold
       device-bias page one cycle apart, both orders).
   * - M17
     - Both lines are owned when a flip to device bias starts. A range
       invalidate drops line 0 in M, which writes device memory and then sends
       WRITEBACK. If the commit does not wait for the loss report, the page
       reaches device bias without line 0, and the WRITEBACK reaches the host
       for a device-bias page.
     - The commit waits until no loss report can still be on its way.
     - Design review case G2 (a range invalidate of a line of the page in the
       cycles before the commit). Expect DONE with ABORTED.

Pipeline counterexamples
------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 45 25 25

   * - Id
     - Case
     - Rule
     - Directed test
   * - P1
     - Line X invalid. Port 1 sends WRITE X and port 0 sends ADD X in the
       next cycle. The WRITE allocates an MSHR at S2 while the ADD is in S1.
       Without the S2 to S1 bypass the ADD sees no MSHR and allocates a second
       one for X.
     - MSHR allocation and victim choice at S2 bypass to S1.
     - Design review case O5, with the two requests from different ports in
       consecutive cycles. Expect one RD_OWN and the ADD chained.
   * - P2
     - Line X invalid. Port 0 sends two READs of X, which allocate an MSHR
       (RD_SHARED). Port 1 sends WRITE X and READ X, which park. GRANT_S
       arrives, the fill answers the reads, and the WRITE replays, lacks E and
       re-arms the MSHR with UPGRADE. The READ, issued one cycle behind it, hits
       S and takes effect before port 1's WRITE.
     - A replay takes effect only while its MSHR is replaying and only as the
       oldest parked request of its line.
     - GRANT_S with a parked WRITE and READ from one port, replayed back to
       back. Expect the READ to return the WRITE's data.
   * - P3
     - An ADD reaches a line whose MSHR has applied its chain and is draining
       replies. If the chain is still open it joins it and is never applied,
       and its response is lost.
     - The fill pass closes the chain. Afterwards the request takes the hit
       path or waits.
     - Design review case O4. Hold the response lane after a fill and send an
       ADD to the line. Expect the ADD applied once.
   * - P4
     - Line X invalid, a WRITE misses (RD_OWN) and a second WRITE parks.
       GRANT_E arrives and SNP_INV follows it. If the snoop is answered from
       the state before the fill pass, the device answers RSP_I and then
       installs E.
     - A snoop waits for a pending fill pass.
     - SNP_INV in the cycle after the grant, with the fill pass waiting for
       S0. Expect RSP_I with the data of both WRITEs.
   * - P5
     - Two requests issue with no replay entry reserved and both park. The
       replay buffer overflows.
     - The queue head issues only with its worst-case reservation.
     - Fill the replay buffer from one port and check that the queue head
       waits.
   * - P6
     - A snoop matches the eviction entry at S1, and WB_ACK frees the entry
       before the snoop reaches S2. A design that reads the entry at S2
       answers from a freed entry.
     - The snoop answers from the state at S2.
     - WB_ACK in the cycle after a snoop to the evicted line. Expect RSP_I
       without data.

A device-bias line that a snoop has dropped can be held by the host CPU before
the flip to host bias ends (case M9). This is correct, because a miss to the
page waits for the flip, so the bias property allows it.

One rule of the architecture is not needed by any property of the pipeline
model. A snoop answered before the replays parked before it (rather than
waiting for them) broke no property, because a replay that lacks state re-arms
the MSHR and holds every later replay, so order is kept either way. The wait
is kept because the architecture states it.

Planted faults
--------------

Each model fails on each fault below, planted in a scratch copy (the message
model's in its current version). No fault or switch for one is kept in the
repository.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Fault planted
     - Caught by
   * - Snoop answered while a GRANT_S fill is pending (M1)
     - One writable copy
   * - Range flush sends ``keep`` = 0 and keeps E (M2)
     - Host records device ownership
   * - Snoop waits for an outstanding UPGRADE (M3)
     - No enabled rule (deadlock)
   * - Snoop to a kept line answered from the eviction entry (M4)
     - Every copy holds the latest write
   * - Host writes the data of a WRITEBACK it no longer expects (M5)
     - Every copy holds the latest write
   * - Snoop answered from the line state, ignoring the eviction entry
     - Every copy holds the latest write
   * - Commit without checking that every line is owned (M6)
     - Line state matches page bias
   * - Walker waits for an MSHR waiting on the lookup (M7)
     - Progress (liveness)
   * - Snoop may overtake an earlier grant (M8)
     - Every copy holds the latest write
   * - No abort when a flip to device bias starts with a snoop past its check
       (M10)
     - Line state matches page bias
   * - No abort at a host-bias snoop check during a flip to device bias (M11)
     - Line state matches page bias
   * - Device-bias snoop to DD or unconverted M answered without data (M12)
     - Every copy holds the latest write
   * - Miss sent while its line's WRITEBACK awaits WB_ACK (M13)
     - Every copy holds the latest write
   * - Device-bias snoop answered while its line's device memory write is
       outstanding (M14)
     - Every copy holds the latest write
   * - Unconverted lines chosen as victims (M15)
     - Assertion on a WRITEBACK for a device-bias page
   * - Snoop waits for its line's MSHR to become idle (M16)
     - No enabled rule (deadlock)
   * - Commit while a loss report is on its way (M17)
     - Assertion on a WRITEBACK for a device-bias page
   * - Host discards the data of an RSP_I answer
     - Every copy holds the latest write
   * - No S2 to S1 bypass of the MSHR match (P1)
     - One MSHR per line
   * - Replay not held after its MSHR re-arms (P2)
     - Per-port order
   * - Chain left open while replies drain (P3)
     - Exactly once
   * - Snoop not held by a pending fill pass (P4)
     - Ownership is recorded by the host
   * - Queue head issued without reservation (P5)
     - Reservations
