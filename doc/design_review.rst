=============
Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and were given only the requirements and the plan. They worked concrete
cases through it (operations meeting on the same state, full queues, errors
and resets in mid-operation) and recomputed its budgets. Every fault they
could show is listed below with its fix, which the architecture and the
interface specification already contain. Cases found after that review were
fixed in the same way and are listed after the first fourteen.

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
     - Directed test of grant, snoop and a parked WRITE and READ from one
       port (not yet landed)
   * - O2
     - A READ misses with RD_SHARED and an ADD joins. After GRANT_S the MSHR
       sends UPGRADE, then SNP_INV arrives. The snoop waits for the chain, the
       chain for the UPGRADE grant, and the host for the snoop response.
     - High
     - A snoop never waits for a later UPGRADE's grant. Holding only S, the
       line is answered at once and the UPGRADE is granted with data.
     - Directed test of a snoop during an UPGRADE, and the Rumur message
       model (not yet landed)
   * - O3
     - ADD64 +1, SWAP32 on the low half and ADD64 +1 in one group leave the
       high half depending on the carry out of a constant, which no encoding
       holds. The same happens in an MSHR chain.
     - High
     - Segments and word chains are keyed on family and lane mode. A 32-bit
       STORE or SWAP joins only Boolean and 32-bit segments.
     - Directed group and chain tests with mixed sizes, and the combining
       proof (not yet landed)
   * - O4
     - Eight ports ADD to a cold word. After the fill has applied the chain, a
       group issued while replies drain joins the still-allocated MSHR and is
       never applied. A group one cycle ahead of the fill pass races the same
       way.
     - High
     - The fill pass closes the chain. Groups ahead of it hand their appends
       to it, and later atomics take the hit path.
     - Directed hot word on a cold line with more than 32 requests, and a
       group issued the cycle before the fill (not yet landed)
   * - O5
     - A miss at S2 picks dirty line V as victim while a READ of V is at S1.
       The READ misses, finds no eviction entry and reads stale device memory.
       An MSHR allocated at S2 is likewise missed by a request at S1.
     - Medium
     - New MSHRs and victims enter their address matches at S2 with a bypass
       to S1.
     - Directed back-to-back cases, and the Rumur pipeline model (not yet
       landed)
   * - L1
     - During a host-to-device flip a snoop takes line A in M. The flip
       completes without A, and a later device read takes stale device memory.
       The host still records device ownership after the flip and may snoop.
     - High
     - The flip's last step checks that all 64 lines are owned and acquires
       lost ones again. A snoop to a device-bias page starts a device-to-host
       flip.
     - Directed snoop during and after a host-to-device flip, and the Rumur
       message model with flips (not yet landed)
   * - L2
     - As O1 with a parked CAS, which replays after the snoop invalidated X,
       cannot allocate a second MSHR and waits forever.
     - High
     - As O1
     - Directed test of grant, snoop and a parked CAS (not yet landed)
   * - L3
     - An ADD to a line of a page flipping to host bias allocates an MSHR whose
       bias lookup waits for the flip, while the flip waits for the MSHR.
     - High
     - An MSHR waiting on a bias lookup has sent nothing and holds no data, so
       the walker passes over it and it resolves after the flip.
     - Directed miss in the first cycles of a flip, and a flip while a chain
       is pending (not yet landed)
   * - L4
     - Reset falls between an accepted AW and its W. After reset the old W
       pairs with a new AW, and old R or B responses match new IDs.
     - High
     - The block's reset also resets its AXI4 subordinates and the host
       link's device side.
     - Reset under traffic with the models reset alongside, then traffic from
       the first cycle (not yet landed)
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
     - Device memory streaming measurement with four streams (not yet landed)
   * - B2
     - Bank queues of depth 4 give 74 to 96% on uniform random hits, and a
       5-cycle credit loop caps the hot word at 6.4 per cycle.
     - High
     - Queue depth 8 (large) and 16 (small), at least the credit loop plus
       two, with the loop stated in the specification.
     - Uniform random hit measurement on both builds, and the hot-word
       measurement (not yet landed)
   * - B3
     - Four eviction entries, held 36 cycles for device writes or 170 for host
       writebacks, allow 44% and 48% of the read targets over dirty lines.
     - Medium
     - 12 entries per bank. Device-bias victims free their data at the W
       handshake.
     - Streaming reads over a cache full of dirty lines, device and host (not
       yet landed)
   * - B4
     - 32 reads in flight per manager give 32 / (32 + 4) = 88.9% with a 4-cycle
       loop, below the 90% target.
     - Medium
     - 48 reads in flight per manager, with the loop stated in the
       specification.
     - Device memory streaming measurement (not yet landed)
   * - C1
     - A READ miss gets GRANT_S and a snoop overtakes the fill, is answered from
       the line's old state, and the fill then installs a stale S copy.
     - High
     - After any grant, GRANT_S included, a snoop waits in the MSHR until that
       grant's fill has completed.
     - Directed snoop between GRANT_S and its fill (not yet landed)
   * - C2
     - Two writebacks of one device memory line are outstanding at once and
       the subordinate completes them out of order, leaving the older data.
     - High
     - One write per line is outstanding at a time. A writeback waits for the
       B response of an earlier write to the same line.
     - Directed evict, refill and evict of one line with a reordering
       subordinate (not yet landed)
   * - C3
     - A miss reaches S2 with every way of its set pending or no free
       eviction entry, and can neither allocate nor wait in place.
     - High
     - The miss is cancelled with the younger entries of its queue and
       reissued in order later, while fills and snoops go on.
     - Directed set-conflict and dirty-stream tests that fill a set and the
       eviction buffer (not yet landed)
   * - C4
     - A snoop to a device-bias page needs a flip, but the only walker is in a
       host-to-device flip waiting for host grants, which wait for the snoop.
     - High
     - A snoop-started flip runs in its own walker context. It never waits for
       host grants and suspends a host-to-device flip in progress.
     - Directed snoop to a device-bias page during a host-to-device flip with
       grants held back (not yet landed)
   * - C5
     - A range flush writes back a host memory line in M and keeps it. The
       host takes the WRITEBACK as a release, and the device later writes the
       line it still holds.
     - High
     - WRITEBACK carries keep = 1 for a range flush of a host memory line. The
       host updates memory and keeps its record, and the line stays E.
     - Directed range flush of host lines followed by writes and snoops (not
       yet landed)
   * - C6
     - A STORE combined with other atomics on a poisoned word is dropped,
       because the group leaves a poisoned word unchanged.
     - High
     - A segment whose composed map is constant over the word writes the
       constant and clears the poison. Every reply of the group is POISON.
     - Directed group with a 64-bit STORE on a poisoned word (not yet landed)
