Design review
=============

The architecture was reviewed before design work began by reviewers who
worked concrete cases through it: operations that meet on the same state,
full queues, errors and resets in mid-operation, and the budgets. Each finding
below was shown with a failing case and changed the architecture. A second
reading of the plan later added the cases S1 to S6. The last column names the
test or run that covers the case, or says that none exists yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A 2 MiB leaf that is cached as 4 KiB pieces (a non-uniform tag region,
       4 KiB G-stage pages under it, or a 1 GiB leaf cached as 2 MiB pieces)
       survives a single-page fence at its base in every piece but the
       first, because the fence reads only the base's set.
     - data corruption
     - Entries keep their leaf size. L1 and superpage CAMs match address
       fences at the leaf size, and way entries from larger leaves carry
       filter bits (size class, leaf-region hash) in flops that a matching
       address fence flash-clears.
     - not yet written
   * - R2
     - A fill with an old epoch reaches an L1 that has already applied an
       overlapping fence. It is not installed but still answers the waiting
       requests, so a load after the fence uses the freed page.
     - data corruption
     - A fill that fails the epoch check answers nobody. The miss entry
       keeps its waiters and sends the miss again.
     - not yet written
   * - R3
     - A guest store hits an entry whose VS-stage check passes and whose
       G-stage W is 0. The slice answers the resulting miss from its array
       without a guest-physical address, and the store loops.
     - hang
     - Such a miss is marked walk-required and is never answered from the
       slice arrays. The walk supplies the guest-physical address.
     - not yet written
   * - R4
     - Under Svade a load merged into a store walk that finds D = 0 receives
       the store's page fault. G-stage W = 0, X = 0 and refused D updates
       behave alike.
     - wrong trap
     - A walk returns its leaf with permissions, A/D state and any failure
       that only stores meet. Only faults every access meets are fault
       fills, and each waiter is checked on its own.
     - not yet written
   * - R5
     - With Svadu a store waits on an L1 load miss entry, receives D = 0,
       misses again on the same entry and is never answered.
     - hang
     - A store waits only on a store miss entry, and a replayed request that
       misses again takes a new miss entry.
     - not yet written
   * - R6
     - A global HFENCE.GVMA sweep passes set 0. A fill for the same VMID
       arrives two cycles later, passes the epoch check because the
       operation has not finished, installs behind the sweep and survives
       the acknowledgment.
     - data corruption
     - The receipt check counts the operation in progress from the cycle it
       starts. Array reads during an operation carry the epoch before it
       until the acknowledgment.
     - slice pipeline model (``make model``); slice test not yet written
   * - R7
     - With tagging on, a 1 GiB leaf straddles the end of the tag table. The
       first access falls outside the table and the whole 1 GiB is cached
       with mode off, including regions inside the table.
     - wrong tag mode
     - With tagging on, a page wider than 2 MiB always fills as the 2 MiB
       piece looked up.
     - not yet written
   * - R8
     - The L2-hit path had six registers, not five, giving a seven-cycle
       miss loop and about 3.43 fills per cycle against 3.5.
     - target miss
     - A hit's fill is registered at the end of S3 into the fill-link
       register, and the receive buffer is the only register on a link.
     - not yet written
   * - R9
     - A single-page global HFENCE.GVMA swept all 128 sets, because entries
       do not hold the guest-physical page, and took about 263 cycles
       against 48.
     - target miss
     - V = 1 way entries keep a VMID hash and a guest 1 GiB region hash in
       flops, and a GVMA with an address flash-clears the matches.
     - not yet written
   * - R10
     - The walk target needs at most three reads per walk, which holds only
       for a hugepage-backed guest with compact page tables.
     - target miss
     - The benchmark is defined with 2 MiB G-stage pages and page tables in
       one 64 MiB range. The all-4 KiB case is measured in the same test and
       its figure listed as a known issue.
     - not yet written
   * - R11
     - A sweep that takes every other S1 slot leaves lookups exactly half
       their slots, just under half their peak rate.
     - target miss
     - A sweep takes at most two of every five slots.
     - not yet written
   * - R12
     - Caching Bare translations made the way entry 131 bits.
     - area
     - A Bare entry compares its page number against its PPN field, so the
       way entry fits in two 64-bit RAM halves.
     - ``way_entry_t`` in the package is 128 bits; synthesis report not yet
       run
   * - S1
     - A tag summary read in flight returns after a tag-policy invalidation
       of another page of its region and refills the tag cache with the old
       uniform summary, which then serves the changed page.
     - wrong tag mode
     - Tag contexts and cached summaries are matched at 2 MiB region
       granularity. A matching context discards its outstanding response
       and reads again.
     - not yet written (tag engine not built)
   * - S2
     - A hardware A/D update of a guest PTE does not set G-stage D of the
       page-table page, so live migration misses the dirty table page.
     - data corruption
     - A VS-stage A/D update is a store to the table's guest-physical page.
       It needs G-stage W and sets G-stage D first, walking the G stage
       again when the cached leaf has D = 0.
     - not yet written (two-stage walks not built)
   * - S3
     - A store that hits D = 0 walks again and the new entry is installed
       beside the old one, so an AND-OR hit select can return a mix of two
       physical pages.
     - data corruption
     - Every install first removes other entries that match the same page
       and key, in the L1 CAM, the slice set and the superpage CAM.
     - not yet written
   * - S4
     - Two cores use one ASID for different address spaces, as the ISA
       allows, and receive each other's translations from the shared L2,
       its miss merging and the walk caches.
     - data corruption
     - ``CTRL.SHARED_IDS`` (reset 0) declares IDs cluster-wide. While it is
       0, shared entries, merges and walk-cache entries also match the
       core number, held in three spare bits of the way entry.
     - not yet written
   * - S5
     - A stream of single-page HFENCE.GVMA operations marks every walk of
       the VMID stale, restarting it before its first read returns, so no
       walk of the guest ever completes.
     - hang
     - After a walk has restarted four times, the shootdown controller
       holds its next operation until that walk has filled, or until a
       cycle limit expires so that stalled memory cannot block
       invalidations.
     - not yet written (shootdown controller not built)
   * - S6
     - With Svadu, a store to a copy-on-write page (W = 0, D = 0) sets D in
       the PTE before its own permission check fails.
     - wrong memory state
     - A store walk checks the store's permission in both stages before any
       D update. A merged store that is permitted but receives D = 0
       starts its own store walk.
     - not yet written
