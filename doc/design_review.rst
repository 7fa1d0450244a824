Design review
=============

The architecture was reviewed before design work began by reviewers who
worked concrete cases through it: operations that meet on the same state,
full queues, errors and resets in mid-operation, and the budgets. Each finding
below was shown with a failing case and changed the architecture. A second
reading of the architecture later added the cases S1 to S6. The last column names the
entries of ``make test`` and the proofs of ``make formal`` that cover each case, and the
runs outside both. The L1 cases named below are cases of the L1 testbench, which every
L1 entry without ``+TEST`` runs in one simulation: ``l1_seed1``, ``l1_seed2``,
``l1_seed3``, ``l1_dtlb16_slices1``, ``l1_dtlb64_slices2``, ``l1_waits8_dtlb32`` and
``l1_random_start``. The rows give ``l1_seed1`` for all of them.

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
     - ``l1_seed1`` (L1 case inv_kinds, SFENCE.VMA at the base of a 2 MiB leaf
       cached as 4 KiB pieces) and ``slice_inv_race``
       (address fences over 2 MiB, 64 KiB and 1 GiB leaves held as pieces, with
       another piece looked up after the acknowledgment). At the top level,
       ``sys_r1_gstage_fracture``, ``sys_r1_tag_fracture`` and
       ``sys_r1_1g_pieces``, and for 512 GiB leaves in either stage
       ``sys_terapage_vs`` and ``sys_terapage_g``, and in the slice
       ``slice_leaf512_guest`` (two-stage pieces of 512 GiB G-stage leaves).
       For the L1 CAM and the slice superpage array, the proofs
       ``l1_cam-clear`` and ``l2_super-clear`` (leaf-size match of every
       address fence), and for the way array ``l2_way-clear`` (filter-bit
       flash clear, set read and sweep, at a set count of four).
   * - R2
     - A fill with an old epoch reaches an L1 that has already applied an
       overlapping fence. It is not installed but still answers the waiting
       requests, so a load after the fence uses the freed page.
     - data corruption
     - A fill that fails the epoch check answers nobody. Its waiters go
       back to the parked queue and send the miss again.
     - ``l1_seed1`` (L1 case r2_stale_fill, a fill older than a completed fence,
       one more than the history behind, one 150 operations behind, one during
       the operation and one in its first cycle). At the top level,
       ``sys_r2_stale_fill`` (a fence 0 to 220 cycles after the walk read the
       moved leaf, with lookups checked from the acknowledgment on) and
       ``sys_leaf_tag_window`` (a global fence in every cycle from the leaf
       read until the fill reaches the core). Proofs ``l1_epoch-receipt`` (an
       older overlapping fill is refused, however many operations later),
       ``l1_front-glue`` (only a fill that passed the check installs) and
       ``l1_front-merge`` (a refused fill answers no waiter, without bound).
       In the slice, ``l2_way-receipt`` and ``l2_way-after`` (no walk result
       older than an operation that covers it installs once the operation has
       started, followed through eight later operations).
       The channel and epoch rules that these proofs assume are proved on
       the shootdown controller (``shootdown-channel``).
       ``core_front-bound_inv`` and ``core_front-matched_inv`` show that the
       waiters of a refused fill are still answered, within a bound counted
       from the last cycle with an operation on the channel.
   * - R3
     - A guest store hits an entry whose VS-stage check passes and whose
       G-stage W is 0. The slice answers the resulting miss from its array
       without a guest-physical address, and the store loops.
     - hang
     - Such a miss is marked walk-required and is never answered from the
       slice arrays. The walk supplies the guest-physical address.
     - ``top_guest_write_protect``, ``l1_seed1`` (L1 case walk_required),
       ``slice_random`` (walk-required phase)
   * - R4
     - Under Svade a load merged into a store walk that finds D = 0 receives
       the store's page fault. G-stage W = 0, X = 0 and refused D updates
       behave alike.
     - wrong trap
     - A walk returns its leaf with permissions, A/D state and any failure
       that only stores meet. Only faults every access meets are fault
       fills, and each waiter is checked on its own.
     - ``top_merged_outcomes`` (G-stage W = 0, G-stage X = 0 and a refused D
       update), ``top_svadu_svade`` (load, store and fetch on one page under
       Svade), ``walk_ad`` (store-only faults returned beside the leaf)
   * - R5
     - With Svadu a store waits on an L1 load miss entry, receives D = 0,
       misses again on the same entry and is never answered.
     - hang
     - A store waits only on a store miss entry, and a replayed request that
       misses again takes a new miss entry.
     - ``l1_seed1`` (L1 case r5_load_store, Svadu on Sv39 and Svade on Sv48,
       checks that the store sent its own miss before the load's fill),
       ``top_svadu_svade`` (load then store two cycles apart)
   * - R6
     - A global HFENCE.GVMA sweep passes set 0. A fill for the same VMID
       arrives two cycles later, passes the epoch check because the
       operation has not finished, installs behind the sweep and survives
       the acknowledgment.
     - data corruption
     - The receipt check counts the operation in progress from the cycle it
       starts. Array reads during an operation carry the epoch before it
       until the acknowledgment.
     - ``slice_inv_race`` (a fill presented at every offset from 4 cycles
       before to 14 cycles after the start of every operation kind). At 128
       sets these offsets meet only the first sets of a sweep, so
       ``slice_inv_race_4sets`` runs the same races at four sets, where a
       sweep reads four sets in about ten cycles at two reads in every five
       slots and the fill meets every sweep position. The slice pipeline
       model ``slice_pipeline`` of ``make model``, which runs outside
       ``make test``. The same rule in the L1 is proved by
       ``l1_epoch-receipt`` and ``l1_front-glue`` (no fill taken or installed
       in the first two cycles, the operation in the check from the second). In
       the slice, ``l2_way-receipt`` (a result older than the operation in
       progress is aborted at install) and ``l2_way-clear`` (nothing covered
       from before the operation is left in the way array at the
       acknowledgment, with fills racing the sweep at every position).
   * - R7
     - With tagging on, a 1 GiB leaf straddles the end of the tag table. The
       first access falls outside the table and the whole 1 GiB is cached
       with mode off, including regions inside the table.
     - wrong tag mode
     - With tagging on, a page wider than 2 MiB always fills as the 2 MiB
       piece looked up.
     - ``tag_r7_table_end`` (the tag engine alone, 1 GiB page across the table
       end with the first access outside). At the top level,
       ``sys_r7_table_end``.
   * - R8
     - The L2-hit path had six registers, not five, giving a seven-cycle
       miss loop and about 3.43 fills per cycle against 3.5.
     - target miss
     - A hit's fill is registered at the end of S3 into the fill-link
       register, and the receive buffer is the only register on a link.
     - ``top_bench_l2hit`` (asserts the unloaded latency, reports the fill rate
       and the median), ``slice_smoke`` (asserts the unloaded latency of the
       slice)
   * - R9
     - A single-page global HFENCE.GVMA swept all 128 sets, because entries
       do not hold the guest-physical page, and took about 263 cycles
       against 48.
     - target miss
     - V = 1 way entries keep a VMID hash and a guest 1 GiB region hash in
       flops, and a GVMA with an address flash-clears the matches.
     - ``slice_inv_race`` (HFENCE.GVMA with an address, cleared by the filter
       bits), ``top_smoke_unit`` (one global single-page SFENCE.VMA on an idle
       block, checked against 48 cycles), ``sys_bench_shootdown`` (SFENCE.VMA,
       HFENCE.VVMA and HFENCE.GVMA under the L2-hit workload).
   * - R10
     - The walk target needs at most three reads per walk, which holds only
       for a hugepage-backed guest with compact page tables.
     - target miss
     - The benchmark is defined with 2 MiB G-stage pages and page tables in
       one 64 MiB range. The all-4 KiB case is measured in the same test and
       its figure listed as a known issue.
     - ``sys_bench_walks`` (both readings, the strict one reported only)
   * - R11
     - A sweep that takes every other S1 slot leaves lookups exactly half
       their slots, just under half their peak rate.
     - target miss
     - A sweep takes at most two of every five slots.
     - ``slice_throughput`` (1 GiB tag-policy range in one slice under one
       lookup per cycle, checks 400 cycles and half the lookup rate),
       ``sys_bench_tag_policy`` (under the L2-hit workload).
   * - R12
     - Caching Bare translations made the way entry 131 bits.
     - area
     - A Bare entry compares its page number against its PPN field, so the
       way entry fits in two 64-bit RAM halves.
     - ``make synth``: a way entry is 125 bits, held in two
       fakeram7_128x64 macros per way, eight per slice and 32 in the top.
   * - S1
     - A tag summary read in flight returns after a tag-policy invalidation
       of another page of its region and refills the tag cache with the old
       uniform summary, which then serves the changed page.
     - wrong tag mode
     - Tag contexts and cached summaries are matched at 2 MiB region
       granularity. A matching context discards its outstanding response
       and reads again.
     - ``tag_s1_region_race``, also with the stale attribute property bound
       (``formal_sva_tag_s1``). The proof ``tag_engine-stale`` (unbounded)
       shows that a fill with attributes read before a tag-policy operation
       that covers it leaves the engine after the acknowledgment only with
       an older epoch.
   * - S2
     - A hardware A/D update of a guest PTE does not set G-stage D of the
       page-table page, so live migration misses the dirty table page.
     - data corruption
     - A VS-stage A/D update is a store to the table's guest-physical page.
       It needs G-stage W and sets G-stage D first, walking the G stage
       again when the cached leaf has D = 0.
     - ``walk_two_stage`` (a VS-stage A update to a table page without G-stage
       W takes a guest-page fault), ``sys_s2_gstage_dirty`` (G-stage D set on
       the table page by a guest store).
   * - S3
     - A store that hits D = 0 walks again and the new entry is installed
       beside the old one, so an AND-OR hit select can return a mix of two
       physical pages.
     - data corruption
     - Every install first removes other entries that match the same page
       and key, in the L1 CAM, the slice set and the superpage CAM. A
       superpage install also clears the way entries whose filter bits name
       the same leaf region.
     - ``slice_smoke`` (a store walk after D = 0 replaces the old entry),
       ``l1_seed1`` (L1 case r5_load_store, load and store fills installed
       back to back), ``top_svadu_svade``, ``sys_s3_remap_d0`` (remap without a fence,
       then a store on D = 0), ``sys_s3_superpage_over_pieces`` (a 2 MiB
       install over 4 KiB pieces of the same leaf). Assertions in the L1 CAM and the slice check
       that no lookup meets two entries. ``iface_super_pieces`` and
       ``iface_super_pieces_shared`` install a 2 MiB leaf over a global 4 KiB
       piece of a different leaf, which a fence by ASID leaves in place, and
       fail on the slice assertion, so the fix does not cover that case.
       They are known failing tests.
   * - S4
     - Two cores use one ASID for different address spaces, as the ISA
       allows, and receive each other's translations from the shared L2,
       its miss merging and the walk caches.
     - data corruption
     - ``CTRL.SHARED_IDS`` (reset 0) declares IDs cluster-wide. While it is
       0, shared entries, merges and walk-cache entries also match the
       core number, held in three spare bits of the way entry.
     - ``slice_merge`` (private IDs keep the cores apart), ``slice_random``
       (private-ID phases), ``sys_s4_private_ids`` (two cores, one ASID, two
       page tables).
   * - S5
     - A stream of single-page HFENCE.GVMA operations marks every walk of
       the VMID stale, restarting it before its first read returns, so no
       walk of the guest ever completes.
     - hang
     - After a walk has restarted four times, or an L1 miss entry or a
       waiting lookup has waited 8,192 cycles, the shootdown controller
       holds its next operation until every waiter that was starving when
       the hold began is answered. The hold has no cycle limit, and a waiter
       that would reach the mark during a hold stays one short of it, so
       holds end and alternate with operations. An earlier 4,096-cycle limit
       let an operation undo a lookup whose queue took longer to clear.
     - ``shootdown_starve``, ``shootdown_starve_c2s4q1`` (hold, release, a
       hold past 10,000 cycles, a barrier and a reset during a hold, with the
       flag driven by the testbench), ``walk_starving`` (the walk scheduler's
       flag after four restarts), ``l1_starving`` (the miss-entry flag, and a
       miss held one short of the mark during a hold), ``shootdown-channel``
       (the hold rules), ``slice_pending_fair`` (walk requests taken from
       pending miss entries round robin), and at the top
       level ``sys_s5_gvma_stream`` (two cores
       stream single-page HFENCE.GVMA operations while a third core walks in
       the same VMID). The proofs ``walk_bound-progress_inv`` and
       ``walk_bound-latency_inv`` show the walker's side of the hold: once no
       further operation arrives, every walk pushes its result within a
       bound of the last acknowledgment. ``core_front-bound_inv`` shows the
       same for every lookup of a core, counted from the last cycle with an
       operation on the channel. Operations that only delay a walk never
       raise the flag. For those the step grant bounds the wait of every
       ready walk (``walk_grant_ops`` streams fences at the highest rate that
       mark no walk or restart the oldest one, and ``walk_bound-grant_inv``
       proves the bound in every cycle).
   * - S6
     - With Svadu, a store to a copy-on-write page (W = 0, D = 0) sets D in
       the PTE before its own permission check fails.
     - wrong memory state
     - A store walk checks the store's permission in both stages before any
       D update. A merged store that is permitted but receives D = 0
       starts its own store walk.
     - ``walk_ad`` (stores to a read-only and to a supervisor page leave D
       clear and issue no AtomicCompare), ``sys_s6_cow_store``. The proof
       ``walk_store-dirty`` (unbounded, and ``walk_store-dirty_inv`` with
       walks restarted by invalidations) shows that every store walk result
       faults, refuses the store or has D set in every stage it uses, and
       ``core_front-bound`` and ``core_front-matched`` show that the refused
       store is answered within the bound, for stores of any privilege and
       SUM. The L1 miss entries and the slice let a store join only a walk
       that sets D wherever the leaf allows it (``l1_store_priv`` and
       ``l1_store_priv_rounds`` at the L1, ``slice_store_priv``).
