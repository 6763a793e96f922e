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
given only the requirements and the changed specification. Its findings are
rows D1 to D7. D1 is fixed (row C9), D2 is fixed, and the others are open. The
fix of row C9 was reviewed the same way, and its findings are rows E1 to E11.
E3 and E7 are fixed with D2, E5, E9 and E10 are fixed in the text, E8 in part,
and the others are open. The fix of row D2 (snooped lines of every device-bias
page flushed from one queue ahead of page walks) was reviewed the same way,
and its findings are rows F1 to F12, all open.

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
       flip.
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
       host grants and suspends a host-to-device flip in progress.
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
       snoop-started flip no longer suspends the completion step.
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
       releases the lookup. The message model was changed to match and passes
       (``make model``).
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
       as for E or M. The message model checks the step line by line with the
       give-up and passes (``make model``).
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
     - Fixed by row C9. A line lost gives the step up and releases the held
       snoops as host bias.
     - ``top_*_flip_reacquire_evict`` and ``top_*_flip_reacquire_range``
       failed as described (the snoop waited 59,947 cycles). See row C9.
   * - D2
     - The host has snoops outstanding to 64 device-bias pages. There is one
       snoop flip context, so the last page's snoop waits for 63 page flushes,
       at least 32,256 cycles against the bound. A snoop to a page under an
       APB device-to-host flip waits for that whole flip the same way.
     - Medium
     - Fixed. Snooped lines of all pages wait in one queue, one entry per
       snoop ID, and each is flushed in a slot of its bank beside the line
       operations, ahead of them. The snoop is answered once its own line is
       written back, and the host agent goes on to the next bias check
       without waiting. Each page then gets the rest of its walk and one table
       update, in the order of first snoops, and keeps its misses waiting
       until then. A snoop to a page under a command flip to host bias is
       served the same way. The bound's device-bias table counts the checks
       ahead, the slot and the flush pass. Two cases it does not cover are
       listed as known issues.
     - ``top_small_flip_snoop_pages`` passes (slowest of the 16 snoops 72
       cycles). ``top_small_flip_snoop_one_at_a_time``,
       ``top_small_flip_snoop_during_to_host`` and
       ``top_small_flip_snoop_behind_acquire`` pass, and so do the other
       ``top_small_flip`` tests except the known issues of rows D3 and D4.
       The message model ends a flip to host bias only after the page's
       device-bias snoops are answered and passes (``make model``). The large
       build was not run.
   * - D3
     - The bound's bias lookup term assumes 24 table reads ahead of a snoop's
       read, but the tracker's read queue has no stated limit. 63 snoops to
       63 table words that miss put 159 reads ahead, for 1,367 cycles on the
       large build.
     - Medium
     - Open. Proposed: a reserved slot or priority for snoop lookups, and the
       term restated with the tracker's depth.
     - ``top_*_flip_snoop_table_reads`` passes (slowest snoop 273 cycles on
       the small build), with table reads behind 96 misses and 48 snoops,
       fewer than the review's 159.
   * - D4
     - A host that keeps reading lines of a page flipping to device bias
       always has one SNP_SHARED to the page between its bias check and its
       answer, so the completion step never starts and BUSY never falls.
     - Medium
     - Open. The first proposal, a hold of new checks while the snoops past
       their check are answered, does not help. When every line is owned, a
       snoop past its check takes a line when it is answered, so a start that
       waits for it finds that line lost and goes back to acquisition, as the
       one-cycle start does. The case is the snoop half of row E1, and no
       start rule fixes it while every snoop must be answered without
       waiting for a grant. Proposed now: after a number of give-ups, hold
       for a stated time only the checks of snoops to owned lines while the
       lost lines are acquired, with the term added to the bound, or a rule
       that the host keeps off the page during the flip.
     - ``top_*_flip_snoop_starve`` fails. In 60,000 cycles the host's
       snoops took 1,283 lines held by the device and the flip sent 1,255
       RD_OWN or UPGRADE on the small build (4,242 and 4,183 on the large).
       A trial of the first proposal on the small build left the outcome
       unchanged.
   * - D5
     - The main bound table counts only the snoop pass for a device-bias
       page, while the held-snoop table counts the flush pass and the
       dispatch from host agent to tracker to bank. With those terms the bound
       is at least 1,307 (large) and 1,315 (small).
     - Low
     - Open. Proposed: count the flush pass and dispatch in the main table, or
       state that the snoop pass performs the flush.
     - None yet (``review_bound_terms``).
   * - D6
     - The small build's held-snoop table uses 153 cycles for the completion
       row where its own rows sum to 157.
     - Low
     - Open: arithmetic in the specification.
     - None needed.
   * - D7
     - The specification says both that the completion step acquires again
       any line a snoop took and that it starts only when every line is
       owned, and says that either order of two table writes of one word
       leaves the page consistent, which is false when the host-to-device
       write lands last.
     - Low
     - Open. Proposed: a later table write of a word waits for the earlier
       one, and the text is made consistent.
     - ``top_*_flip_table_order`` passes, but each of its snoops was answered
       the host-bias way, so the device-bias order is not yet exercised.
   * - E1
     - A host-to-device flip is given up for ever: misses to one set keep
       evicting a clean E line of the page, or a host CPU keeps snooping a
       line of it, so every completion step finds a line lost, and
       FLIP_STATUS.BUSY stays set with every later flip command refused.
     - High
     - Open. Proposed: keep ownership per line in the flip context, cleared
       only by a snoop answer or a WRITEBACK, so a clean drop or a dirty
       victim written to device memory does not lose the line. This does not
       cover the snooping host, which row D4 discusses.
     - ``top_*_flip_snoop_starve`` fails with the flip BUSY under constant
       snoops (row D4).
   * - E2
     - The specification tests ownership as E or M in the acquisition and in
       the step, so after a give-up the lines already in DC or DD, or a line
       whose grant went to device memory, fail the test and a retry can never
       succeed as written.
     - High
     - Open. Proposed: one definition of an owned line (E, M, DC, DD, or
       acquired into device memory and not lost since) used in the
       acquisition, the start condition and the step.
     - None yet. The design treats DC and DD as owned.
   * - E3
     - A snoop held by a completion step waits while another page's snoop-
       started flip takes the walkers, and a chain of such pages makes the
       wait unbounded. The specification says this case is outside the bound.
     - High
     - Fixed with row D2. Only the snooped line of the other page is flushed
       ahead of the step, in the bank's snooped-line slot, and the walk of a
       snoop-started flip waits while a completion step runs.
     - ``top_small_flip_completion_bound`` passes (slowest snoop 78 cycles,
       4,588 before). The large build was not run.
   * - E4
     - A DC or DD line left in a host-bias page after a give-up is evicted,
       refilled from the eviction buffer or met by a range operation, and the
       specification does not say whether host-bias or device-bias rules
       apply. Mixed readings leave a writable device copy the host has
       released.
     - Medium
     - Open. Proposed: such lines follow the rules of E and M of a host-bias
       device memory line until the step completes.
     - None yet.
   * - E5
     - The step has no stated commit point. A snoop checked during the table
       write is handled the device-bias way while a later eviction could
       still give the step up.
     - Medium
     - Fixed in the specification: the step commits when the drain of its
       line operations finds every line owned, and cannot be given up after.
     - None yet.
   * - E6
     - A snoop that arrives after the grant of a flip acquisition (ID kind 2)
       while its data is written to device memory has no stated wait or
       answer, and the bound text speaks of an MSHR where the flip uses its
       own slot.
     - Medium
     - Open. Proposed: state the wait, count it in the bound and name the
       flip slot.
     - None yet.
   * - E7
     - The number of snoop-started flip contexts is not given, and a second
       snoop to another device-bias page can wait for the first page's whole
       flush.
     - Medium
     - Fixed with row D2. There is one queue of snooped lines for all pages
       and one walk of snoop-started flips at a time.
     - ``top_small_flip_snoop_pages`` passes (row D2).
   * - E8
     - DC and DD are not defined in the specification, nor which of E and M
       maps to which, nor where DD data goes on SNP_SHARED.
     - Medium
     - Partly fixed: the specification defines the six line states and
       maps E to DC and M to DD. Where DD data goes on SNP_SHARED in a
       host-bias page is still not stated.
     - None yet.
   * - E9
     - The meeting-point row for a flip against traffic says misses wait for
       the end of the flip, while the flip text releases them at a give-up,
       and no row covers a held snoop or a DC or DD line in a host-bias page.
     - Low
     - Fixed in the specification: the row follows the give-up, and a row
       for a snoop against a completion step is added.
     - None.
   * - E10
     - The small build's held-snoop row adds to 236 where its terms give 240,
       so the total is 1,283 rather than 1,279, and the give-up path (1,291)
       is not stated.
     - Low
     - Fixed in the specification: the row is 240, the total 1,283, and the
       give-up path's totals (1,219 large, 1,291 small) are stated.
     - None.
   * - E11
     - No counter or status reports a give-up and no register cancels a flip,
       so a test cannot tell a looping flip from a slow host.
     - Low
     - Open. Proposed: a give-up counter and a bound on give-ups.
     - None.
   * - F1
     - The host agent checks the bias of device memory snoops one at a time,
       and the bound counts 8 cycles for each check ahead. After a reset the
       bias cache is empty, so 63 snoops to pages in different table lines
       put 63 table reads of up to 276 cycles ahead of the 64th snoop's
       check, about 18,149 cycles in all. A check waiting for a command
       flip's table read stalls the checks behind it the same way.
     - High
     - Open. Proposed: park a check that misses or must wait, let later
       checks go on, share one table read per table line, and keep order
       only among checks of one page.
     - None yet.
   * - F2
     - A snoop's line is open to new misses until its bias check ends, up to
       782 cycles after its transfer. A miss to a host-bias line granted
       just before the check completes makes the snoop wait for the fill,
       the chain and the parked requests: 1,547 cycles (1,555 small), which
       the specification lists as not covered. A device-bias line missed
       the same way takes about 1,675 (1,683 small).
     - High
     - Open. Proposed: register each snoop's line (or set) in its bank at
       the snoop's transfer so that a new miss to it parks until the snoop
       is answered, or a host rule that no grant is sent for a line while a
       snoop to it is outstanding.
     - None yet.
   * - F3
     - A snoop to a device-bias line that a page walk dropped while its write
       to device memory is outstanding is answered RSP_I at once because the
       line is not held, so the host can read stale device memory. A DC
       line refilled from the eviction buffer with its write outstanding has
       the same hole.
     - High
     - Open. Proposed: a snoop to a device-bias line is answered only once
       no write of that line to device memory is outstanding, with a
       meeting-point row for a snoop against a flip or eviction write.
     - None yet.
   * - F4
     - The flush of a dirty snooped line needs an eviction entry. A bank's
       12 entries can all hold host memory victims that wait for WB_ACK, so
       a host that holds ``host_req_ready`` low until its snoops are answered
       deadlocks the block, and the bound depends on the host.
     - High
     - Open. Proposed: write buffers reserved for flush and flip writes,
       released by device memory alone, and priority for the snooped-line
       slot on a freed entry.
     - None yet.
   * - F5
     - A page keeps waiting after its snoop is answered until its walk and
       table update end, so a host that reuses its 64 snoop IDs can have
       about 128 pages waiting against a stated capacity of 64. The 65th
       page's outcome is undefined and misses to waiting pages have no
       stated bound.
     - High
     - Open. Proposed: a waiting bit per page beside the bias cache, one
       table update per table line for all its waiting pages, and stated
       behaviour and bounds when the structure is full.
     - None yet.
   * - F6
     - A check held by a completion step holds every later check. With a
       flip command under snoop traffic the last of 62 snoops behind it
       takes 1,437 cycles (1,505 small), and the held snoop itself, with 63
       checks ahead, up to 1,714 (1,786 small) or 1,723 on the give-up path.
     - High
     - Open. Proposed: park held checks aside, so a completion step holds
       only snoops to its own page, and add the checks ahead to the held
       table.
     - None yet.
   * - F7
     - A miss held by a completion step and a held snoop to the same page are
       released together. One rule says the miss uses device bias, the other
       that it waits for the snoop-started flip and uses host bias, and the
       two give different port outcomes.
     - Medium
     - Open. Proposed: state which rule wins.
     - None yet.
   * - F8
     - A snoop's bias check can wait behind a table update of the same table
       line (1,393 cycles, 1,397 small), and nothing orders a bias cache
       fill against that update, so a page can read as device bias again.
     - Medium
     - Open. Proposed: order fills of a table line behind its update and
       count the wait.
     - None yet.
   * - F9
     - The outcome of a flush of a clean snooped line while an atomic group
       to it is still in the ALU is not stated. Evictions have a meeting-point
       rule, snoop and flip flushes do not.
     - Medium
     - Open. Proposed: a meeting-point row.
     - None yet.
   * - F10
     - A page's wait ends only when every snoop to it has been answered, so a
       host that always keeps one snoop to the page outstanding keeps misses
       to it waiting and ``FLIP_STATUS.BUSY`` high for ever.
     - Medium
     - Open. Proposed: end the wait at the page's table write and treat later
       snoops as host-bias snoops.
     - None yet (``snoop_walk_retire_starve``).
   * - F11
     - The headline bound still gives 1,299 and 1,307, which match none of
       the restated totals, the worst case named for the small build is not
       the worst, and the flush dispatch row is counted as 10 cycles in one
       table and 15 in the other.
     - Low
     - Open: text and arithmetic.
     - None needed.
   * - F12
     - The text says no line of a page is read from device memory after its
       snooped line is answered, which misses can contradict. The snoop
       against eviction row answers with data where the flush answers
       without. Three passages give different scopes for what the snooped
       line goes ahead of, and two give different points of the answer.
     - Low
     - Open: text.
     - None needed.
