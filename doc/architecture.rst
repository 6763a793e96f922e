=========================
Nottoway-ACC architecture
=========================

Nottoway-ACC is a physically addressed cache built from independent banks.
Requests enter on the request ports, are hashed to a bank, and each bank runs
its own eight-stage pipeline with its own tag array, data array, combining
unit, atomic ALU, MSHR file, replay buffer and eviction buffer. One host
coherence agent, one bias tracker and the control block are shared by all
banks, and each device memory manager serves a group of four banks. The block
runs on one clock at 320 MHz with one active-low asynchronous reset. What the
ports and registers show is specified in the interface specification.

Block diagram
=============

::

                  clusters: request and response ports
                        |                 ^
                        v                 |
            +-------------------------------------------+
            | ntw_req_port x ports                      |
            | input register, bank hash, response merge |
            +-------------------------------------------+
                        |                 ^
                        v                 |
            +-----------------------+     | response lane per
            | ntw_bank_router       |     | port and bank
            | credits, same-word    |     |
            | groups, bank queues   |     |
            +-----------------------+     |
                        |                 |
                        v                 |
            +-------------------------------------------+
            | ntw_bank x banks                          |
            | tag pipeline    data array    combining   |
            | atomic ALU      MSHR file     replay      |
            | eviction and writeback buffer             |
            +-------------------------------------------+
                 |               |              |
                 v               v              v
        +----------------+ +----------------+ +------------------+
        | ntw_devmem_port| | ntw_host_agent |-| ntw_bias_tracker |
        | x managers     | +----------------+ +------------------+
        +----------------+         |                 |
                 |                 |                 | table reads and
                 v                 v                 | writes on manager 0
            AXI4 to HBM        host link

        ntw_ctrl: APB4 registers, range operations, flip commands,
                  error log, counters

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Unit
     - Modules
     - Function
   * - Request port
     - ``ntw_req_port``
     - Registers each request, computes its bank and merges the response
       lanes of every bank into the port's response channel
   * - Bank router
     - ``ntw_bank_router``, ``ntw_bank_queue``
     - Keeps a credit count per bank queue, groups same-word atomics that
       arrive in one cycle and writes up to two entries per cycle into each
       bank queue
   * - Tag pipeline
     - ``ntw_tag_pipe``
     - Tag and state per way in one SECDED word, MESI and bias states, PLRU
       replacement, hit and victim choice
   * - Data array
     - ``ntw_data_array``
     - Four single-port sub-arrays interleaved by set, SECDED per 64 bits, a
       write buffer, scrub on correct and poison marking
   * - Combining unit
     - ``ntw_combine``, ``ntw_map_from_op``, ``ntw_map_compose``,
       ``ntw_map_segments``, ``ntw_map_rebase``, ``ntw_map_constant``,
       ``ntw_map_add``, ``ntw_map_clamp``
     - Segmented Ladner-Fischer prefix over map composition, eight inputs wide
       and three levels deep, and the segment count used at issue. The
       boundary rule, the re-expression of a constant in a segment's family
       and the constant-map test are single modules shared with the ALU and
       the MSHR chains, and composition and application use the same lane
       adder and clamp
   * - Atomic ALU
     - ``ntw_atomic_alu``, ``ntw_map_apply``, ``ntw_fp32_add``
     - Applies one segment's map per cycle with forwarding, CAS in the same
       loop and FP32 add in a separate pipeline
   * - MSHR file and replay buffer
     - ``ntw_mshr_replay``, ``ntw_mshr_chain``
     - 24 MSHRs, 32 word maps and a 32-entry combining buffer per bank, and a
       32-entry replay buffer that parks requests in arrival order
   * - Response lanes
     - ``ntw_bank_reply``
     - Reserves a word entry per answered port and a line slot per line
       reply at S0, and holds replies until the port takes them
   * - Eviction buffer
     - ``ntw_evict_wb``
     - 12 entries per bank for dirty victims and range writebacks, one write
       per line at a time, answers snoops to the lines it holds
   * - Device memory port
     - ``ntw_devmem_port``
     - One AXI4 manager per group of four banks, 48 reads in flight, bias table
       traffic on manager 0
   * - Host coherence agent
     - ``ntw_host_agent``
     - Carries requests, grants, snoops and snoop responses, routes snoops to
       banks and checks every host message against its state
   * - Bias tracker
     - ``ntw_bias_tracker``, ``ntw_bias_lookup``, ``ntw_bias_table``,
       ``ntw_bias_snoop_reads``, ``ntw_bias_walker``
     - Caches the page bias table in 2,048 entries, one copy per manager group,
       and sequences page flips in both directions
   * - Control
     - ``ntw_ctrl``
     - APB4 register map, range operations, flip commands, error log and
       counters

Bank pipeline
=============

A bank issues one queue entry, fill, snoop or maintenance operation per cycle
at S0, and nothing after S0 stalls. A queue entry issues only once the bank
has reserved what its worst case needs (an MSHR, a replay entry, a word entry
in every port it answers, and a line slot when its reply can be a line). A
fill pass or a replay reserves only in the ports that have room, and the bank
keeps the other replies in its reply store (see `MSHR file and chains`_).
Unused reservations are returned at S2. Combining-buffer entries and word maps
are not reserved at S0, because an atomic that finds none free at S1 parks in
its reserved replay entry.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Select in priority order: snoop, fill and chain apply, walker
       operation, queue head
   * - S1
     - Tag read, MSHR and eviction-buffer address match, combine level 1
   * - S2
     - Tag correction, hit and way, state decision, PLRU update, victim
       choice, MSHR and eviction allocation with a bypass to S1, combine
       level 2
   * - S3
     - Data read of one way, combine level 3
   * - S4
     - Data correction, carry-in from the MSHR word map
   * - S5
     - Atomic ALU, MSHR chain append
   * - S6
     - Reply values, SECDED encode, data write
   * - S7
     - Responses to the port lanes

The tag array is one-read one-write, so state writes never stall lookups, and
S1 sees older state writes through a bypass. A victim's data is read in the
same pass that allocates over it, so an update still in the ALU for that line
is included in the writeback. A miss that finds no usable way or no free
eviction entry at S2 is cancelled with the younger entries of its queue and
issued again in order. A request that hits a line whose range-flush writeback
or device memory write is still in the eviction buffer parks in an MSHR placed
on the line's own way. That MSHR sends nothing. It waits for the entry's
release and then replays its requests against the line, and later requests to
the line park behind it meanwhile, so the rest of the bank's queue goes on. The
line stays cached during the flush, so a miss there would fill a second copy
into another way of the set. A replay that finds the line taken by a snoop in
the meantime asks for it again as a miss does.

The data array decides in S2 what each sub-array does in S3, and registers the
address, selects, write mask and write data at the end of S2, so every macro
input comes from a flop. The S2 operation takes the sub-array of its set and
reads it whether or not it asked for a read, because the read valid depends on
the tag hit. Each other sub-array takes the lowest write-buffer entry of its
sets, or else the staged write. A
write from S6 is registered once (the staged write) before it merges into an
entry, takes a free entry or writes its sub-array, so the choice never waits
for the ALU result of the same cycle. The S3 read is completed from the
buffer, the staged write and the write arriving in S3, in that order of age.
S0 is held by a flop that is set in the cycle before the buffer could hold
two or more of its eight entries. Its bound counts the entries that stay, adds
the write arriving from S6 when its sub-array will be read by the next S2
operation (the S1 operation now) or holds an entry, and subtracts one for each
other sub-array that holds an entry and will not be read. When the hold is
low, the seven operations from S0 to S6 add at most seven entries to the one
that may remain.

A way hits when its stored code word lies within distance one of the lookup's
code word (encoded in S1 from the request tag with a zero state), or differs
from it in one state bit only. The hit is therefore decided on the corrected
entry, and the SECDED decoder runs beside the compare instead of in front of
it. Each lookup reports at most one way with a tag error, the lowest. That way
is logged, counted and rewritten (corrected, or invalid when uncorrectable) in
the same array write as the lookup's own state write. The lookup one cycle
behind read the array before the rewrite and does not report the way again.
Poison received with a fill is logged at S5 of the fill pass, with the way the
line was installed in.

Reply storage
-------------

Reply storage is sized to the traffic. Each port has a lane of ten word
entries, and the bank has 16 line slots of 512 bits that its lanes share. Only
a READ reply carries a line. An atomic reply carries one word at its offset,
and WRITE and ERROR replies carry zero data, so each of these fits a word
entry. A bank issues at most one line READ per cycle, and a fill pass answers
all of its reads with one line, so the line slots need to cover one line
reply per cycle and not one per port.

.. list-table:: Word entry
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Contents
   * - ``tag``, ``status``
     - Tag and status of the reply
   * - ``on_line``
     - The data is the line in slot ``line``
   * - ``line``
     - Line slot, 0 to 15
   * - ``word``, ``position``
     - The reply's only nonzero 64-bit word and its index in the line, used
       when ``on_line`` is low

The response a port sees is the slot's line, or else ``word`` placed at
``position`` with every other bit zero. The lane output is unchanged
(``lane_rsp_t``), so the request ports do not see the split.

An operation issues at S0 only when its port reservations can be made:

* A word entry in the lane of every port it answers. A lane gives one while
  its reserved and occupied entries number fewer than ten.
* One line slot if the operation can answer with a line. These are a READ
  from the queue, a fill pass that answers reads, whose reads share the one
  slot because they all get the line as it arrived, and a replay of a single
  request, whose opcode is read only at S1. The pool gives one while its
  reserved and occupied slots number fewer than 16.
* For each port that a line slot answers, a place in the port's share. A port
  may hold at most six line slots, counted over reservations in flight and
  slots whose line it has not yet taken. A fill pass counts its slot against
  every port it answers.
* For a READ, an MSHR place in its port's read share. A port may hold at most
  12 MSHRs (half of them) with its reads, counted over reads at S1 and S2,
  MSHRs that have recorded a read of the port, and MSHR store slots with a
  reply of the port still to drain (see `MSHR file and chains`_).

A queue entry waits until every check passes. A fill pass, with or without
data, and a replay never wait. A port that fails any of the checks for them
has no room, and its reply goes to the reply store and drains into the lane
later. For a replay, the line checks apply only when it replays a single
request. A port's share therefore also limits how many line READs it can have
answered while it holds ``port_rsp_ready`` low. Its seventh waits at the head
of the bank queue, as any request of a held port waits for its lane.

A reservation ends at S2 when its operation gives no reply (a miss, a parked
request or a cancel), and a line reservation ends there when every port of the
operation is released. Otherwise the operation answers at S7, exactly seven
cycles after S0, and replies to every port it still holds. Its line is then
written into a free slot, and each port's word entry names the slot. A line
slot is free again once every port that it answers has taken its response.

A reservation lasts from S0 until the port takes the response, about nine
cycles. Ten word entries therefore let a port be answered every cycle, and
ten line slots carry one line reply per cycle. The six further slots keep
that rate while one port that holds ``port_rsp_ready`` low keeps its full
share, so the line READs of the other ports go on at the full rate. Two held
ports leave four slots to the others, and three can take all 16. A held
port's own requests still wait for its lane, which stops the bank queue
behind them as the interface specification describes.

Stored replies drain one at a time per bank. A stored line takes a word entry
and a line slot when it drains, and a stored word or a chain reply takes a
word entry only. Each enters its lane in a cycle without an S7 reply to that
port, and a stored line also needs a cycle without an S7 line, because the
slots have one write per cycle. Each keeps one place free in the lane, and a
stored line one in the pool and one in the port's share, so a reservation
made at S0 in the same cycle still fits.

A port answered at S7 in every cycle, such as a hot word, would keep these
replies out of its lane for as long as its stream lasts. A waiting reply
therefore takes priority after 16 cycles:

.. list-table:: Drain priority
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Effect
   * - A stored or chain reply of the port has waited 16 cycles
     - The port takes no reservation at S0 until the reply has entered its
       lane
   * - The waiting reply is a stored one
     - No operation of the bank claims a line slot at S0 in the same period,
       and the stored line keeps no slot back for one
   * - The port refused a response in the previous cycle
     - The count and the priority pause, because a port that holds
       ``port_rsp_ready`` low would otherwise stop every line READ of the bank

A fill pass or a replay that meets a port in this state answers it from the
reply store. The S0 reservations of the port end, and S7 is free for the
reply, seven cycles after the port was stopped.

The line slots are flops. Every port can take a line in the same cycle, so up
to eight slots are read per cycle, which a RAM wrapper with one read port
cannot serve, and a line written at S7 is read by its port in the next cycle.

Bias lookups
============

Each copy of the bias cache takes one lookup per cycle from its four banks and
answers a hit in the next cycle. A lookup that misses waits in a queue of four
per copy, and the table unit fetches the table line of the oldest waiting miss
of one copy at a time through manager 0. The unit keeps the last four table
words it installed in registers. A waiting miss whose word is among them is
answered from the registers in three cycles, without another device memory
read, so a stream that enters a new table word costs one fetch and not one per
waiting lookup and copy. A table update or a dropped word replaces or clears
its register in the same cycle as the cache entry.

The table unit finds a request's table word, bit and one-hot word select from
the device memory window offset when it takes the request, in the same cycle
as the table line address. The page's 64-bit word is taken from the arriving
line through the one-hot select and registered, with the flipped bit replaced
for an update, and the page's bit is chosen from that register in the install
cycle. The register slot that an install writes is chosen in the cycle before
the install, and each copy's compare of its oldest miss with the registered
words is registered like its pending-page compare. No cycle therefore holds
both the window offset and the line's word select, and the large build's
install enables are driven from flops.

The bias tracker is made of the units below. ``ntw_bias_tracker`` itself
counts the open snoop checks, merges the answers to the banks and the host
agent, records for the walker the pages of device-bias snoops and of checks
whose table read failed, and registers the flip page for the banks.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``ntw_bias_lookup``
     - One copy of the bias cache per group of banks, with the lookup
       arbiter, the entry RAM, the stage a and b compare and answer, and the
       bank miss queue
   * - ``ntw_bias_table``
     - The table unit: choice of the next fill, the four recent words, the
       entry valid bits shared by the copies, the table line read,
       read-modify-write and result, and the pages owed host bias
   * - ``ntw_bias_snoop_reads``
     - The snoop miss queue, the 16 snoop table reads in flight, the counters
       that bound how often they pass the table unit, the read port shared with
       the table unit and the queue of read answers
   * - ``ntw_bias_walker``
     - The flip contexts described under Page flips

Page flips
==========

The bias tracker runs two flip contexts in ``ntw_bias_walker``, one for APB
commands and one for flips started by snoops to device-bias pages. Each bank
walker has a line-operation slot and one acquisition slot for each line of a
page that the bank holds, 4 in the large build and 16 in the small build
(``acquire_slots`` in ``ntw_pkg``, at most the bank's MSHRs). An acquisition
(``LOP_ACQUIRE``) can wait for a host grant, so it is kept apart from the walks,
which need nothing from the host. The command context sends a page's
acquisitions as fast as the operation registers take them, and ``ntw_bias_walker``
counts the acquisitions open at each bank against its slots. The slots take
their passes in rotation, so every acquisition of a page has its request at the
host at the same time and ends on its own answer, and the host answers of a
page's lines overlap rather than add up over the lines of a bank. A bank
reports one acquisition per cycle, apart from the other line operations
(``bank_bias_op_done_acquire``), in any order, and it answers the other line
operations in order.

Snooped lines take a separate path. The host agent hands each snoop whose
bias check finds device bias to the walker with its snoop ID and goes on to
the next check. The walker queues the line (64 entries, one per snoop ID) and
moves the queue head into a per-bank register, from which the bank walker
takes it into a snooped-line slot beside its line-operation slot. The two
slots share one pass in the pipeline, and the snooped line goes first. The
pass invalidates the line like ``LOP_INVALIDATE``. A clean or absent line is
reported at S2, and a dirty one frees the slot at S2 and is reported when its
eviction entry is released after the write response, so the slot never waits
for device memory. The walker turns these reports into a vector of finished
snoop IDs, and the host agent answers each such snoop RSP_I itself, after any
bank answer in the same cycle, without sending it to the bank.

The snoop context keeps the pages of these snoops in a 64-entry circular
buffer, in the order of their first snoops. Every entry is compared with the
page of each snoop handed over, with the page of a command in the cycle the
walker takes it from the control unit, and with bank lookups, table fills and
the host's lookup in the tracker. The tracker registers the compare for bank
lookups and fills, so a bank lookup enters one cycle after its page was
compared. A lookup taken in the cycle the page enters the buffer is answered
before the snooped line's pass reaches S2, at least five cycles later, and the
pass then waits for the miss's MSHR. The context walks the oldest page with
``LOP_INVALIDATE`` through the line-operation slots, writes its table word and
frees the entry when the write has completed, or when the update's read has
failed. No entry is made for a page
while a command flips it to host bias. The compare with a command's page
(``command_start_pending``) covers the valid entries and the entry pushed in
the same cycle. When it finds one, the command stays in ``CMD_PROBE`` without
a table request until no entry of its page is left (``command_wait_q``). An
entry of the command's page made after that cycle is walked after the command
has returned to ``CMD_IDLE``, and the entries behind it wait with it
(``snoop_head_held``). The bound for a recorded flip in the interface
specification (Bias flips and the host) counts that wait.

A walk's table write reads and writes the table line through the table unit.
It is taken only when no snoop table read is in flight, so that no snoop read
returns the line from before the write, and no snoop read is loaded from its
start to its answer (``TU_FINISH`` and ``TU_ANSWER`` included), so a waiting
update of the other flip context finds none in flight and is taken in the next
cycle. While a walker's write waits, the tracker counts the snoop reads it
loads. At 48 it loads no more until the write is taken, so the reads in flight
drain and a host whose checks keep missing the bias cache cannot hold a flip
open. When a walker's first read of the line returns an error, the table unit goes
from ``TU_READ_WAIT`` back to ``TU_READ`` (``table_repeated_q`` set) and reads
the line once more, for a probe and an update alike. The line address is held
from the request's start, and the repeat is due at once
(``table_reads_repeat``): it goes to the read port ahead of the snoop reads,
after a snoop read already presented, which stays until taken. A walker's read
that returns poison, or a second error, has failed: it goes to ``TU_FINISH``
with nothing written, drops the word from the bias cache and answers the
walker with ``table_walker_read_failed``. So a table line that keeps failing
holds the table unit, and the fills and flips behind it, for two reads of the
flip only. The command context sends a flip to host bias whose probe failed
from ``CMD_PROBE`` to ``CMD_INVALIDATE``, whose walk gives up only DC and DD
lines. A flip to device bias goes to ``CMD_DONE`` with ``command_aborted_q``
set, at once from ``CMD_PROBE`` with no line operation sent, and from
``CMD_UPDATE`` only as it moves to ``CMD_DONE``, so the page's bias checks
during ``CMD_UPDATE`` are unchanged.

A flip to host bias whose update read fails, or whose write's B response
carries an error, leaves its page owed host bias in the table unit. The unit
holds four table lines, each with a key (the line within the table) and a
512-bit mask of owed pages, in flops beside the recent words. At
``TU_FINISH`` the failed update sets the page's bit in its line's entry, or
takes a free entry, and the context ends as after a write: the snoop context
frees its place, and the command context ends from ``CMD_UPDATE`` without
``command_aborted_q``. With no entry free, the table unit answers
``table_walker_held``, the context walks the page again, the snoop context
without freeing its place, and every entry becomes due. Every table unit read
clears its line's owed bits as the line arrives, before the word is compared,
installed or written back, so a write of the line ends its owed bits and
frees the entry. The snoop table reads compare the page at the head of their
answer queue with the entries a cycle ahead, as they compare it with the
pending pages, and a good answer of an owed line, like a good fill or probe
read, makes the entry due. A due entry is written (``TU_OWN_OWED``, a read and
a write, with no second read after an error) when the table unit has no
walker request and no fill, no snoop read is in flight and no snoop check
waits. The write holds the snoop loads as an update does, and after it
``owed_gate_q`` keeps the walkers' updates waiting until one snoop read has
been loaded, so that a waiting snoop read meets the write and at most one
update of each flip context before its load.

A bias check whose table read fails answers host bias. For a page that is not
owed, the snoop read's answer carries the failure
(``reads_tracker_answer_unknown``), and the tracker records the page as for a
device-bias answer. A failed fill for a page that is not owed is not
answered. The table unit offers its page to the tracker
(``table_tracker_record_valid``) and returns to ``TU_IDLE`` without popping
the miss, which is taken again once the page's flip has ended. The tracker
records the page only when no check records one in that cycle and the host
agent's claims on the record (``host_bias_record_claim``) leave a place free,
counting a snoop transfer in the same cycle unless a place is already held
back. When none is free, ``place_wait_q`` holds one place back from the host
agent (``bias_host_record_free``) until the page is recorded or its miss is
answered, so the claims drain and the place frees for the miss. An offer for
the page of the command context (``miss_checked``) is taken as a snoop check
of the page, which aborts a flip to device bias up to its commit. The miss's
MSHR would otherwise wait for the page's walk, the walk for the command, and
the command's acquisition of the line for the MSHR.

A host-to-device command flip acquires the page's lines, freezes the page,
commits and then converts the lines. An acquisition reports its line owned
when its pass finds the line in E or M. Until the commit, an unowned report, a
line loss reported by a bank (``bank_bias_lost``), a snoop check of the page,
a failed fill of the page or an open host-bias snoop of it aborts the flip.
Once every acquisition has
reported, the walker enters ``CMD_FREEZE``, from which range walks skip the
page's lines (``walker_command_frozen``). The commit is taken after five
cycles in that state, one for the freeze to reach the banks and four for their
loss reports, so a line taken just before the freeze reached its bank still
aborts the flip. A bank reports a loss through one register (``lost_q``), so
an uncorrectable tag error at S2 up to the cycle before the commit aborts the
flip. A miss to a line dropped later allocates its MSHR at S2 no earlier than
the commit's cycle, and its lookup is answered at least three cycles after
that (the request, stage a and stage b of ``ntw_bias_lookup``), when
``walker_command_device`` is already high, so no miss of the page asks the
host for its line once the flip has committed. From the commit
(``CMD_CONVERT``) every bias check of the page answers device bias without a
table read (``walker_command_device``) until the new table word is installed,
and the page's E and M lines answer snoops as DC and DD until the walk has
converted them (``walker_command_committed``). A snoop checked after the
commit therefore records the page for a device-to-host flip in the snoop
context, which is walked after the command, so the page ends in host bias. The
conversion walk sends ``LOP_TO_DEVICE`` for every line, which moves an E line
to DC and an M line to DD at S2, and the walker writes the table word
(``CMD_UPDATE``) once every line operation has reported.

Bank lookups of a page wait while a command flips it to host bias
(``page_flipping``) and while it has a recorded snoop-started flip
(``walker_pending_page``), both in ``ntw_bias_lookup``. A line operation waits
at S2 for its line's MSHR to free and for its line's eviction entry to be
released. ``LOP_INVALIDATE`` acts only on a line in DC or DD, and waits only
for an MSHR whose lookup answered device bias and for an eviction entry with a
device memory write (``evict_host_s2`` low), because its page's bias may not
be known. A line that the host granted, its MSHR and its WRITEBACK are left to
go on as usual. Every line operation other than an acquisition passes over an MSHR
in its bias lookup (``mshr_bias_pending``, ``MS_BIAS_REQ`` or
``MS_BIAS_WAIT``), whether the MSHR is a new miss or was re-armed after losing
its line. Such an MSHR has sent nothing and its line is not cached, so there
is nothing to flush or convert, and its lookup can be held by a flip that
cannot end before the operation does, the operation's own flip to host bias
or, for ``LOP_TO_DEVICE``, a snoop-started flip recorded after the commit.
``LOP_TO_DEVICE`` also passes over an MSHR whose lookup answered device bias
(``mshr_device_bias``, the entry's ``device_bias`` bit, cleared by a re-arm),
because its fill brings the line in DC, or DD after a write. At the commit no
MSHR or eviction entry of a line of the page is open, because every
acquisition reported its line owned from a pass that found neither, and a line
can only gain one after that through a range pass, a snoop or a tag error on
it, which the bank reports as a loss. After the commit the page's lines are
kept from victim choice and range walks, and a new MSHR of one of them is a
miss whose lookup answers device bias or is held as above, so the conversion
walk never retries. A line operation held on an MSHR is woken when the MSHR
frees or enters its bias lookup, so the walk and a re-armed MSHR never wait
for each other. A range walk waits only for an MSHR whose way holds a line of
its range (``pending_ways_s2``), which an MSHR in its bias lookup never does,
because its way was cleared at allocation or its line was lost, and an
eviction entry waits only for the host or device memory.

A page flipping to device bias keeps its host bias for bank lookups until the
commit, and a snoop to the page or a failed fill of it before the commit
aborts the flip, so no flip of the page is recorded while its acquisitions
run. An acquisition therefore
waits only for MSHRs whose lookups are answered, and it reports at once when
the flip aborts. An acquisition that finds an MSHR with a fill pass still
ahead (any state but ``MS_ACTIVE``) takes the line through it. The pass marks
the MSHR (``acquire`` in the entry), and a marked MSHR whose fill brings the
line in S asks for the UPGRADE at that fill pass, as a shared fill under a
chain does. A marked MSHR that has sent nothing yet and holds no merged read
asks for RD_OWN in place of RD_SHARED. The acquisition sends no request of its
own and ends on the first pass after the MSHR frees, which finds the line in E
or M, or reports it lost. An MSHR past its fill pass only drains its replays,
so the acquisition waits for it to free and then sends its own UPGRADE or
RD_OWN. An MSHR that holds a range-flushed line until its eviction entry's
release (``hold``) is never marked (``mshr_acquire_open`` is low for it),
because a snoop can take the line or leave it in S before the release. The
acquisition waits for it as for an MSHR past its fill pass. Both waits are
limited by the MSHR lifetime bound in `MSHR file and chains`_.

An abort holds ``bias_bank_flip_abort`` from the tracker for as long as the
command context drains (``CMD_ABORT_DRAIN``). A bank then issues no acquisition
pass and reports each open acquisition unowned at once, whatever it waits for,
and every MSHR takes its mark back (``walk_mshr_unmark``). The entry records
whether the mark alone asked for ownership (``acquire_own``) or for the
UPGRADE of a shared fill (``acquire_upgrade``). Such a request that is not yet
on the host channel is dropped, so the MSHR sends RD_SHARED, or goes back to
``MS_ACTIVE`` with the line in S. The drain therefore never waits for an MSHR,
and no report of the aborted flip is left for the next one.

Until the acquisition holds its own MSHR or has marked one, a queue entry to
its line that would allocate one is cancelled with the younger entries of its
queue, as for a full set, and issued again once the acquisition has its MSHR or
has ended. The line's requests therefore never take a new MSHR ahead of the
acquisition. The compare with the acquisition's line is made at S1 and
registered, so a request already at S2 when the acquisition is taken can still
allocate, and the acquisition then finds that one. An acquisition pass is
issued whether or not an MSHR is free, and carries whether S0 found room
(``walk_room`` in the operation). Only a pass with room reserves an MSHR and
allocates one at S2. A pass without room can still mark the line's MSHR, and
otherwise its slot waits until S0 sees room again, not for a wake, so a busy
MSHR file delays only the acquisitions that need an MSHR of their own. Room
for an acquisition is an idle MSHR, whether or not its store slot holds
replies, so the wait ends when the first MSHR of the bank frees, within one
MSHR lifetime, whatever the ports do.

Reset
=====

``rst_n`` enters ``ntw_rst_sync``, whose flops it clears asynchronously and
which releases the internal reset two edges after ``rst_n`` rises. Every
handshake output of the block is driven by a flop on that internal reset, so
the assertion of ``rst_n`` clears it without a clock edge. The request ports,
the host response and snoop inputs stay closed until every bank has swept its
tag array.

MSHR file and chains
====================

A miss allocates one of 24 MSHRs at S2, and a later request to the same line
never allocates a second one. A combinable atomic that misses, or that meets
an MSHR whose chain is open, joins the line's chain instead of parking. This
holds for an MSHR allocated by a read miss too (RD_SHARED, or a device memory
read), whatever the line class.

A read that misses is recorded in the MSHR it allocates and is answered by the
fill pass, with the line as it arrived. A later read to the line is recorded
the same way while the MSHR has no fill data yet, no write or atomic has
reached the line, nothing is parked and no snoop waits. No read is recorded
after the first fill pass (``closed``). A marked MSHR waiting after its shared
fill for its UPGRADE, with nothing parked or chained (``mshr_mark_shared``),
lets a read hit the S copy instead of cancelling it. A write that meets it at
S2 is cancelled, and the cancel takes the younger queue entries in S0 and S1
with it, while an atomic joins its chain, which clears the flag from the next
cycle. A read issued behind either therefore never reaches the flag first. The MSHR records up
to six reads per port (``ReadsPerPort``). The first read's tag is kept in the
MSHR entry with a count of the port's later reads, and the later tags are
written as they arrive into the MSHR's row of the read tag RAM in the reply
store, five places per port. A seventh read from a port parks, and so does
every later request to the line. The fill pass
answers the first read of each port at S7, before its chain is applied,
through a word entry and a line slot reserved at S0 when the port has room
(see `Reply storage`_). The later reads of a port, and a first read whose port
had no room, get the same line and status from the reply store, a port's
first read ahead of its later ones and those in the order they arrived. A
recorded read therefore precedes every chained atomic, and a read that
arrives after an atomic has joined parks and sees the chain's result.

Neither a fill pass, a replay nor a chain reply waits for a full lane before
its MSHR frees, because a port that holds its responses would otherwise hold
the line's fill, the snoop waiting on it and the other ports' requests to the
line. A reply whose port has no room at S0 is kept in the bank's reply store
and drains into its lane later.
The store has one slot for each of the 32 replay entries and one for each
MSHR. A replay that leaves replies keeps its entry's slot, and the entry is
not reused, until they have drained. A fill pass that leaves replies takes its
MSHR's slot, and the MSHR itself is freed as usual. Until the slot has
drained, its MSHR index is taken only by a flip's acquisition, and a read is
not recorded in an MSHR of that index. A write, an atomic or a group can leave
its own reply in the slot at its fill pass, so it needs an empty slot as a
READ miss does. An acquisition leaves no reply, so it takes an index whose slot
still holds replies first. A port that holds ``port_rsp_ready`` low therefore
keeps at most its read share of 12 indices from the queue's misses, and none
from acquisitions. At S0 every queue entry needs an MSHR whose slot is empty,
and an acquisition pass needs only an idle MSHR.

A slot holds the line of a line reply (a read, or the reads of a fill pass),
or one word per port for a write, an atomic or the members of a group,
with each port's tag and status. An MSHR's slot also counts the later reads
of each port that are still to drain, and their tags stay in the read tag RAM
until then. Its row is written only while the slot is empty. Replies are
written from S7, one segment at a time for a group, and drain one at a time
per bank into a word entry left over after the reservations, ahead of chain
replies. A stored line takes a line slot only as it drains. The fill buffers
are read only by fill passes, so a freed MSHR's buffer can be reused at once.

Each chained word has a composed map in a pool of 32
word maps per bank, keyed on family and lane mode as a combining segment is.
Each chained request takes one entry of the 32-entry combining buffer, which
holds its exclusive prefix within the chain, its port, tag, size and lane.

.. list-table:: Chain append
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S1
     - Assigns buffer entries and a pool slot out of those free and not
       assigned to the operation in S2, and registers the matched MSHR
   * - S2
     - Looks up the word map of that MSHR and checks the key. The lookup
       comes a cycle after the table write of the operation ahead, so it
       needs no bypass and does not wait for that operation's tag read and
       allocation. Joins when the
       chain is open, the entry is a single segment whose key fits the word
       map, and its entries and slot were found. The entries and the word's
       table entry are taken here
   * - S4
     - The word map is the carry-in of the combining unit, with the map
       written at S5 by the operation ahead bypassed in
   * - S5
     - The prefixes are written into the buffer entries, and the composed
       segment map becomes the new word map

A chain is open while the MSHR has not issued its fill pass, holds no parked
request and holds no waiting snoop. Anything that can neither join nor be
recorded (CAS, FADD, WRITE, a READ that is not recorded, a group of several
segments or with another key, or a full buffer or pool) parks in the replay buffer, and from then on every request to
the line parks, which keeps per-port and per-line order.

A fill pass that brings only an S copy (GRANT_S on a host memory or host-bias
line) while the MSHR has a chain writes the line in S and answers its reads,
but leaves the chain in place. The MSHR is then armed again with UPGRADE and
the chain opens again, and the fill pass of the upgrade grant applies it. An
atomic that reaches S2 while the shared fill pass is between S0 and S2 finds
the chain closed and parks. With GRANT_E or GRANT_M, or a device-bias fill
(DC), the first fill pass applies the chain.

The fill pass closes the chain. An operation that joins at S2 in the cycle the
fill pass issues at S0 appends three cycles ahead of the fill pass, so the
fill pass reads every word map at S5 after the last append. It applies each
word map to the filled word (or to the S copy in the array when an UPGRADE
grant carries no data), writes the line, frees the pool slots and records the
filled word in every buffer entry of the MSHR. A word that arrived poisoned
stays poisoned unless its composed map is constant, and every chained reply on
it is POISON.

Buffer entries drain into the response lanes, one entry per port per cycle,
through a reply register per port that applies the prefix to the filled word.
A chain reply enters a lane only in a cycle without an S7 reply or a stored
reply to that port and while the lane has two free slots, so a reservation
made at S0 in the same cycle still fits, and it takes priority over the
port's reservations after a wait (see `Reply storage`_).

Once the fill pass has recorded the filled word, a buffer entry holds
everything its reply needs (prefix, word, port, tag, size and lane), so the
entry is the reply's store and needs neither the MSHR nor the port. The MSHR
is freed when no entry of its chain still waits for the fill and its replay
list is done, and its chain replies drain afterwards for as long as their
ports hold ``port_rsp_ready`` low. A chain has at most 32 members, one entry
each, so the buffer holds every reply of the longest chain. An entry drains
only after its fill, and a later fill pass of a reused MSHR index bases only
entries that still wait, so the entries of a freed MSHR are never touched
again. Its replies in the reply store do not hold it either. While a held
port keeps entries, fewer are free for new chains, and an atomic that finds
none parks as described above.

Snoops follow the MSHR's grant. Before any grant, or with only an S copy while
an UPGRADE is outstanding, a snoop is answered at once from the line state.
After a grant it waits in the MSHR until the fill pass, and with it the chain,
has been applied, and its data then holds the chain's result. A snoop that
waits on a GRANT_S under a chain is released when the shared fill pass arms
the UPGRADE, and is answered from the S copy.

A snoop to a line with a device memory write in the eviction buffer, queued or
issued, waits for that write's response, whatever the bias of the line. It
goes into a deferred queue of four, whose head is issued again only after the
eviction buffer has changed (victim data arrived, a write was answered or an
entry was released). An event in the cycles the snoop spent between S0 and S2
lets it go again at once, because its S1 match may have missed the change.

A snoop that takes a host line's data from the eviction buffer marks the entry
as taken. The S1 match reports the mark, including a take at S2 in the same
cycle, so a later snoop is answered from the tag state while requests to the
line still wait for the entry's release. A WRITEBACK in the buffer's output
register has not yet reached the host agent, so the take withdraws it and the
register is emptied in the next cycle. One that the agent has already taken is
on ``host_wb``, and its entry waits for the WB_ACK.

An MSHR takes parked requests only until its first fill pass. From then on a
queue entry that meets it and can neither join its chain nor be recorded is
cancelled, with the younger entries of its queue, and issued again when an
MSHR frees, as for a full set. The same holds for a line already filled in E,
M, DC or DD under an MSHR with a grant. Such an MSHR only drains its replays
and replies, so parking behind it would keep a hot line on the replay path for
as long as new requests arrive. An MSHR that holds a range-flushed line takes
parked requests until the eviction entry's release.

Its replay list therefore only shrinks after the first fill pass. A replay
never parks again either, because only queue entries are chain candidates at
S1, and a replay at S2 is either answered or re-arms the MSHR in place with its
entry kept at the head of the list. A replay that finds the line in S re-arms
it with UPGRADE. One that finds the line gone re-arms a host memory MSHR at its
host request and a device memory MSHR at its bias lookup (``MS_BIAS_REQ``),
because the page may have started a flip since the last answer. The lookup then
waits for a flip to host bias as a new miss does. An MSHR is freed within the
bound below, counted from its allocation. The bound adds the rows of the snoop
bound (see the interface specification, Snoop bound) that an MSHR can meet, is
derived rather than measured, and holds whatever the ports do, provided the
host keeps ``host_req_ready`` and ``host_wb_ready`` high. The time the host
takes to answer each of the MSHR's requests, and a victim's WRITEBACK, is
added. So is the time a request waits in the host agent behind a snoop of its
line (see the interface specification, Writebacks), up to the snoop bound for
each such request, the MSHR's own or one ahead of it. Without a snoop to the
line an MSHR sends at most two requests, its own and one UPGRADE when a replay finds the line in S or a shared fill has a chain
or a flip's mark. Each snoop that takes the line from it can add one more
request, which may be a RD_OWN answered without data and followed by a device
memory read, so each such snoop adds the request, device memory read, fill pass
issue and fill pass rows again (817 cycles, small 533). On a device
memory line the bias lookup row comes first as well (2,977 cycles, small
2,693). A snoop that takes a device-bias line has started the flip of its page
to host bias, and the lookup also waits for that flip, which ends within the
bound for a recorded flip, counted from the snoop's transfer (see the
interface specification, Bias flips and the host). A lookup whose table read
fails, for a page that is not owed host bias, takes longer than the bias
lookup row, and the interface specification (Responses) gives what it adds to
the bound and to the waits bounded by one MSHR lifetime.

.. list-table:: MSHR lifetime in cycles, from allocation
   :header-rows: 1
   :widths: 30 8 8 54

   * - Step
     - Large
     - Small
     - Basis
   * - Bias lookup of a device memory line
     - 2,160
     - 2,160
     - The bias lookup (4) and table read (2,156) rows of the snoop bound
   * - Device memory write of the line
     - 128
     - 128
     - A miss behind its own line's device memory write in the eviction
       buffer, as the snoop bound's row
   * - WRITEBACK of the line
     - 192
     - 48
     - A miss behind its own line's host memory WRITEBACK. The 11 other
       eviction entries of the bank are ahead, each taken in one rotation
       of the agent over the 16 (small: 4) banks, then its own. The WB_ACK
       is a host answer
   * - Request presented to the host agent
     - 384
     - 96
     - The 23 other MSHRs of the bank ahead, each taken in one rotation of the
       agent over the 16 (small: 4) banks, then its own
   * - Device memory read
     - 272
     - 272
     - The fill row of the snoop bound
   * - Fill pass issued
     - 153
     - 157
     - The row for the other work of the bank at S0
   * - Fill pass
     - 8
     - 8
     - S0 to S7. The chain's entries are based at S5, and their replies
       drain after the MSHR has freed
   * - Replays
     - 256
     - 256
     - 32 replay entries, each issued within 8 cycles of the one before
   * - One re-arm
     - 545
     - 261
     - The UPGRADE: the request, fill pass issue and fill pass rows again
   * - Bound
     - 4,098
     - 3,386
     - Plus the host's answers, and for each snoop that takes the line 817
       (small: 533) on a host memory line or 2,977 (small: 2,693) and the
       wait for a flip on a device memory line

Combining unit and atomic ALU
=============================

A group is a queue entry with at most one combinable atomic per port, all to
one 64-bit word, in port order. It passes through ``ntw_combine`` whole. The
combining unit divides it into segments by key (family and lane mode, as the
interface specification defines them), composes the maps of each segment in a
segmented Ladner-Fischer prefix over S1 to S3, and gives every member the
exclusive prefix of the members before it in its segment. At S4 the carry-in
map is composed in front of the first segment. It is the identity on a hit,
and the MSHR chain path may supply a word map there instead.

A group of S segments takes S consecutive ALU cycles, which are reserved at
issue:

* At S0, ``ntw_map_segments`` counts the segments from the members' opcodes
  and sizes. The combining unit takes its boundaries from the same module at
  S1, so the two cannot disagree. The issue
  stage leaves the next S - 1 slots empty. Snoops, fills and replays wait for
  those slots as well.
* At S2, a group that hits starts its later segments. Each one takes one of
  the empty slots from S3 on with the group's set, way and word, reads no
  array and carries its segment number.
* At S5, the ALU applies the segment's composed map. The first segment starts
  from the word as read and forwarded. Segment k starts from the ALU's own
  result register, which holds what segment k - 1 left one cycle earlier.
* At S6, each member's reply is its prefix applied to the value at the start
  of its own segment, and the members of segment k are answered at S7 of the
  slot that applied segment k.

A replayed group is read from the replay buffer only at S1, so at S0 it
reserves one ALU cycle per member, which is never fewer than its segments.
The slots it does not need stay empty.

A group of one family has one segment and takes one slot, so a hot word
sustains one group per cycle. The next group on the word takes its start
value from the S6 line write through the S5 forwarding path. The only logic in
the loop from the ALU result back to its input is one map apply and the
forwarding multiplexers, and a multi-segment group adds no second apply to
that cycle.

CAS is a compare and select in the same loop. FADD runs in the separate FP32
adder, and later operations on its word wait at S0 until the sum is close
enough to be forwarded. The sum writes the array at S6 of the slot two cycles
behind the FADD, in which only a snoop may issue. A group of several segments
waits at S0 while one of its later segments would take that slot.

Poison
------

A segment leaves a poisoned word poisoned and unchanged, unless its composed
map is constant over the whole word (for example a clamp whose bounds meet, a
64-bit STORE or SWAP, or Boolean maps that force every bit). A constant
segment writes its value and clears the poison, and the segments after it
apply to that value as usual. The poison seen by the first segment is kept
for the whole group, so every reply of a group that started on a poisoned word
is POISON.

Builds
======

.. list-table::
   :header-rows: 1
   :widths: 44 18 18 20

   * - Parameter
     - Large
     - Small
     - Formal
   * - Package configuration
     - ``CfgLarge``
     - ``CfgSmall``
     - ``CfgFormal``
   * - Capacity
     - 4 MiB
     - 512 KiB
     - 8 lines
   * - Request ports
     - 8
     - 4
     - 2
   * - Banks
     - 16
     - 4
     - 1
   * - Ways
     - 16
     - 8
     - 2
   * - Sets per bank
     - 256
     - 256
     - 4
   * - MSHRs per bank
     - 24
     - 24
     - 2
   * - Combining-buffer and replay entries per bank
     - 32
     - 32
     - 4
   * - Eviction entries per bank
     - 12
     - 12
     - 2
   * - Bank queue depth
     - 8
     - 16
     - 4
   * - AXI4 managers
     - 4
     - 1
     - 1
   * - Reads in flight per manager
     - 48
     - 48
     - 4
   * - Bias cache entries (copies)
     - 2,048 (4)
     - 2,048 (1)
     - 4 (1)
   * - Word width in the datapath units
     - 64
     - 64
     - 4

Both shipped builds are wrappers (``ntw_large``, ``ntw_small``) around one
``ntw_top`` with a configuration parameter. The formal configuration elaborates
the datapath units from the same RTL at proof size.
