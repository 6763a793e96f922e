=============
Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and were given only the requirements and the plan. They worked concrete
cases through it (operations meeting on the same state, full queues, errors
and resets in mid-operation) and recomputed its budgets. Every fault they
could show is listed below with its fix, which the architecture and the
interface specification already contain. Cases found after that review were
fixed in the same way and are listed after the first fourteen. The change to
page flips and the snoop bound (row C7) was reviewed the same way by a reviewer
given only the requirements and the changed specification, and its findings
are rows D1 to D7. The fixes of rows C9 and D2 were reviewed the same way, and
their findings are rows E1 to E11 and F1 to F12.

Those findings traced back to two rules of the plan, which acquired lost lines
again before a flip to device bias could complete and flushed a snooped line
to device memory before its answer. The plan was changed. A flip to device
bias now aborts on any loss of a line or any snoop to the page before its
commit, a device-bias snoop is answered from its own line's state, snoop bias
checks are pipelined, and WRITEBACK and WB_ACK travel on channels of their
own. One reviewer read the requirements and the changed plan, and the five
cases found are rows G1 to G5. The same reviewer found no fault in a snoop and
the commit in one cycle or one cycle apart, in the link figure for a stream of
dirty host victims, or in 64 snoops to 64 pages. Rows D1 to D7, E1 to E11
and F1 to F12 end either fixed, with the test that covers them, or closed by
the redesign, with the reason. Rows L1, C4, C7, C8 and C9 give fixes that the
redesign replaced. A row marked fixed names its tests, and a test that still
fails on the design is listed in ``dv/known_issues.txt`` with what it saw.

Severity is high where the plan as first written would corrupt data, lose a
response, break coherence or deadlock, and medium where it would miss a target
or fail only in a narrower case.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - O1
     - An ADD misses on host line X and port 2 parks a WRITE and a READ of X.
       After GRANT_M, a SNP_SHARED replays before them and leaves X in S. The
       WRITE needs UPGRADE and parks again behind the READ, which then hits
       without the WRITE, and the WRITE waits on an MSHR that never fills.
     - High
     - The MSHR keeps its line until its replay list is empty. A replay that
       lacks state re-arms the same MSHR and keeps later replays parked, and
       the snoop waits for requests parked before it.
     - ``top_large_grant_snoop`` and ``top_small_grant_snoop`` (grant, snoop,
       parked WRITE and READ from one port) pass. The pipeline model finds it
       as counterexample P2 (``make model``).
   * - O2
     - A READ misses with RD_SHARED and an ADD joins. After GRANT_S the MSHR
       sends UPGRADE, then SNP_INV arrives. The snoop waits for the chain, the
       chain for the UPGRADE grant, and the host for the snoop response.
     - High
     - A snoop never waits for a later UPGRADE's grant. Holding only S, the
       line is answered at once and the UPGRADE is granted with data.
     - ``top_small_upgrade_snoop`` and ``bank_chain_upgrade`` pass.
       ``top_large_upgrade_snoop`` has not been run on the current RTL and
       stays listed as a known issue. The message model finds the deadlock as
       counterexample M3 (``make model``).
   * - O3
     - ADD64 +1, SWAP32 on the low half and ADD64 +1 in one group leave the
       high half depending on the carry out of a constant, which no encoding
       holds. The same happens in an MSHR chain.
     - High
     - Segments and word chains are keyed on family and lane mode. A 32-bit
       STORE or SWAP joins only Boolean and 32-bit segments.
     - ``top_large_groups``, ``top_small_groups`` and the ``combine_unit``
       tests pass, and so does the two-input combining proof (``make formal-
       combine``). ``bank_groups`` and ``bank_large_groups`` send ADD64,
       SWAP32 and ADD64 in one group, and groups with every segment boundary
       position. For chains, ``bank_chain_pending`` keys two words of one
       line differently, and ``bank_chain_poison_constant`` gives a chain of
       64-bit stores the key of the ADD group that follows.
       ``top_large_chain_values`` and ``top_small_chain_values`` send ADD64, SWAP32 and ADD64, and ADD64
       then ADD32, to cold words from several ports.
   * - O4
     - Eight ports ADD to a cold word. After the fill has applied the chain, a
       group issued while replies drain joins the still-allocated MSHR and is
       never applied. A group one cycle ahead of the fill pass races the same
       way.
     - High
     - The fill pass closes the chain. Groups ahead of it hand their appends
       to it, and later atomics take the hit path.
     - ``bank_chain_over_buffer`` (48 requests to one cold word) passes.
       ``bank_chain_fill_race`` streams groups at cold lines to reach a group
       at S2 in the cycle the fill pass issues. The pipeline model finds the
       case as counterexample P3 (``make model``). ``top_large_chain_long`` and
       ``top_small_chain_long`` send 40 atomics per port to a cold word, and
       sweep a group across the cycles around the fill of a device-bias line
       and the grant of a host line.
   * - O5
     - A miss at S2 picks dirty line V as victim while a READ of V is at S1.
       The READ misses, finds no eviction entry and reads stale device memory.
       An MSHR allocated at S2 is likewise missed by a request at S1.
     - Medium
     - New MSHRs and victims enter their address matches at S2 with a bypass
       to S1.
     - ``top_large_stage_behind``, ``top_small_stage_behind``, ``bank_misses``
       and ``bank_one_set`` pass. The pipeline model finds it as counterexample
       P1 (``make model``).
   * - L1
     - During a host-to-device flip a snoop takes line A in M. The flip
       completes without A, and a later device read takes stale device memory.
       The host still records device ownership after the flip and may snoop.
     - High
     - The flip's last step checks that all 64 lines are owned and acquires
       lost ones again. A snoop to a device-bias page starts a device-to-host
       flip. The redesign replaces the second acquisition with an abort (row
       G2).
     - ``top_small_flip_snoop`` passes (see C7). The message model finds the
       stale read as counterexample M6 (``make model``).
   * - L2
     - As O1 with a parked CAS, which replays after the snoop invalidated X,
       cannot allocate a second MSHR and waits forever.
     - High
     - As O1
     - ``top_large_grant_snoop`` and ``top_small_grant_snoop`` include a parked
       CAS and pass.
   * - L3
     - An ADD to a line of a page flipping to host bias allocates an MSHR whose
       bias lookup waits for the flip, while the flip waits for the MSHR.
     - High
     - An MSHR waiting on a bias lookup has sent nothing and holds no data, so
       the walker passes over it and it resolves after the flip.
     - ``top_large_flip_miss`` and ``top_small_flip_miss`` pass. The message
       model finds the deadlock as counterexample M7 (``make model``).
   * - L4
     - Reset falls between an accepted AW and its W. After reset the old W
       pairs with a new AW, and old R or B responses match new IDs.
     - High
     - The block's reset also resets its AXI4 subordinates and the host
       link's device side.
     - ``top_large_reset_traffic``, ``top_small_reset_traffic`` and the
       ``first_cycle`` tests reset the models with the block. The top checker
       asserts that every handshake output is low at each edge at which
       ``rst_n`` is sampled low. The small-build tests pass.
   * - L5
     - Same as O2, found independently
     - Medium
     - As O2
     - As O2
   * - B1
     - 90% of four managers needs 3.6 bias lookups per cycle, and one SRAM
       gives about one, capping device reads at 39 to 52%.
     - High
     - One copy of the bias cache per manager group, each answering its group
       every cycle. Fills and flips write every copy.
     - ``top_large_perf_devmem`` reaches 81.9% of the AXI4 ports against 90%
       (listed as a known issue), and ``top_small_perf_devmem`` 100%.
       ``mem_bias_tracker`` measures one lookup per cycle per copy on cached
       words.
   * - B2
     - Bank queues of depth 4 give 74 to 96% on uniform random hits, and a
       5-cycle credit loop caps the hot word at 6.4 per cycle.
     - High
     - Queue depth 8 (large) and 16 (small), at least the credit loop plus
       two, with the loop stated in the specification.
     - ``top_large_perf_hits`` measures 97.5% and ``top_small_perf_hits``
       91.6%. ``top_large_hot_word`` reaches 8.00 completions per cycle
       against 7.5.
   * - B3
     - Four eviction entries, held 36 cycles for device writes or 170 for host
       writebacks, allow 44% and 48% of the read targets over dirty lines.
     - Medium
     - 12 entries per bank. Device-bias victims free their data at the W
       handshake.
     - ``top_large_perf_dirty_device`` measures 86.8% against 90% and
       ``top_large_perf_dirty_host`` 62.9% against 85% (listed as known
       issues). ``top_small_perf_dirty_device`` measures 100%.
   * - B4
     - 32 reads in flight per manager give 32 / (32 + 4) = 88.9% with a 4-cycle
       loop, below the 90% target.
     - Medium
     - 48 reads in flight per manager, with the loop stated in the
       specification.
     - ``mem_devmem_port`` measures 1.00 read beat per cycle at 32 cycles of
       latency. The whole block falls short (see B1).
   * - C1
     - A READ miss gets GRANT_S and a snoop overtakes the fill, is answered from
       the line's old state, and the fill then installs a stale S copy.
     - High
     - After any grant, GRANT_S included, a snoop waits in the MSHR until that
       grant's fill has completed.
     - ``top_large_snoop_after_grant_s`` and ``top_small_snoop_after_grant_s``
       pass. The message model finds the stale copy as counterexample M1
       (``make model``).
   * - C2
     - Two writebacks of one device memory line are outstanding at once and
       the subordinate completes them out of order, leaving the older data.
     - High
     - One write per line is outstanding at a time. A writeback waits for the
       B response of an earlier write to the same line.
     - ``top_large_two_writebacks``, ``top_small_two_writebacks`` and
       ``mem_evict_wb`` pass.
   * - C3
     - A miss reaches S2 with every way of its set pending or no free
       eviction entry, and can neither allocate nor wait in place.
     - High
     - The miss is cancelled with the younger entries of its queue and
       reissued in order later, while fills and snoops go on.
     - ``top_small_set_conflict`` (nine misses to one set),
       ``top_large_set_conflict`` and ``bank_one_set`` pass.
   * - C4
     - A snoop to a device-bias page needs a flip, but the only walker is in a
       host-to-device flip waiting for host grants, which wait for the snoop.
     - High
     - A snoop-started flip runs in its own walker context. It never waits for
       host grants and suspends a host-to-device flip in progress. In the
       redesign no snoop waits for a walk, and a snoop to a page flipping to
       device bias aborts that flip.
     - ``top_small_flip_snoop`` passes (see C7).
   * - C5
     - A range flush writes back a host memory line in M and keeps it. The
       host takes the WRITEBACK as a release, and the device later writes the
       line it still holds.
     - High
     - WRITEBACK carries keep = 1 for a range flush of a host memory line. The
       host updates memory and keeps its record, and the line stays E.
     - ``top_large_range_flush`` and ``top_small_range_flush`` pass. The
       message model finds the two writable copies as counterexample M2 (``make
       model``).
   * - C6
     - A STORE combined with other atomics on a poisoned word is dropped,
       because the group leaves a poisoned word unchanged.
     - High
     - A segment whose composed map is constant over the word writes the
       constant and clears the poison. Every reply of the group is POISON.
     - ``alu_unit`` checks the constant-over-poison rule in 364 cases.
       ``top_large_poison`` and ``top_small_poison`` send a group of ADD64 and
       STORE64 to a poisoned word and a partial WRITE to a poisoned word, and
       expect POISON for every reply. ``bank_groups`` and ``bank_large_groups``
       send SMAX 5 then SMIN 3 after an ADD64 to a poisoned word and expect
       POISON replies and the value 3 afterwards.
   * - C7
     - A snoop to a page whose host-to-device flip waits for RD_OWN grants is
       held with every bias check of a flipping page, so it is answered only
       after the flip (1,392 cycles on the large build, 3,437 on the small).
       Answering it as a host-bias snoop at any time instead would let it
       reach a line that the completion step has already moved to DD, answer
       RSP_I without data and leave the device holding the only copy in a
       host-bias page.
     - High
     - Snoops to the page are answered as host-bias snoops until the completion
       step, and each answer clears its line in the walker's owned bitmap. The
       step starts only with the bitmap full and no snoop to the page past its
       bias check, holds snoop bias checks while it moves the lines, and
       answers those made during the table write as device bias. A
       snoop-started flip no longer suspends the completion step. The
       redesign replaces the hold with an abort (row G2).
     - ``top_large_flip_snoop`` and ``top_small_flip_snoop`` pass within the
       bound. The tracker's assertions on held and forced checks are bound in
       ``mem_bias_tracker``, which passes. The message model, whose completion
       is one atomic step, passes (``make model``).
   * - C8
     - A port misses on line L of page P while a host-to-device flip of P
       acquires its lines. The miss waits for its bias lookup until the flip
       ends, and the flip's acquire of L waits for the miss's MSHR, so
       neither completes and the flip stays BUSY.
     - High
     - Misses to a page flipping to device bias are looked up as host bias
       until the completion step starts, so the miss goes to the host and the
       acquire waits for its grant. A miss still waiting at the completion
       step has its line counted as lost and acquired again after the step
       releases the lookup. In the redesign the commit waits until every
       line is owned with no MSHR, so no miss to the page is left waiting.
     - ``top_*_maint_traffic`` and ``top_*_chain_flip_mixed`` pass on both
       builds.
   * - C9
     - Row D1. The completion step of a host-to-device flip finds a line
       evicted or dropped by a range invalidate and sends RD_OWN for it while
       it holds the snoop checks of the page, among them the host's SNP_INV
       of that line.
     - High
     - The step never waits. A line not in E or M, or with an MSHR or an
       eviction entry, is reported lost, and the step is given up after its
       drain, which releases the held snoops and misses as host bias. Lines
       already moved stay in DC or DD, and a snoop to such a line is answered
       as for E or M. The redesign replaces the give-up with an abort (rows
       D1 and G2).
     - ``top_small_flip_reacquire_evict`` and
       ``top_small_flip_reacquire_range`` pass (the snoop of line 1 is
       answered in 15 cycles), and so do ``top_large_flip_reacquire_evict``
       and ``top_large_flip_reacquire_range``.
   * - D1
     - A host-to-device completion step holds snoop bias checks of page P. A
       miss to another page evicts a clean E line L of P, or a range
       invalidate drops it. The host sends SNP_INV L, which is held, and the
       step sends RD_OWN L. A host that answers one line at a time holds that
       grant until the snoop is answered, so neither completes.
     - High
     - Closed by the redesign. A line lost before the commit aborts the flip
       instead of being acquired again, no flip holds a snoop check, and
       nothing after the commit waits for the host.
     - ``top_*_flip_reacquire_range`` and ``top_*_flip_range_commit`` drop a
       line of the page by a range invalidate while the last grant is held and
       at 40-cycle steps around it. No test yet uses a host that answers one
       line at a time.
   * - D2
     - The host has snoops outstanding to 64 device-bias pages. There is one
       snoop flip context, so the last page's snoop waits for 63 page flushes,
       at least 32,256 cycles against the bound. A snoop to a page under an
       APB device-to-host flip waits for that whole flip the same way.
     - Medium
     - Closed by the redesign. A device-bias snoop is answered from its own
       line's state without a flush, pages started by snoops are recorded
       without loss, and no snoop waits for a walk.
     - ``top_*_flip_snoop_table_reads`` (64 snoops to 64 device-bias pages with
       a cold bias cache), and ``top_*_flip_snoop_walk`` and
       ``top_*_flip_snoop_during_to_host`` (snoops to a page under a command
       flip to host bias).
   * - D3
     - The bound's bias lookup term assumes 24 table reads ahead of a snoop's
       read, but the tracker's read queue has no stated limit. 63 snoops to
       63 table words that miss put 159 reads ahead, for 1,367 cycles on the
       large build.
     - Medium
     - Fixed. Snoop bias checks are pipelined, a snoop's table read goes ahead
       of every miss table read, and the specification states the number of
       reads ahead.
     - ``top_*_flip_snoop_table_reads``, which expects the most table reads
       ahead of a snoop's own read to equal the stated 64.
   * - D4
     - A host that keeps reading lines of a page flipping to device bias
       always has one SNP_SHARED to the page between its bias check and its
       answer, so the completion step never starts and BUSY never falls.
     - Medium
     - Fixed. A snoop to the page before the commit aborts the flip, which ends
       with DONE and ABORTED within the time of its own acquisitions, since
       nothing is acquired twice.
     - ``top_*_flip_snoop_starve`` and ``top_*_flip_abort_traffic`` (ABORTED
       within the stated time and every snoop within the bound). The message
       model checks that a flip never acquires a line twice and that every flip
       can end (``make model``).
   * - D5
     - The main bound table counts only the snoop pass for a device-bias
       page, while the held-snoop table counts the flush pass and the
       dispatch from host agent to tracker to bank. With those terms the bound
       is at least 1,307 (large) and 1,315 (small).
     - Low
     - Closed by the redesign. No flush pass or walker dispatch lies on a
       snoop's path, and the bound is restated as one table per build.
     - The host model times every snoop answer of the top-level tests against
       the bound of its build while it takes answers at once, and the flip
       tests (``top_*_flip_*``) time them again at the link ports.
   * - D6
     - The small build's held-snoop table uses 153 cycles for the completion
       row where its own rows sum to 157.
     - Low
     - Closed by the redesign. No flip holds a snoop, so the held-snoop table
       is gone.
     - None needed.
   * - D7
     - The specification says both that the completion step acquires again
       any line a snoop took and that it starts only when every line is
       owned, and says that either order of two table writes of one word
       leaves the page consistent, which is false when the host-to-device
       write lands last.
     - Low
     - Fixed. Nothing is acquired again, so the two start conditions are gone,
       and two table writes of one table word must land in the order they were
       made.
     - ``top_*_flip_table_order`` snoops a line of the page from 0 to 33
       cycles after GO, 3 cycles later in each of 12 rounds. A snoop checked
       after the commit starts a flip back to host bias, and the test checks
       the final table bit against the order of the two flips.
   * - E1
     - A host-to-device flip is given up for ever: misses to one set keep
       evicting a clean E line of the page, or a host CPU keeps snooping a
       line of it, so every completion step finds a line lost, and
       FLIP_STATUS.BUSY stays set with every later flip command refused.
     - High
     - Fixed. Victim choice skips the page while the flip runs, and a loss or a
       snoop before the commit aborts the flip, so every flip ends, with
       ABORTED when the page lost a line or was snooped.
     - ``top_*_flip_snoop_starve`` and ``top_*_flip_abort_traffic`` for the
       snooping host. ``top_*_flip_abort_traffic``,
       ``top_*_flip_reacquire_evict`` and ``top_*_flip_commit_misses`` miss in
       the page's sets during the flip and expect DONE without ABORTED.
   * - E2
     - The specification tests ownership as E or M in the acquisition and in
       the step, so after a give-up the lines already in DC or DD, or a line
       whose grant went to device memory, fail the test and a retry can never
       succeed as written.
     - High
     - Closed by the redesign. There is no give-up or retry, and no line of a
       host-bias page is ever in DC or DD, so a line is owned when it is in E
       or M until the commit.
     - The message model's bias property (``make model``).
   * - E3
     - A snoop held by a completion step waits while another page's snoop-
       started flip takes the walkers, and a chain of such pages makes the
       wait unbounded. The specification says this case is outside the bound.
     - High
     - Closed by the redesign. No snoop is held by a flip, and no walk lies on
       a snoop's path.
     - ``top_*_flip_commit_snoop`` snoops the page from 2 cycles before the
       last grant to 40 cycles after it, in steps of 2 cycles.
       ``top_*_flip_completion_bound`` snoops the page just after the last
       grant while snoop-started flips of other pages take the walkers.
   * - E4
     - A DC or DD line left in a host-bias page after a give-up is evicted,
       refilled from the eviction buffer or met by a range operation, and the
       specification does not say whether host-bias or device-bias rules
       apply. Mixed readings leave a writable device copy the host has
       released.
     - Medium
     - Closed by the redesign. Without a give-up, DC and DD lines exist only on
       device-bias pages.
     - The message model's bias property (``make model``).
   * - E5
     - The step has no stated commit point. A snoop checked during the table
       write is handled the device-bias way while a later eviction could
       still give the step up.
     - Medium
     - Fixed. The commit is one cycle in the tracker, taken once the last line
       is owned and the banks' loss-report delay has passed with no loss, and
       an abort in the same cycle wins.
     - ``top_*_flip_commit_snoop`` (a snoop from 2 cycles before the last grant
       to 40 cycles after it, in steps of 2 cycles) and
       ``top_*_flip_table_order``.
   * - E6
     - A snoop that arrives after the grant of a flip acquisition (ID kind 2)
       while its data is written to device memory has no stated wait or
       answer, and the bound text speaks of an MSHR where the flip uses its
       own slot.
     - Medium
     - Closed by the redesign. An acquired line is installed in the cache in E
       or M, and a snoop to it is a host-bias snoop that waits for the fill as
       for any grant and aborts the flip.
     - ``top_*_flip_commit_snoop`` sends SNP_INV at a swept delay after the
       grant of the flip's last acquisition, and in
       ``top_*_flip_snoop_in_mshr`` a snoop waits in an MSHR for a slow fill
       when the flip starts.
   * - E7
     - The number of snoop-started flip contexts is not given, and a second
       snoop to another device-bias page can wait for the first page's whole
       flush.
     - Medium
     - Closed by the redesign. Pages started by snoops are recorded without
       loss and walked one after another, and no snoop waits for a walk.
     - ``top_*_flip_snoop_table_reads`` (64 pages with a cold bias cache),
       ``top_*_flip_snoop_pages`` (16 pages), ``top_*_flip_snoop_one_bank`` (48
       pages) and ``top_*_flip_completion_bound`` (four pages beside a command
       flip).
   * - E8
     - DC and DD are not defined in the specification, nor which of E and M
       maps to which, nor where DD data goes on SNP_SHARED.
     - Medium
     - Fixed. The line states are defined, and a device-bias snoop of either
       kind is answered RSP_I with the DD data, which the host keeps or writes.
     - ``top_*_flip_snoop_pages`` and ``top_*_flip_snoop_one_bank`` send
       SNP_INV, and ``top_*_flip_snoop_chain_fill`` sends SNP_SHARED, to DD
       lines of device-bias pages. The message model finds the stale read
       without that data as counterexample M12 (``make model``).
   * - E9
     - The meeting-point row for a flip against traffic says misses wait for
       the end of the flip, while the flip text releases them at a give-up,
       and no row covers a held snoop or a DC or DD line in a host-bias page.
     - Low
     - Closed by the redesign. Misses to a page flipping to device bias are
       host-bias misses until the commit, and misses to a page flipping to host
       bias wait until its flip ends.
     - ``top_*_flip_miss_snoop_race`` sends a miss and a snoop to one line with
       the snoop up to 3 cycles ahead or up to 6 cycles behind.
       ``top_*_flip_chain_pending`` and ``top_*_flip_mixed_traffic`` send port
       traffic to pages flipping in both directions.
   * - E10
     - The small build's held-snoop row adds to 236 where its terms give 240,
       so the total is 1,283 rather than 1,279, and the give-up path (1,291)
       is not stated.
     - Low
     - Closed by the redesign. The held-snoop table and the give-up path are
       gone.
     - None needed.
   * - E11
     - No counter or status reports a give-up and no register cancels a flip,
       so a test cannot tell a looping flip from a slow host.
     - Low
     - Fixed. FLIP_STATUS.ABORTED reports an aborted flip, and CNT_FLIP_ABORT
       counts them.
     - ``top_*_flip_snoop_starve`` reads ABORTED and the counter.
   * - F1
     - The host agent checks the bias of device memory snoops one at a time,
       and the bound counts 8 cycles for each check ahead. After a reset the
       bias cache is empty, so 63 snoops to pages in different table lines
       put 63 table reads of up to 276 cycles ahead of the 64th snoop's
       check, about 18,149 cycles in all. A check waiting for a command
       flip's table read stalls the checks behind it the same way.
     - High
     - Fixed. Snoop bias checks are pipelined, so a check that misses in the
       bias cache starts its table read without holding the checks behind it,
       and snoop table reads go ahead of miss table reads.
     - ``top_*_flip_snoop_table_reads`` (64 snoops to 64 device-bias pages with
       a cold bias cache, behind one miss's table read).
   * - F2
     - A snoop's line is open to new misses until its bias check ends, up to
       782 cycles after its transfer. A miss to a host-bias line granted
       just before the check completes makes the snoop wait for the fill,
       the chain and the parked requests: 1,547 cycles (1,555 small), which
       the specification lists as not covered. A device-bias line missed
       the same way takes about 1,675 (1,683 small).
     - High
     - Fixed. A snoop's wait for its line's own fill, chain and parked requests
       is a term of the restated bound, which is made of the block's own
       latencies.
     - ``top_*_flip_snoop_chain_fill``, ``top_*_snoop_fill_chain`` and
       ``top_*_chain_snoop`` (a snoop with a fill and chain pending on its
       line), and ``top_*_flip_miss_snoop_race``. The host model times every
       answer against the bound.
   * - F3
     - A snoop to a device-bias line that a page walk dropped while its write
       to device memory is outstanding is answered RSP_I at once because the
       line is not held, so the host can read stale device memory. A DC
       line refilled from the eviction buffer with its write outstanding has
       the same hole.
     - High
     - Fixed. A snoop to a line with a device memory write in the eviction
       buffer, queued or issued, waits for that write's response. The message
       model finds the stale read as counterexample M14 (``make model``).
     - ``top_*_flip_snoop_victim_write`` (a snoop to a line whose device write
       waits for AW or is in flight) and ``top_*_flip_snoop_walk`` (a snoop to
       the last line of a page during its walk to host bias).
   * - F4
     - The flush of a dirty snooped line needs an eviction entry. A bank's
       12 entries can all hold host memory victims that wait for WB_ACK, so
       a host that holds ``host_req_ready`` low until its snoops are answered
       deadlocks the block, and the bound depends on the host.
     - High
     - Closed by the redesign. A snoop needs no eviction entry, since a
       device-bias snoop is answered from its line and nothing is flushed on
       its path.
     - ``top_*_flip_snoop_one_bank`` snoops dirty device-bias lines of 48 pages
       that all sit in one bank. No test yet fills that bank's eviction entries
       with host victims at the same time.
   * - F5
     - A page keeps waiting after its snoop is answered until its walk and
       table update end, so a host that reuses its 64 snoop IDs can have
       about 128 pages waiting against a stated capacity of 64. The 65th
       page's outcome is undefined and misses to waiting pages have no
       stated bound.
     - High
     - Fixed. Pages started by snoops are recorded without loss however many
       arrive, and their snoops do not wait for the walks.
     - ``top_*_flip_snoop_table_reads`` sends 64 snoops to 64 device-bias pages
       with a cold bias cache. No test yet reuses the snoop IDs while the
       recorded pages wait.
   * - F6
     - A check held by a completion step holds every later check. With a
       flip command under snoop traffic the last of 62 snoops behind it
       takes 1,437 cycles (1,505 small), and the held snoop itself, with 63
       checks ahead, up to 1,714 (1,786 small) or 1,723 on the give-up path.
     - High
     - Closed by the redesign. No flip holds a snoop check, and snoop checks
       are pipelined.
     - ``top_*_flip_commit_snoop`` and ``top_*_flip_completion_bound`` (snoops
       around the commit of a flip command, the second beside snoop-started
       flips).
   * - F7
     - A miss held by a completion step and a held snoop to the same page are
       released together. One rule says the miss uses device bias, the other
       that it waits for the snoop-started flip and uses host bias, and the
       two give different port outcomes.
     - Medium
     - Closed by the redesign. No flip holds misses and snoops together. A miss
       to a page flipping to device bias is a host-bias miss until the commit,
       and one to a page flipping to host bias waits for the end of that flip.
     - ``top_*_flip_miss_snoop_race`` (a miss and a snoop to one line of a cold
       device-bias page, with the snoop up to 3 cycles ahead or up to 6 cycles
       behind).
   * - F8
     - A snoop's bias check can wait behind a table update of the same table
       line (1,393 cycles, 1,397 small), and nothing orders a bias cache
       fill against that update, so a page can read as device bias again.
     - Medium
     - Fixed. Snoop checks no longer wait in line behind another check, and a
       bias cache fill of a table line must not land after an update of that
       line.
     - ``top_*_flip_snoop_pages`` and ``top_*_flip_snoop_one_bank`` snoop 16
       and 48 neighbouring device-bias pages back to back, with their table
       words cached. No test yet does this with a cold bias cache.
   * - F9
     - The outcome of a flush of a clean snooped line while an atomic group
       to it is still in the ALU is not stated. Evictions have a meeting-point
       rule, snoop and flip flushes do not.
     - Medium
     - Closed by the redesign. No snooped line is flushed. A device-bias snoop
       meets an atomic group as a snoop to an M line does.
     - ``top_*_snoop_fill_chain``, ``top_*_chain_snoop`` and
       ``top_*_flip_snoop_chain_fill``.
   * - F10
     - A page's wait ends only when every snoop to it has been answered, so a
       host that always keeps one snoop to the page outstanding keeps misses
       to it waiting and ``FLIP_STATUS.BUSY`` high for ever.
     - Medium
     - Closed by the redesign. A page's wait ends at its table write, which
       waits for its walk and device memory writes and for no snoop.
     - No test yet.
   * - F11
     - The headline bound still gives 1,299 and 1,307, which match none of
       the restated totals, the worst case named for the small build is not
       the worst, and the flush dispatch row is counted as 10 cycles in one
       table and 15 in the other.
     - Low
     - Closed by the redesign. The bound is restated as one table per build.
     - None needed.
   * - F12
     - The text says no line of a page is read from device memory after its
       snooped line is answered, which misses can contradict. The snoop
       against eviction row answers with data where the flush answers
       without. Three passages give different scopes for what the snooped
       line goes ahead of, and two give different points of the answer.
     - Low
     - Closed by the redesign. The snooped-line flush and the text about it are
       gone.
     - None needed.
   * - G1
     - An ADD to line X of device-bias page P misses, and its MSHR waits for
       the bias lookup. SNP_INV X marks P flipping to host bias and waits for
       X's MSHR, the MSHR waits for the flip to end, and the flip's walker
       waits for the MSHR.
     - High
     - A snoop to a line whose MSHR has sent nothing yet is answered at once
       from the cache state, and walkers pass over such an MSHR. The message
       model finds the walker's deadlock as counterexample M7 and the snoop's
       as M16 (``make model``).
     - ``top_*_flip_miss_snoop_race`` (an ADD and SNP_INV to one line of a cold
       device-bias page, with the snoop up to 3 cycles ahead or up to 6 cycles
       behind).
   * - G2
     - The last line of page P fills while SNP_INV X, checked as host bias
       before the flip to device bias started, waits in X's MSHR. The flip
       commits, the snoop then takes X, and a later device read of X returns
       stale device memory.
     - High
     - A snoop to the page that is between its check and its answer when the
       flip starts, or that is checked before the commit, aborts the flip, and
       the commit waits out the banks' loss-report delay. The message model
       finds the case as counterexamples M10, M11 and M17 (``make model``).
     - ``top_*_flip_snoop_in_mshr`` (a snoop waiting in an MSHR when the flip
       starts), ``top_*_flip_range_commit`` (a range invalidate at 40-cycle
       steps from 800 cycles before the last grant to 80 cycles after it) and
       ``top_*_flip_commit_snoop`` (a snoop from 2 cycles before the last grant
       to 40 cycles after it, in steps of 2 cycles).
   * - G3
     - Line X of page P is still tagged M after the commit and is chosen as a
       victim. It leaves by the host-bias path with WRITEBACK, the host reads
       device memory without a snoop, and the device later writes X as DD.
     - High
     - The page's lines stay out of victim choice and range walks until a
       bounded walk has converted their tags to DC and DD. The message model
       finds the WRITEBACK as counterexample M15 (``make model``).
     - ``top_*_flip_commit_misses`` (misses to the page's sets from the last
       grant to 40 cycles after it, in steps of 4 cycles).
   * - G4
     - Line X of a host-bias page is evicted in M, and its WRITEBACK waits on
       the writeback channel while a new miss to X sends RD_OWN on the request
       channel and is granted. The late WRITEBACK then makes the host drop the
       device's ownership.
     - High
     - A miss or a flip acquisition to a line whose WRITEBACK is queued or not
       yet acknowledged waits for its WB_ACK. The message model finds a stale
       grant in the same race as counterexample M13 (``make model``).
     - ``top_*_writeback_held`` (evict and then miss a host-bias line and a
       host memory line with the WRITEBACK held).
   * - G5
     - DD line Y is chosen as a victim while AW is held not ready. SNP_INV Y is
       answered with data, the host writes Y to device memory, and the queued
       device write lands after it.
     - Medium
     - A snoop waits for the response of any device memory write of its line in
       the eviction buffer, queued or issued. The message model finds the
       same race on a walker's write as counterexample M14 (``make model``).
     - ``top_*_flip_snoop_victim_write`` (a snoop to a DD victim whose write
       waits for AW, and to one whose write is in flight).

The restated rules for bias flips, device-bias snoops and the snoop bound were
read against the requirements by a reviewer who had no part in them, and the
cases found are rows H1 to H6. Every row and total of both snoop bound tables
was recomputed from the stated latencies and adds up to 1,506 and 1,514 cycles
as stated.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H1
     - An ADD to line X of device-bias page P misses, its bias lookup answers
       device bias, and its read waits behind other reads of its manager when
       SNP_INV X is checked. The case falls between the two rules of the
       snoop section, the meeting-point table makes the snoop wait for the
       fill, and the note under the snoop bound allows only fills whose read
       was presented before the page was marked. If the snoop is answered at
       once and the queued read goes ahead, the device holds X in DD after
       telling the host RSP_I, and a host write of X is later lost.
     - High
     - An MSHR of a device-bias line whose bias lookup has answered counts as
       started, so a snoop checked after that waits for its fill, which the
       fill row of the bound already covers. Only an MSHR whose lookup answers
       after the mark waits for the flip. The snoop section, the meeting-point
       table and the note under the bound state the same rule. Fixed.
     - ``top_*_flip_snoop_chain_fill`` snoops a line of a device-bias page
       after the bias lookup of its ADDs has answered, and
       ``top_*_flip_miss_snoop_race`` snoops around the lookup with a cold bias
       cache. ``top_*_flip_queued_fill_snoop`` sends 64 reads to the other
       banks of the ADD's manager and holds the manager's read channel from
       before the ADD until 40 cycles after its acceptance, and transfers
       SNP_INV in each of 20 cycles around the ADD's bias lookup. It checks
       that the manager has its 48 reads in flight throughout the hold and
       that the ADD's device read is presented only after it, and expects
       either RSP_I with the ADD's data and no host request, or RSP_I without
       data, unchanged device memory and one RD_OWN.
   * - H2
     - Line Y of page P is held in M during a flip to device bias, and a
       range invalidate takes Y two cycles before the commit. Its loss report
       reaches the tracker two cycles after the commit, so the flip
       completes. Y's WRITEBACK tells the host that the device no longer
       holds Y, and a host read of Y and a device-bias miss to Y then leave
       two writable copies. Only victim choice is held off before the commit,
       so the 4-cycle report delay cannot make a loss in the last 4 cycles
       abort as the text requires.
     - High
     - Range operations skip the page's lines from the cycle the tracker has
       seen every line held, as victim choice does. The commit is taken 4
       cycles after that hold reaches the banks with no loss reported. An
       uncorrectable tag error reported after the commit counts as a loss
       after it, which drops the line as for any tag error and does not abort.
       Fixed.
     - ``top_*_flip_range_commit`` starts the range invalidate at 40-cycle
       steps from 800 cycles before the last grant to 80 cycles after it.
       ``top_*_flip_range_grant_steps`` holds line 4 of a page in M, with the
       page chosen so that the line lies in the same set every round (set 1
       on the small build and set 0 on the large), because a range walk
       reaches a line only when it passes the line's set. It writes the range
       invalidate for that line in each cycle from 24 to 71 after the last
       grant. Every round must abort with the line's WRITEBACK and the line
       no longer held, or complete with the line kept and no WRITEBACK. The
       test requires an abort at 24 cycles, completion at 71 and exactly one
       change of outcome in the window. The outcome changes between 41 and
       42 cycles on the small build and between 44 and 45 on the large, and
       the test passes on both.
   * - H3
     - The host keeps 64 snoops outstanding to absent lines of device-bias
       pages whose table words are cached, each snoop to a new page. The
       checks record about one page per cycle, while walks are serialized on
       the table update and each needs a table read and write in series, at
       least 64 cycles with the 100 ns memory model. The record is said to
       take every page however many snoops arrive, but it has no stated size
       and no outcome when full. A full record either holds a snoop past its
       bound or loses a page whose lines the device later reads as device
       bias after the host has taken them.
     - High
     - The specification gives the record a depth (for example 64 pages) and
       holds ``host_snp_ready`` low while it is full. The bound counts from the
       transfer and the walks need nothing from the host, so the wait always
       ends. The specification gives 64 pages. Fixed. An acquisition of a
       command flip can wait for a grant, so every bank walker keeps it in a
       slot of its own, apart from the line operations of the walks, and
       reports its completion apart.
     - ``top_*_flip_snoop_record_full`` keeps 64 snoops outstanding to absent
       lines of 128 device-bias pages with cached table words and checks that
       no snoop is taken while 64 pages are recorded, that
       ``host_snp_ready`` is low only then, and that every snoop meets the
       bound. ``top_*_flip_pending_pages_full`` mixes snoops to 80 new
       device-bias pages with snoops to host-bias and host memory lines and
       checks that ``host_snp_ready`` is low only while every place may be
       held. It then holds the grant of a command flip's acquisition until
       the host's next snoop is taken, behind 64 snoops to new pages, and
       checks that the snoop is taken within 64 walk times and that the
       command flip then completes. Both builds pass, with the snoop taken 160
       cycles (small) and 151 cycles (large) after the first of the 64.
       ``mem_bias_tracker`` checks that a snoop-started flip ends while the
       grants of a command flip's acquisitions are held.
   * - H4
     - Pages Q1 to Q63 and then P are device bias, the host snoops one line of
       each in that order, and software then writes ``FLIP_CMD`` with
       ``TO_DEVICE`` for P. The command waits for the recorded flip of P,
       which is walked after the 63 others. At least 64 cycles per walk go to
       the table update alone, so at least 63 walks (4,032 cycles) remain
       after the ``GO`` write. The command's 64 acquisitions and its own table
       update then take at least 128 more, which breaks the stated bound of
       4,096 cycles plus three host answers even with a host that answers at
       once.
     - Medium
     - The bound of a command flip is counted from the end of any recorded
       flip of the same page, and the specification states how long a
       recorded flip can wait, which follows from the record depth of row H3
       and the time of one walk. The specification states a walk time of
       1,467 cycles (large) and 1,471 (small), so a recorded flip ends within
       64 walk times of its snoop. Fixed, with a command flip that waits
       only for flips of its page recorded before its ``GO`` write.
     - ``top_*_flip_command_behind_record`` snoops 63 device-bias pages and
       then P, writes ``FLIP_CMD`` with ``TO_DEVICE`` for P, and checks that
       P's recorded flip ends within 64 walk times and the command within the
       stated time from that end.
   * - H5
     - Streaming misses keep manager 0 busy, so the tracker gets one read in
       five, and the host keeps 64 snoops outstanding to host-bias device
       lines whose table words are not cached, sending a new one as each is
       answered. A READ to a page whose table word is not cached then waits
       for a table read that is never presented, because snoop table reads
       always go first and one is always waiting.
     - Medium
     - A miss's table read that has been passed by 64 snoop table reads is
       presented next. The table-read row of the bound then counts 65 reads
       ahead (63 of snoops and two of misses), and the 66 reads still fit in
       the 67 tracker slots of 7 rounds. The rows still add up to 1,506
       cycles (large) and 1,514 (small). Fixed.
     - ``top_*_flip_table_read_passed`` streams misses on manager 0 outside
       the READ's bank while the host keeps 64 snoops outstanding to
       host-bias lines with uncached table words. It holds the manager's read
       channel until the snoops' table reads have queued and sends a READ to a
       page whose table word is not cached just before the release. It checks
       that 64 snoop table reads are presented between the READ's acceptance
       and its own table read, no more than 64 of them after its lookup, and
       that its table read returns within 544 cycles. Exactly 64 pass it on
       both builds, and its table read returns 337 cycles (small) and 406
       cycles (large) after the READ is accepted. ``top_*_flip_miss_table_read`` runs similar streams
       without the hold, and fewer snoop reads pass (22 on the small
       build).
   * - H6
     - Line X of page P is still tagged M after the commit of a flip to device
       bias, before the walk converts it, and SNP_SHARED X is checked. The
       page is device bias, but the device-bias rows of the snoop table cover
       only DC, DD and an absent line, while the M row gives RSP_S with data
       and keeps the line in S. A verifier cannot tell which response is
       expected.
     - Low
     - From the commit a line of the page in E is answered as DC and a line in
       M as DD, so SNP_SHARED gets RSP_I with data and the line is dropped.
       Fixed.
     - ``top_*_flip_commit_snoop`` sends SNP_INV to the last acquired line
       after its grant, and ``top_*_flip_completion_bound`` sends SNP_SHARED to
       a clean line shortly after the last grant, both at 2-cycle steps.
       ``top_*_flip_commit_shared`` transfers SNP_SHARED to the last acquired
       line, in M and then in E, in every cycle from its grant until four
       offsets in a row complete the flip, so one snoop is checked in the
       cycle of the commit, one before and one after. It expects RSP_S and an
       abort up to the commit, and RSP_I, with data from M, and completion
       after it, changing once.

The reply storage sized to the traffic, the MSHR that closes to new parks
after its first fill pass with its reply store, and the bias tracker's turn
for a walk's table write were read against the requirements by a reviewer who
had no part in them and was given only the changed text of the architecture
and of the interface specification. The three changes were made side by side,
and the cases found are rows I1 to I11.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - I1
     - The reply change answered a read whose port had no room at its fill
       pass later from the MSHR's fill buffer, while the MSHR change frees an
       MSHR without waiting for such reads. A new miss then reuses the MSHR
       index and its device read overwrites the buffer, and the late read
       returns another line's data.
     - High
     - No reply is read from a fill buffer. The reply store keeps the whole
       line from S7, and its drain reads only the store, so a freed MSHR's
       buffers can be reused at once. Fixed.
     - ``bank_held_replay`` and ``top_*_port_hold_snoop`` hold a port whose
       replies go to the store while the line's MSHR frees and other lines
       miss, and compare every reply with the reference model.
   * - I2
     - The reply change made a fill pass without data and a replay of one
       request wait for a line slot. A port that holds its responses with its
       six line slots full then holds that fill pass, and a snoop waiting in
       the MSHR for it, for as long as it holds.
     - High
     - A port without a word entry, a line slot or its share has no room. A
       fill pass or a replay answers only the ports with room and never waits,
       and the other replies go to the reply store. Fixed.
     - ``top_*_port_hold_snoop`` answers the snoop in 34 cycles (small) with
       port 0 held for 20,000 cycles, and ``bank_held_replay``.
   * - I3
     - The MSHR records up to six reads per port. If the reply store kept one
       tag per port, a port with no room at the fill pass would lose all but
       one of its replies.
     - High
     - Not a fault. A store slot keeps each port's first tag, the read tag RAM
       keeps the later ones, and every read shares the fill pass's status.
     - ``bank_two_reads``, ``bank_three_reads``, ``bank_six_reads`` and
       ``top_*_two_reads_chain`` send two to six reads of one port ahead of a
       chain, and ``bank_held_replay`` holds the port.
   * - I4
     - A stored reply or a chain reply enters its lane only in a cycle without
       an S7 reply to its port and with room beyond the S0 reservations. A
       port answered every cycle, as on a hot word, keeps another MSHR's
       reply out of the lane for the whole stream.
     - Medium
     - Once a stored or chain reply has waited 16 cycles, its port takes no
       S0 reservation until that reply is in the lane, and a waiting line
       reply also stops new line slot claims in the bank. The count pauses
       while the port refuses a response, so a held port never stops the
       bank's other line READs. Fixed.
     - ``bank_drain_priority`` requires the stored reply within 64 cycles
       under a hot word on its port. The design takes 15 to 42 cycles, and a
       copy without the priority takes 74 to 172. No top-level test drives it
       (known issue ``reply_drain_priority``).
   * - I5
     - The MSHR lifetime table (2,302 cycles large, 1,742 small) allows 12 or
       16 cycles for the fill pass and chain replies, but 32 atomics of one
       port chained on one word drain at one reply per cycle after S7. A
       host-memory victim's WRITEBACK waits for its turn at the host agent, and
       a snoop that takes the line adds a request, while the table has one
       re-arm and no WRITEBACK row.
     - Medium
     - Fixed in the table, which stays derived and not proved (known issue
       ``mshr_hot_line_lifetime``). Chain replies no longer hold the MSHR,
       so the fill pass row is S0 to S7. A row for the WRITEBACK of the line
       (192, small 48) is added, and each snoop that takes the line adds a
       request, a device memory read, a fill pass issue and a fill pass (817,
       small 533). With the bias lookup row following the snoop bound's
       restated table-read row (row I10), the bound is 3,554 cycles large and
       2,842 small, plus the host's answers and the snoop figure for each
       such snoop.
     - None reaches the longest case. In ``bank_chain_hold`` the other
       ports' requests to a held port's chained line end within 112 cycles
       of a snoop sent 40 cycles after the grant, and ``bank_acquire_stream`` measures
       an acquisition behind a streamed line at 158 cycles.
   * - I6
     - After a GRANT_S fill pass a replayed atomic finds the line in S and the
       MSHR sends UPGRADE. A later replayed atomic that finds the combining
       buffer or the word maps full at S1 parks again in its own entry, so the
       replay list can grow after the first fill pass and the lifetime table's
       single pass over 32 entries does not hold.
     - Medium
     - Not a fault. Only queue entries are chain candidates at S1, and a
       replay at S2 is either answered or re-arms its MSHR with its entry kept
       at the head of the list, so a replay never parks again. A queue entry
       that meets an MSHR past its first fill pass joins its reopened chain,
       is recorded, or is cancelled. The MSHR checker asserts that nothing
       parks behind an MSHR marked closed.
     - ``bank_replay_repark`` sends a read, a CAS and atomics to cold lines
       under shared grants, so replays re-arm for the UPGRADE and shared fill
       passes reopen chains, while every port streams atomics and reads to
       the line. The bench fails any park behind an MSHR whose fill pass it
       has seen at S2. A copy whose fill pass does not close the MSHR fails
       it with 20 such parks.
   * - I7
     - A flip to device bias acquires a line with an MSHR only after that
       MSHR frees, and a bank walker acquires one line at a time. With reads
       allocating a new MSHR just ahead of each acquisition, two lines of one
       bank can take 2 x 2,851 cycles, over the stated 4,096 cycles plus three
       host answers. A port that holds a chained reply keeps the MSHR, and so
       the flip, from ending.
     - Medium
     - Partly fixed. A held chained reply no longer keeps the MSHR (row I8).
       Until an acquisition holds its own MSHR, a request to its line that
       would allocate one is cancelled and issued again once the acquisition
       has it, so one line waits for at most the MSHR it found and its own,
       4,627 cycles large and 3,631 small from the MSHR lifetime table, plus
       host answers. A bank now acquires a page's lines together, one slot
       per line, and an acquisition that finds an MSHR with its fill pass
       ahead marks it instead of waiting for it to free, so a page waits for
       at most one MSHR lifetime plus host answers. Rows J2 to J4 give what
       the marked acquisition leaves open (known issue
       ``flip_acquire_behind_mshr``).
     - ``bank_acquire_race`` acquires lines that a stream of atomics, reads
       and snoops keeps missing, with traffic on other lines, then cold lines
       whose first atomics are in the queue at each pipeline offset, and fails
       when a request allocates an MSHR for the line while its acquisition
       waits. The source before the change failed it 4 times in 48
       acquisitions, and the design cancels 15 such requests. The lookup
       checker asserts the rule, and a copy without the cancel fails it.
       ``top_*_flip_hot_line`` streams reads and atomics at one line through
       a flip. ``top_small_flip_slow_host_lines`` passed with the slots
       (723 and 924 cycles from GO against 5,299 and 5,899), where it had
       ended after 7,485 and 10,686. ``bank_acquire_race`` fails when no
       acquisition marks an MSHR.
   * - I8
     - The specification promises that requests waiting on the same line as a
       held port's request keep making progress. A held chained reply keeps
       the MSHR of line L live, and a READ of another port to L arriving after
       the first fill pass is cancelled until an MSHR frees.
     - Medium
     - Fixed. After the fill pass a combining-buffer entry holds its reply's
       prefix and filled word, so it stays in the buffer as the reply's store
       and the MSHR frees once no entry of its chain waits for the fill.
       Chain replies drain with the 16-cycle priority of the reply storage.
     - ``bank_chain_hold`` holds port 0 with 16 chained replies on one word,
       7 of them past its lane, and requires the other ports' requests to the
       line, a snoop and an acquisition of the line to end while it holds. The
       design ends them in 48 to 112 cycles (snoop 8 to 23, acquisition 47 to
       111). The source before the change still had the other ports waiting
       after 15,000 cycles, and no acquisition ended within 4,276.
   * - I9
     - Each copy's compare of its oldest miss with the recently installed
       words is registered, and the fill is taken a cycle later. If an install
       or a drop rewrote the hit slot in between, the miss would be answered
       with another page's word.
     - High
     - Not a fault. Installs and drops happen only in the table unit's finish
       state, which is followed by its answer state before it can take a fill
       again, and a fill is taken only with its copy's oldest miss unchanged
       for a cycle, so the registered compare is never older than the slots.
     - ``mem_bias_tracker`` and its seed run, and the ``top_*_flip`` tests.
   * - I10
     - A snoop whose bias check misses the bias cache may find a walk's
       table read-modify-write (a read and a 128-cycle write) taking the table
       unit ahead of its read, and with two contexts waiting, two of them. The
       snoop bound's table-read row counts reads only.
     - Medium
     - Fixed in the specification. In ``ntw_bias_tracker`` a table write
       starts only with no snoop read in flight, no snoop read is loaded while
       it runs, the other context's write can start as it ends, and a waiting
       write stops the loads after 48. With 63 reads ahead, a snoop read can
       therefore meet two writes before the first load and two after the
       48th, 267 cycles each. The row is 1,612 cycles, and the snoop bound
       2,574 cycles large and 2,582 small (known issue
       ``snoop_bound_table_write`` for what is left).
     - None reaches four writes ahead of one read.
       ``top_small_flip_snoop_table_writes`` keeps snoop table reads in flight
       while a walk reaches its table write (349 reads), and its slowest snoop
       takes 332 cycles.
   * - I11
     - The specification allows at most 51 snoop table reads between a walk's
       last line operation and its table write, and the walk table's
       table-read row counts 65 reads ahead of the walk's read.
     - Low
     - Both hold. The 51 counts reads presented after the walk asks for the
       table, and the 65 of the row also counts the 16 already in flight and
       the table unit's own read. The row's basis says so.
     - ``mem_bias_tracker`` checks the 51 for every snoop-started walk.

Recording six reads per port in an MSHR, acquiring a page's lines of one bank
together, and acquiring a line through its live MSHR by a mark were read
against the requirements by a reviewer who had no part in them and was given
only the changed text of the architecture. The cases found are rows J1 to J6.
All six are fixed, J2 by the derived flip time of the specification. The
reviewer also recomputed the acquisition slot
counts (4 large, 16 small, the page's lines per bank, within 24 MSHRs), the
MSHR lifetime table, the snoop bound, the six-line share of a port against six
recorded reads, and reset in mid-operation, and found them to hold.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - J1
     - Port 0 reads line L and misses into MSHR m, which sends RD_SHARED. A
       flip's acquisition marks m, and port 0's reads R2 and R3 are recorded.
       GRANT_S arrives, the fill pass answers the first read, stores R2 and R3
       in m's reply store slot and asks for the UPGRADE, and m stays live. A
       new read R4 meets m. The text does not say whether R4 is recorded. If
       it is, m's row is written while its slot is full, and with port 0
       holding its responses the UPGRADE's fill pass finds the slot taken, so
       a reply can be lost.
     - High
     - Fixed. An MSHR records reads only before its first fill pass
       (``closed``). A read that meets a marked MSHR waiting after its shared
       fill for the UPGRADE, with nothing parked or chained, hits the S copy
       (``mshr_mark_shared``). The source before the change did not record
       such a read either. It cancelled the read until the MSHR freed after
       the UPGRADE's grant, so no reply was lost, but the read waited for the
       host.
     - ``bank_mark_read_after_fill`` holds port 0 while an acquisition marks
       the MSHR of its read miss and two more reads merge, keeps the UPGRADE
       back after GRANT_S, sends a fourth read and requires all four replies,
       once each, within 64 cycles of the port opening. The design returns
       them within 6 cycles. The source before the change cancelled the
       fourth read, which was still open 64 cycles after the port opened in
       each of the four rounds. The checker of ``ntw_mshr_replay`` still
       asserts that a later read tag is written only while the MSHR's slot
       is empty.
   * - J2
     - On the large build an acquisition can find an MSHR at its allocation
       and wait up to the MSHR lifetime bound of 3,554 cycles, which with its
       three host answers and the command's table read and write (544 and
       128 cycles by the walk table) already exceeds 4,096 cycles plus three
       host answers, before any line operation. The small build fits (2,842
       plus 743). The new sentence that a page needs one host answer
       contradicts the three answers of the MSHR.
     - Medium
     - Made in the specification. The interface specification (Bias flips and
       the host) derives the flip time per build from its steps: the
       command's table read with a snoop-context table write ahead of it, one
       MSHR lifetime for the line's MSHR or for room, the line's own request,
       the acquisition passes, the freeze and commit, the conversion walk and
       the table write. It is 6,996 cycles large and 6,012 small plus four
       host answers (three in the MSHR lifetime and the line's own request),
       past 4,096 plus three on both builds, so the larger figures are stated.
       With J4 the wait for room does not depend on held ports. The overlap
       of a page's host answers is stated in place of one answer per page
       (``flip_acquire_behind_mshr``).
     - None reaches it. The figure is derived, not measured.
       ``top_*_flip_busy_lines`` end within 549 cycles.
   * - J3
     - A marked MSHR m has sent RD_SHARED or nothing, and a snoop to another
       line of the page aborts the flip. GRANT_S then arrives and the mark
       still asks for the UPGRADE (or RD_OWN), against the rule that an
       aborted flip sends no further acquisition. Whether DONE waits for open
       slots is not stated; if it waits, each snoop that takes the line adds
       817 cycles and a host answer, and if it does not, a late report can
       reach the next flip's count.
     - Medium
     - Fixed. While the command context drains an abort, the tracker holds
       ``bias_bank_flip_abort``. Each bank then reports its open acquisitions
       unowned at once and its MSHRs take their marks back. A RD_OWN or
       UPGRADE that only the mark asked for and that is not yet on the host
       channel is dropped, so the MSHR sends RD_SHARED or ends in S. The
       drain waits only for these reports, and no report of the aborted flip
       reaches the next one. The interface specification states what the
       host sees.
     - ``bank_mark_abort`` marks the MSHR of a read miss whose RD_SHARED the
       host keeps back, aborts the flip after a snoop to another line of the
       page, then grants the read in S. It requires both acquisitions to
       report within 64 cycles of the abort, no UPGRADE or RD_OWN of the
       line after it, and a second flip of the page to end with exactly two
       owned reports. In two of its four rounds the read is granted in S
       before the abort and the mark's UPGRADE waits behind another miss
       held on the request channel, and the abort must drop it. The design
       reports within 3 cycles. On the source before the change, with every
       round granting the read after the abort, one acquisition of two
       reported within 64 cycles and the mark's UPGRADE was sent after the
       abort in each round. ``mem_bias_tracker`` aborts a flip whose grants its
       bank model holds and requires it to end within 64 cycles with no
       acquisition open. No test aborts a flip while a mark's RD_OWN is
       still to be sent.
   * - J4
     - Port 1 holds ``port_rsp_ready`` low and sends 24 read misses to bank 0,
       whose fill passes store its replies, so no MSHR index frees. A flip's
       acquisitions in bank 0 that need their own MSHR then wait for room
       without a bound.
     - Medium
     - Fixed. A READ miss takes an MSHR whose store slot is empty, and a read
       is recorded only in such an MSHR. Every other allocation, an
       acquisition included, takes any idle MSHR, one with a busy slot first,
       because it records no read. The reads of one port may hold at most 12
       MSHRs (recorded or stored), reserved at S0 as a lane slot is, so a
       held port's further READ waits at the head of its bank queue. A single
       held port cannot in fact take all 24 indices, because the hits that
       fill its lane each need an MSHR at S0, but it took 23.
     - ``bank_held_mshr_room`` holds port 1 with 28 read misses and a full
       lane, queues port 0's four misses ahead of port 1's later reads, and
       requires four acquisitions to have their requests at the host within
       400 cycles. The source before the change left 23 MSHR slots with stored
       replies and 1 of 4 acquisitions at the host, in both rounds. The design
       leaves 6 and has all 4 there after 4 cycles, port 0's misses end in 129
       to 131 cycles, and every reply is right once port 1 opens.
   * - J5
     - The interface specification still says a read miss sends RD_SHARED and
       that a line is acquired through its MSHR after the MSHR's own grant. A
       marked MSHR now sends RD_OWN, and a marked MSHR parked behind a range
       flush of a line held in E would, read literally, ask for RD_OWN of a
       line the device owns.
     - Medium
     - Fixed. The interface specification gives RD_OWN in place of
       RD_SHARED for a marked MSHR that has sent nothing and holds no merged
       read, and UPGRADE at a shared fill. An MSHR that keeps a range-flushed
       line in E until the WB_ACK sends nothing for the flip, and the line is
       acquired in E once it frees. The mark sets ownership only on an MSHR
       that is not such a hold, and a hold goes to ``MS_ACTIVE`` at the
       release without a request, so the RTL needed no change.
     - None reaches a marked hold. Read from ``ntw_mshr``.
   * - J6
     - The MSHR lifetime text gives a replay or a chain's shared fill as the
       causes of an UPGRADE and leaves out the mark. The lifetime count still
       holds.
     - Low
     - Fixed. The MSHR lifetime text names the shared fill of a marked MSHR
       among the causes of an UPGRADE.
     - Not applicable.

The fixes of rows J1 to J6, the READ share of a port and the derived flip time
were read against the requirements by a reviewer who had no part in them and
was given only the changed text of the architecture and the interface
specification. The cases found are rows K1 to K9. K1, K3 and K4 are fixed, K6
does not occur in the RTL, and every other row is listed in
``dv/known_issues.txt`` under the name given in its row. The
reviewer recomputed the rows of the flip time table (6,996 and 6,012 cycles)
and found their sums and their bases, other than the MSHR lifetime row of K5,
to hold.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - K1
     - Port 0 holds its responses, and its READ miss leaves its line in the
       store slot of MSHR 3, which frees. A WRITE miss of port 1 takes MSHR 3,
       because any allocation but a READ took an index with a full slot first.
       At its fill pass port 1 has no lane room, so its reply needs slot 3,
       which is full.
     - High
     - Fixed. Only a flip's acquisition, which leaves no reply, takes an index
       whose slot still holds replies. Every other allocation takes an empty
       slot and waits at issue for one (``mshr_room`` for every queue
       request).
     - The checker of ``ntw_mshr_replay`` asserts that a reply is stored
       only in an empty slot. No test places the case.
   * - K2
     - Ports 0 and 1 both hold their responses and each fills its share of
       12 READ MSHRs in bank 0. Port 2's misses to bank 0 find no MSHR with an
       empty slot and wait at the queue head as long as both hold.
     - Medium
     - Not made (``read_share_held_ports``).
     - None.
   * - K3
     - A range-flushed line L waits for its WB_ACK in a hold MSHR, and a flip
       of its page marks that MSHR. After the WB_ACK the line is gone, so the
       flip either aborts on a loss or counts L as held after the host took it
       back.
     - High
     - Fixed. A hold MSHR is never marked (``mshr_acquire_open`` is low for
       it). The acquisition waits for it to free, as for an MSHR past its fill
       pass, and then finds the line in E or M or sends its own UPGRADE or
       RD_OWN, as for a line with a WRITEBACK in flight. The checker of
       ``ntw_mshr`` asserts that no hold is marked. A flip acquires only
       device memory lines, whose range flush keeps the line until the B
       response of its write with no WB_ACK, and a snoop of such a line waits
       for that response and so aborts the flip. The case is therefore
       reached only in the bank bench, with a host memory line.
     - ``bank_mark_flush_hold`` flushes a line in M, keeps its WB_ACK back,
       parks a read of it in a hold and snoops it (no snoop, SNP_SHARED or
       SNP_INV) before an acquisition of it, or during one that is then
       aborted. It requires no request of the line before the WB_ACK, the
       line owned when no snoop came during the flip, and no UPGRADE or RD_OWN
       after an abort. The source before the change reported the line lost in
       both rounds with SNP_SHARED before the flip, and the checker's
       assertion failed in the first round. No top-level test places the
       case, for the reason given.
   * - K4
     - The marked hold MSHR of K3 sees a snoop take L during the flip. The
       text says it requests the line as a miss does, while the snoop aborts
       the flip and an aborted flip sends nothing.
     - Medium
     - Fixed with K3. No hold is marked, and the interface specification no
       longer says that a marked hold requests the line after a snoop. A
       snoop to the page during the flip aborts it as any snoop does, and the
       hold replays its requests as it would without a flip.
     - ``bank_mark_flush_hold`` snoops the line during the acquisition in
       its last two rounds, aborts the flip, and requires the acquisition to
       report unowned within 64 cycles and no UPGRADE or RD_OWN of the line
       after the abort. Those rounds also passed on the source before K3's
       change.
   * - K5
     - Every MSHR of bank 0 holds a chain on a line outside page P, and a line
       of P without an MSHR waits for any of them. The host snoops each of
       those lines after its chain, which does not abort the flip, and each
       MSHR requests again (817 cycles and one host answer more), so the wait
       row of the flip time is exceeded.
     - Medium
     - Not made. Add the lifetime's snoop term and the number of such snoops
       the bound allows (``flip_acquire_behind_mshr``).
     - None.
   * - K6
     - A marked MSHR waits for its UPGRADE after a shared fill with nothing
       parked. Port 0's WRITE W to the line is past S0 but not yet parked when
       its READ R reads the MSHR's flag, so R hits the S copy and returns the
       value from before W.
     - Medium
     - Not a fault of the RTL. W meets the MSHR at S2 after its first fill
       pass (``closed``), so it is cancelled, and the cancel takes every
       younger queue entry in S0 and S1, R included. Both are issued again in
       order, and R parks or waits behind W. An atomic in place of W joins the
       chain, which clears ``mshr_mark_shared`` from the next cycle. The
       architecture and the interface specification now state this. The
       checker of ``ntw_bank_lookup`` asserts that no READ takes the S copy
       within two cycles of a request to the line that parked, chained or was
       cancelled at S2.
     - ``bank_mark_shared_order`` sends W (WRITE or ADD) and R from port 0
       back to back or one cycle apart to the line of a marked MSHR that
       waits for its UPGRADE, in eight rounds, and R returns the line with W
       applied in each, on the source before and after K3's change. On a copy
       of ``ntw_bank_lookup`` whose cancel does not take the entry in S1, R
       takes the S copy in the first round and the assertion fails. With
       assertions off, the test fails on R answered twice and then stalls.
   * - K7
     - Every MSHR that sends RD_SHARED has recorded its allocating read, so
       "holds no merged read" must mean a read besides that one.
     - Low
     - Not made (``mark_text_cases``).
     - Not applicable.
   * - K8
     - An acquisition pass is at S1 when the abort arrives and allocates at
       S2. The text does not say whether that allocation still sends RD_OWN.
     - Low
     - Not made (``mark_text_cases``).
     - None.
   * - K9
     - An acquisition takes an index whose slot holds replies, and a READ of
       another port meets its MSHR. The text does not say whether the read
       parks or is cancelled.
     - Low
     - Not made (``mark_text_cases``).
     - Not applicable.

The mends of this round changed the architecture and the interface
specification in eight places: the reset copies, the re-arm of a device memory
MSHR at its bias lookup, the host agent's hold of a request behind an open
snoop, the withdrawal of a WRITEBACK whose data a snoop took, the acquisition's
wait for a hold MSHR, the registered write buffer hold and the bank's hit
issue rates, and the counter, poison and error log text. The changed text was
read against the requirements by a reviewer who had no part in it and was given
only that text. The cases found are rows L1 to L9. The reviewer found nothing
to show in the reset copies, the re-arm and its walk, the wait for a hold MSHR
or the order of a write against a marked MSHR, and recomputed the re-arm's
2,433 and 2,149 cycles and the hit issue rates of 0.96 and 0.5 per cycle.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - A range flush's WRITEBACK of a line in M waits unpresented while
       ``host_wb_ready`` is low. A SNP_INV takes the line's data and the
       WRITEBACK is dropped, so no WB_ACK comes, and the operation waits for a
       WB_ACK of every writeback it started.
     - High
     - Fixed in the text. A WRITEBACK dropped because a snoop took the data
       counts as finished. The entry is released at the take, as for an
       entry still queued.
     - None (``range_wb_dropped``).
   * - L2
     - A snoop takes an entry at S2 while its WRITEBACK sits in the bank's
       output register, and the host agent takes the WRITEBACK the next
       cycle. The entry is freed without its WB_ACK.
     - Medium
     - Does not occur. The bank's writeback valid is low from the cycle
       after the take, so a WRITEBACK is handed on at the latest in the
       take's own cycle, and such an entry waits for its WB_ACK.
     - ``bank_evict_snoop_taken`` (the position handed on).
   * - L3
     - A flip's RD_OWN waits in the host agent behind a request held by a
       snoop of another line, whose bias check misses and takes up to the
       snoop bound, and each request ahead can be held in turn. Other MSHRs
       of the bank can lose lines of other pages to snoops and re-arm. The
       flip time and the MSHR lifetime count neither.
     - High
     - Not made (``flip_bound_request_hold``).
     - None.
   * - L4
     - A snoop dropped as unexpected stays among the host agent's open
       snoops, so a request of its line is held for ever and every request
       behind it stops.
     - High
     - Does not occur. A dropped snoop never opens a snoop slot
       (``ntw_host_agent``), and the text now says so.
     - None.
   * - L5
     - 27 fill passes and 126 snoop passes ahead of a snoop fall in sets of
       one sub-array, so the fills' line writes wait in the write buffer and
       the S0 hold idles S0 about once per fill. The 153 operations take
       about 180 cycles against the 153 of the snoop bound's row for other
       work at S0.
     - Medium
     - Not made (``bound_write_buffer_hold``).
     - None.
   * - L6
     - A range flush skips a line of a page that a flip to device bias holds
       and leaves it dirty. The flip ends before ``BUSY`` falls, so at that
       time no flip holds the page, and the text does not say at which moment
       the exception applies.
     - Medium
     - Not made (``range_flip_hold_moment``).
     - None.
   * - L7
     - A flip's table update reads a table line that returns SLVERR or
       ``user`` = 1, replaces its page's word and writes the whole line back,
       so the bits of the other pages of that line are written from a read
       that failed.
     - High
     - Fixed. An update whose read returns an error or ``user`` = 1 writes
       nothing, and its flip ends (a command flip with ``ABORTED``). The
       converted lines of such a flip to device bias stay DC or DD
       (``table_update_device_lines``).
     - ``mem_bias_tracker_update_error`` answers the update reads of a
       command flip in each direction and of a snoop-started flip with an
       error or ``user`` = 1 and garbage data, and fails on the source before
       the fix with the garbage line written back.
   * - L8
     - A bank event in the cycle before a ``CNT_CTRL.CLEAR`` write enters its
       count three edges after it, after the clear, so an event older than
       the clear can be counted after it. The paragraph also gives three
       edges for every event and then two for host events.
     - Medium
     - Fixed in the text. An event in one of the two cycles before the clear
       may or may not be counted, and the three edges are those of bank events
       and requests, two those of host events.
     - Not applicable.
   * - L9
     - "A WRITEBACK of the line that was not presented before that response
       is never presented" forbids every later WRITEBACK of the line, even
       after a new grant and eviction.
     - Low
     - Fixed. The rule names the entry's own WRITEBACK.
     - Not applicable.

The handling of table read errors and the conversion walk's passes over an
MSHR in its bias lookup or with a device-bias answer changed the architecture
and the interface specification. The changed text was read against the
requirements, and rows M1 to M13 are the cases found. The figure of row M6,
225 + 939 = 1,164 cycles (small 229 + 939 = 1,168), was recomputed from the
flip time table and holds.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - M1
     - Page P is device bias and line L of P is DD. (a) Software writes
       ``FLIP_CMD`` for P with ``TO_DEVICE`` = 0. The host sends SNP_INV to L
       while P flips, and the snoop is answered as a snoop to a device-bias
       page (RSP_I with data, L dropped) and starts nothing else. The host CPU
       takes L in M and writes it, and the host no longer records L as held
       by the device. The walk flushes the other lines, and the read of the
       table update returns SLVERR. The flip ends with ``ABORTED``, the table
       still gives device bias and the word is dropped from the bias cache.
       A cluster READ of L misses, its lookup reads the table line again (the
       error was transient), and the page is device bias, as the changed text
       says ("misses to the page then use device bias"). The READ is answered
       from device memory, which is older than the host CPU's copy, and a
       WRITE then makes L DD while the host CPU holds it in M. (b) The same
       happens with a flip started by a snoop. The snoop that started it gave
       L to the host, the update read fails, the record's place is freed and
       the page "keeps the bias that the table gives it", device bias.
     - High
     - Fixed in another way. A walker's table read that returns SLVERR or
       DECERR is made again until it returns without an error, so a flip to
       host bias ends with its table write, or, when the line returns
       ``user`` = 1, with the page answering host bias for as long as the
       line stays poisoned. The flip times assume table reads without an
       error, and a line that keeps returning one holds the flip
       (``table_read_error_retry``).
     - ``mem_bias_tracker_update_error`` answers update reads of a command
       flip to host bias and of a snoop-started flip with SLVERR and garbage
       data, then with ``user`` = 1 on lines of their own, and checks the
       write of the flipped bit alone, or no write and host-bias answers read
       from the table. It fails on the source before the fix. No test places
       the host CPU's write of the snooped line.
   * - M2
     - Page P is device bias, its word is in the bias cache and line L is DD.
       Software writes ``FLIP_CMD`` for P with ``TO_DEVICE`` = 0, which marks
       P as flipping from the ``GO`` write. While the command waits for its
       table probe (up to 811 cycles), the host sends SNP_INV to L. The check
       answers device bias, L is given to the host (RSP_I with data) and,
       because a command flips P to host bias, no entry is made for P. The
       probe read returns ``user`` = 1, so the command goes from
       ``CMD_PROBE`` to ``CMD_DONE`` with ``ABORTED``, walks nothing and
       writes nothing. The changed text drops no cached word on a failed
       probe, so P still answers device bias. The host CPU writes L in M, and a
       cluster READ of L is answered from device memory with the old value.
       No later snoop comes for L, because the host CPU holds it.
     - High
     - Fixed in another way. A probe that returns an error is read again. A
       probe that returns ``user`` = 1 drops the cached word, and a flip to
       host bias then walks the page as for device bias and ends without
       ``ABORTED``. From then on every check of the page reads the poisoned
       line and answers host bias, so the READ of L goes to the host.
     - ``mem_bias_tracker_probe_error`` answers probes of flips in both
       directions with SLVERR, and probes of poisoned lines, and checks the
       walk, the table writes and a host-bias answer read from the table
       after the flip. It fails on the source before the fix. No test places
       a snoop during the probe.
   * - M3
     - Page P is host bias and line L is M. A command flip of P to device
       bias acquires, commits and converts L to DD. The update read returns
       SLVERR, so the flip ends with ``ABORTED``, the table still gives host
       bias and L stays DD, while the host records L as held by the device.
       Software sees ``ABORTED`` and writes ``GO`` again, and the probe now
       succeeds.
       The rule for acquisitions covers a line held in E or M, a line held in
       S (UPGRADE) and a line not held (RD_OWN), but not a line held in DD.
       Taken as not E or M, L gets RD_OWN, the host may grant GRANT_M without
       data (allowed for a device memory line) and the fill reads device
       memory, which overwrites the only copy of L's last write. Taken as
       unowned, the pass aborts every retry until a reset. A SNP_SHARED to L
       is checked as host bias and meets DD, for which the snoop table has no
       row. The architecture sentence that answered DC and DD on a host-bias
       page as E and M was deleted by this change.
     - High
     - Fixed for SLVERR and DECERR, whose update read is made again, so the
       flip writes device bias. Not made for a table line that becomes
       poisoned between the probe and the update read, where the flip ends
       with ``ABORTED`` and the converted lines stay DC or DD on a page that
       answers host bias (``table_update_device_lines``).
     - ``mem_bias_tracker_update_error`` checks the write of a flip to device
       bias after an update read with SLVERR, and no write and ``ABORTED``
       after one with ``user`` = 1. No test places an acquisition, eviction
       or snoop of a line left in DC or DD.
   * - M4
     - A command flip of page P to device bias commits. An access to line L
       of P then finds an uncorrectable tag error, which drops L and does not
       abort. The access misses, its lookup answers device bias and its MSHR
       reads device memory. The conversion walk's ``LOP_TO_DEVICE`` of L waits
       at S2 until that MSHR frees, after the fill, the fill pass and the
       parked requests (540 cycles, small 544), which no row of the flip time
       table counts.
     - High
     - Fixed. ``LOP_TO_DEVICE`` passes over an MSHR whose lookup answered
       device bias. The entry keeps a ``device_bias`` bit, set with the device
       bias answer and cleared by a re-arm (``line_class`` could not serve,
       because an allocation sets it to ``LC_DEV_BIAS`` for every device
       memory line before its lookup, holds included), and ``ntw_mshr``
       exports it per entry as ``mshr_device_bias``. Its fill brings L in DC,
       or DD after a write, so nothing is left to convert. Read for the other
       waits of the conversion walk: at the commit no MSHR or eviction entry
       of the page's lines is open, and every MSHR made after it is in its
       lookup or answered device bias, so the walk never retries and the
       conversion walk row holds. The walker's checker asserts that such an
       MSHR never holds its line in E or M and that ``LOP_TO_DEVICE`` never
       retries on one. The second assertion fires in
       ``bank_convert_device_bias`` on a scratch copy with the pass taken out.
     - ``bank_convert_device_bias`` and ``bank_large_convert_device_bias``
       hold back the device memory read of a device-bias miss (an ADD, then a
       READ) and hand the line's ``LOP_TO_DEVICE`` to the bank, which must
       report within the conversion walk row (225 cycles large, 229 small).
       Before the fix both rounds were still open at the limit on both
       builds, and after it they report 4 cycles after the handover.
       ``bank_convert_bias_wait`` now hands its second round's walk over
       before and after the re-arm.
   * - M5
     - A command flip of P to device bias is frozen. Two cycles after the
       freeze reached the banks a WRITE to line L of P finds an uncorrectable
       tag error at S2 and allocates an MSHR. The loss is taken to be reported
       after the commit, and the lookup to be answered with host bias before
       it, so the MSHR sends RD_OWN and the conversion walk waits for a host
       grant after the commit.
     - High
     - Does not occur. The freeze starts in cycle F, reaches the banks at
       F + 1, and the commit is taken at F + 5 unless an abort is seen in that
       cycle. A bank reports a tag error at S2 through one register
       (``lost_q``), and the walker aborts on it in the next cycle, so an
       error at S2 up to F + 4 aborts the flip, the case's error at F + 3
       included. A miss allocated at S2 in cycle t presents its lookup at
       t + 1, is compared and enters stage a at t + 2 and is answered at stage
       b at t + 3, so an MSHR of a line dropped at F + 5 or later is answered
       at F + 8 or later, and a table fill later still.
       ``walker_command_device`` is high from F + 6, and both answers take it,
       so that MSHR gets device bias. The architecture (Page flips) states the
       margin.
     - None. Found by reading ``ntw_bias_walker``, ``ntw_bias_lookup``,
       ``ntw_bias_table``, ``ntw_bias_tracker``, ``ntw_mshr`` and the loss
       report of ``ntw_bank_walker``.
   * - M6
     - A command flip of P to device bias commits, and a snoop to P checked in
       the next cycle records P at the head of an empty record, where
       ``snoop_head_held`` keeps it until the command ends, up to 1,164 cycles
       later (small 1,168). The host then snoops 63 other device-bias pages,
       which wait behind P, and the last of them ends up to 95,052 cycles
       after its snoop (small 95,312) against the stated 93,888 (small
       94,144).
     - High
     - Fixed in the text. The bound for a recorded flip adds the wait for one
       command flip, the conversion walk and table write rows of the flip to
       device bias table (95,052 cycles large, 95,312 small). No record of the
       command's page is made before the commit of a flip to device bias, a
       flip to host bias records none, and the probe of a page that is already
       device bias is shorter. The MSHR lifetime text refers to that bound,
       and ``rearm_flip_wait`` in ``dv/known_issues.txt`` gives the new
       figures. The RTL is unchanged.
     - ``top_*_flip_command_behind_record`` checks the recorded flip against
       the stated figure (``RecordBound``), and
       ``top_*_flip_pending_pages_full`` uses the same figure for a snoop
       taken behind a full record. Both pass on both builds, where the
       recorded flip ends 9,281 cycles (large) and 9,289 (small) after its
       snoop.
   * - M7
     - The interface says that a command waits for any recorded flip of its
       page, while the RTL waits only for those recorded by its start, and
       the architecture compares the entries with the command's page "before
       its table probe", which can be later than the ``GO`` write.
     - Medium
     - Fixed in the text. The interface states that a command starts in the
       cycle after its ``GO`` write and waits for a flip of its page recorded
       by that cycle, a record made in that cycle included, and that a flip
       recorded later is walked after the command. The architecture names the
       compare (``command_start_pending``) in the cycle the walker takes the
       command, over the valid entries and the entry pushed in that cycle, and
       the wait (``command_wait_q``).
     - None. No test places a snoop record in the cycle of a ``GO`` write.
   * - M8
     - After a to-device update read fails, the page is host bias and its
       lines are DC and DD, and the flip reads ``ABORTED``. Three unchanged
       texts then give other outcomes. Bias flips and the host says an aborted
       flip leaves "the lines already acquired ... in E or M under the host's
       coherence". Meeting points (Flip against traffic) says "After one that
       aborted, the page is host bias and its lines are held as the host
       granted them", which is also false for a to-host flip that ends with
       ``ABORTED`` and leaves the page device bias. The protocol model notes
       check that "DC and DD appear only on device-bias lines" and do not say
       that table read errors are left out of the model.
     - Medium
     - Fixed in the text. ``FLIP_STATUS.ABORTED``, Responses, Bias flips
       and the host and Flip against traffic give each ending with
       ``ABORTED``: an abort before the commit, and a probe or update read of
       a flip to device bias that returns ``user`` = 1. A flip to host bias
       never sets ``ABORTED``. The protocol model notes already leave table
       reads and errors other than the tag loss out of the model.
     - ``mem_bias_tracker_probe_error`` and ``mem_bias_tracker_update_error``
       check ``ABORTED`` at the end of every flip they run.
   * - M9
     - A to-host flip of P ends because its update read returned ``user`` =
       1, and the table line stays poisoned. The changed text says the page
       stays device bias and misses then use device bias. The word was
       dropped from the bias cache, so the next lookup reads the line again,
       gets ``user`` = 1, and by the Responses rule ("their lookups take the
       page as host bias") sends RD_SHARED to the host. A reference model
       cannot choose between the two. The drop also moves the other 63 pages
       of the word. A device-bias page Q of that word with a DD line is
       snooped, the check reads the poisoned line and answers host bias, the
       snoop meets DD on a host-bias page (no row), and no flip of Q is
       recorded although the table gives device bias.
     - Medium
     - Fixed in the text for the flipped page. Responses states once that a
       page answers host bias when a check reads its poisoned table line, and
       the bias cache copies drop the word after every walker read that
       returned ``user`` = 1, so the page's answer follows the line. A
       device-bias page of the same line that holds DC or DD lines also
       answers host bias once its line is read, which was not fixed here. A
       later change records such a page for a walk of its DC and DD lines
       (interface specification, Responses).
     - ``mem_bias_tracker_update_error`` checks that the flipped page and
       another device-bias page of a poisoned line answer host bias from a
       table read. No test snoops a DC or DD line of a poisoned table line.
   * - M10
     - A snoop-started flip of page R ends because its update read returned
       ``user`` = 1. ``FLIP_STATUS`` does not change. The log record is
       ``POISON_IN`` with the fields of ``AXI_READ`` (bank zero, set holding
       the tracker slot, way bit 0 set), which names no address and looks the
       same as a failed check read of any snoop or miss. Software cannot find
       the table line that the recovery asks it to rewrite. It cannot rebuild
       the line's other 511 bits either, because flips started by snoops are
       not reported by page, and after the reset the host has forgotten the
       device's ownership (Reset), so a page written as device bias may have
       lines that the host CPU holds.
     - Medium
     - Not made. Responses gives the fields of the record of a table read
       (bank zero, the bias tracker's slot in the set field, way bit 0 set),
       which name no line, and states that host bias is safe for every page
       of a rewritten line after the reset (``table_read_log_line``).
     - None.
   * - M11
     - ``FLIP_STATUS.ABORTED`` is described as set "when a flip's first table
       read or the read of its table update fails". A flip started by a snoop
       has no first table read of its own and never changes ``FLIP_STATUS``.
     - Low
     - Fixed in the text. ``ABORTED`` is set when a flip to device bias
       aborts before its commit, or when a command flip to device bias reads
       its table line with ``user`` = 1 at its table probe or table
       update.
     - Not applicable.
   * - M12
     - The architecture says the walker "ends the snoop context's flip as
       usual" after a failed update read, but the snoop context frees its
       entry "when the write has completed", and there is no write. The
       interface frees the place with the failed read.
     - Low
     - Fixed in the text. The architecture and the interface free the entry
       with an update read that returns ``user`` = 1. A read that returns an
       error is made again and frees nothing.
     - ``mem_bias_tracker_update_error`` checks the free places of the record
       after each snoop-started flip.
   * - M13
     - The recovery resets the block, which discards every cached line. A DD
       line of any device-bias page in the cache holds the only copy of its
       data, so software that follows the text loses every such line, and
       every host-bias line in M, although none of them depends on the failed
       table line.
     - Low
     - Fixed in the text. Software stops its traffic and runs a range flush
       over the whole address space before the reset, so that no dirty line
       is lost.
     - Not applicable.

A bounded repeat of a failed table read replaced the repeat without limit of
rows M1 to M3, and changed the architecture and the interface specification
(Responses, the flip times and the snoop bound). The changed text was read
against the requirements and against the bias tracker's RTL, and rows N1 to N8
are the cases found. Every changed figure was recomputed from its basis, and
the sums hold: the snoop bound's table-read row 544 + 4 x (136 + 136 + 128 + 3)
= 2,156 and the bound 3,118 cycles large and 3,126 small (9.74 and 9.77 us),
the MSHR lifetime 4,098 and 3,386, the walk 1,739 and 1,743, the flip to device
bias 8,356 and 7,372, the recorded flip 112,868 and 113,128, and the command
flip to host bias 2 x 1,219 + 923 = 3,361 (small 3,365). Rows N2 and N3 showed
two of those bases false in the RTL, and both were mended. Row N9 is a case of
the later change that keeps pages owed host bias.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - N1
     - Small build, host and device memory answering within 40 cycles. Page
       1029 is device bias, pages 2055 and 2595 have their table words in
       other table lines. ``FLIP_CMD`` flips 1029 to host bias, its probe
       returns OKAY, and from then on every read of its table line returns
       SLVERR. A SNP_INV to a line of page 2055 and port 1's READ of a line of
       page 2595 arrive while the update read repeats. 2,583 cycles after
       the snoop (bound 2,582) the snoop is unanswered, no table read was
       sent for either page, the READ has sent nothing and the update read
       is still repeated: the table unit went back to ``TU_READ`` on every
       error, and while it did, no snoop table read was loaded and no fill or
       other flip was taken.
     - High
     - Fixed. A walker's read is made at most twice. A second error fails it
       as ``user`` = 1 does: nothing is written, the cached word is dropped
       and the flip ends as the Responses table gives. The snoop bound and
       the flip times count the second read.
     - ``mem_bias_tracker_error_line`` (every ending, on a line that keeps
       failing) and ``top_small_table_read_fails`` fail on the source before
       the fix (the flip never ends; the snoop is unanswered 3,127 cycles
       after its transfer) and pass, as does
       ``top_large_table_read_fails``.
   * - N2
     - The snoop reads' count of the reads that pass a waiting table unit
       read restarts whenever the table unit leaves ``TU_READ``, and a probe
       does not stop snoop loads. A command probe whose first read returns
       SLVERR, with the host's checks missing the bias cache, has its second
       read passed by 64 more snoop reads, so the command's table read takes
       about 403 + 544 + 544 = 1,491 cycles, not the 1,219 of its row, and
       the command flip to host bias 3,633.
     - High
     - Fixed. The second read is due at once and goes to the port ahead of
       the snoop reads, after one already presented.
     - ``mem_bias_tracker_probe_error``, with the port taking one read in
       five, saw 8 and 6 snoop reads between an error and its repeat on the
       source before the fix, and passes.
   * - N3
     - Older than this change. The snoop bound and the walk rows say the
       other flip context's update can start as one ends, but snoop reads
       could be loaded in ``TU_FINISH`` and ``TU_ANSWER`` of an update, and
       the waiting update then needed no read in flight: it waited for up to
       48 more loads and their drain, about 408 cycles, so a walk's table
       read took about 1,083 cycles against 816.
     - High
     - Fixed. No snoop read is loaded from an update's start to its answer.
     - ``mem_bias_tracker_update_pair`` runs both contexts' updates together
       with the host's checks missing; it saw snoop reads between the two
       updates on the source before the fix, and passes.
   * - N4
     - Older than this change. A bank miss's fill waits in the table unit
       behind the walkers' requests, the other copies' fills and the older
       misses of its own copy, and each of those reads can be passed by 64
       snoop reads. Three older misses and a probe ahead take 4 x 544 =
       2,176 cycles before the miss's own read, past the 2,156 cycles given
       for a miss's table read and the MSHR lifetime row built on it.
     - High
     - Not fixed in this change: the row needs the table unit's queue
       counted. Listed as ``miss_table_read_row``.
     - No test measures it.
   * - N5
     - A flip to host bias whose update reads both return SLVERR ends
       without a write, and the host then takes a line of the page in M.
       The line's error then ends (a transient error, or a reset of device
       memory with the block), and the page answers device bias again: a
       cluster READ of the line returns the older device memory copy.
     - High
     - Fixed. The table unit keeps the pages owed host bias of up to four
       table lines (interface specification, Responses). A flip to host bias
       whose update read or table write fails leaves its page owed, every
       later read of the line takes the page's bit as host bias, and a good
       write of the line ends it. A fifth failing line holds its flip
       (``owed_lines_full``), and a reset ends every owed page
       (``owed_reset``).
     - ``top_small_table_recover_command_flip`` and
       ``top_small_table_recover_snoop_flip`` fail on the source before the
       fix (a READ of a line that a host CPU wrote returns device memory's
       older copy with no host request) and pass, as do their
       ``top_large_`` forms, which were added after the fix
       (``table_recover_large_before``).
   * - N6
     - A device-bias page Q of a table line whose reads fail: a snoop check
       of Q reads the line, answers host bias and records no flip, and the
       host takes Q's line in M. When the error ends, Q answers device bias.
     - High
     - Fixed. A snoop check or bank miss whose table read fails, for a page
       that is not owed host bias, records the page for a walk as a
       device-bias answer does, and the miss is looked up again after the
       walk. The walk's ``LOP_INVALIDATE`` gives up only DC and DD lines, so
       a line under a host grant, its MSHR and its WRITEBACK are left alone.
       Lines that the host granted and that a flip to device bias whose
       update read failed left in DC or DD are still given up without a
       message (``table_update_device_lines``).
     - ``top_small_table_recover_snoop_check`` fails on the source before the
       fix and passes, as does ``top_large_table_recover_snoop_check``.
       ``top_*_table_probe_host_lines`` covers lines under a host grant, and
       its check for a line not released was changed after the fix
       (``table_recover_large_before``). ``top_*_table_recover_miss_flip``
       (row N9) places a failed bank miss.
   * - N7
     - The text said software learns of the failure from the ``AXI_READ``
       records, but a flip to host bias that fails at its update ends as a
       successful one, a snoop-started flip reports nothing, the records do
       not tell a flip's read from a check's, and a line that keeps failing
       logs a record at every check, so the log can overflow.
     - Medium
     - Fixed in the text, which now says what the records give. Reporting
       the failure is left as ``table_read_log_line``.
     - Not applicable.
   * - N8
     - Figures of the known issues still gave the former snoop bound, MSHR
       lifetime and flip times; a known issue cited a review row that did
       not exist; the page's host-bias answer and the flip counters were
       stated in several places.
     - Low
     - Fixed. The figures are current, the rows exist, and each rule is
       stated once where it belongs.
     - Not applicable.
   * - N9
     - Either build. Page P is host bias and its table word is not cached. A
       port READ of line 0 of P misses, its table read returns SLVERR once,
       and later reads of the line return OKAY. ``FLIP_CMD`` GO to device
       bias for P is written while that read is outstanding. The failed read
       records P for a walk, the command's probe reads OKAY, and its
       acquisition of line 0 marks the miss's MSHR, which waits in its bias
       lookup for P's walk. The walk waits for the command, so the flip, the
       miss and the flips recorded after P never end.
     - High
     - Fixed. A bank miss whose table read fails on the page of a flip to
       device bias aborts the flip up to its commit, as a snoop check of the
       page does (``miss_checked`` in ``ntw_bias_tracker``). After the commit
       the conversion walk passes over the miss's MSHR. The MSHR lifetime and
       the flip to device bias now state what a failed lookup adds
       (interface specification, Responses).
     - ``top_*_table_recover_miss_flip`` and the tracker bench case
       ``mem_bias_tracker_miss_during_flip``. Before the fix the small test
       saw the flip busy 7,533 cycles after GO (stated 7,532) with the READ
       unanswered, the large test 8,517 (stated 8,516), and the bench left
       the lookup unanswered at cycle 40,110. After it the small build ends
       the flip with ``DONE`` and ``ABORTED`` 75 cycles after GO.
