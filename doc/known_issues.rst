Known issues
============

This list holds every failing test, missed or unmeasured target, feature not
yet built and known weakness. Each line gives the reason. Work may land with
entries here, but a release has all its features and no known data
corruption or hang.

Features and checks not yet built
---------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Layout of the whole top at the default configuration
     - Only the smallest tested configuration (one core, one slice, four
       walkers, 16 DTLB entries, about 302,000 cells after synthesis) is
       laid out whole. At the default size (about 1.57 million cells) the
       paths between eight core front ends, four slices and the crossbar are timed only by the
       synthesis estimate, and each unit's layout assumes the 25 ps
       inter-unit skew allowance that the README states.
   * - Proof chain from a lookup to its answer
     - Every step of the chain in "Chain from a lookup to its answer" of the
       formal proofs document is proved at the harness sizes (one slice, two
       request links, two walk and two tag contexts, four waiting entries),
       with fill links that stall for up to S = 6 cycles and the walk side's
       full time, the walk scheduler with a stalled result port followed by
       the tag engine (W = 89,664 and R = 44,579 at N = 2, W = 116,288 and R
       = 57,826 at N = 15). A slice miss that is never parked is then filled
       within 178,906 or 232,024 cycles of its pop and every miss within
       1,610,317 or 2,088,379 (``slice-bound_tag15``, ``slice-park_tag15``
       and their ``_tag2`` forms), and the front end answers every lookup
       within 150,367,970 cycles at P = 34 and F = 2,088,379
       (``core_front-matched_park_tag15``). The chain is still open in these
       places:

       * The pop of a request link while a miss is parked, with fill links
         that stall, is proved only at W = 2 (P = 1,227,
         ``slice-link_any_stall``) and W = 2,279 with R = 0 (P = 5,781,
         ``slice-link_any_walk2``). The tasks at N = 15 and with refused walk
         requests (``slice-link_any_walk15``, ``_refuse2``, ``_refuse15``)
         were not run to an end, and none at the tag engine's figures. The
         front-end tasks at the parked figures use P = 34, the pop bound
         while nothing is parked, and no front-end task runs at P = 5,781.
         With fill links that never stall, ``slice-link_any`` proves P = 135
         in every cycle. The helper invariants of the stalled-link tasks
         (owed fills, quiet runs) are not written as assertions in
         simulation, and only the pop bound itself is
         (``alp_l2_slice_link_any_pop_in_time``, in the slice test rounds
         whose fill links never stall).
       * The pop bound while nothing is parked (``slice-link_stall``, P = 34)
         is proved at W = 2 and R = 0 only.
       * The slice tasks assume S = 6, which the front end proves at four
         waiting entries and one slice. At the default sixteen waiting
         entries and four slices the front end proves S = 21 (25 with
         invalidations on, ``core_front-hold_s4_w16``,
         ``core_front-hold_inv_s4_w16``), and no slice task runs at that
         figure.
       * The slice, the tag engine and the walk scheduler assume each
         other's figures (the slice holds a fill for at most 30 cycles, the
         engine refuses a result for at most 88 or 114, the walk side answers
         within W). Each figure is proved under the others, and the loop is
         closed by reasoning.
       * A parked miss has no proved bound with invalidations on, and the
         front-end bound at the default sixteen waiting entries
         (``core_front-matched_inv_w16``) failed its induction, so the quiet
         time Q of the interface's lookup bound is not proved at the default
         size.
       * The round-robin pending pick is proved on the miss entry unit alone
         (``l2_miss-fair``, ``l2_miss-time``), and its cycle bound only at R =
         0, 1,139 and 1,906.

       The top-level tests ``sys_park_fill_busy``, ``sys_slow_walk_ops``,
       ``sys_slice_fan_in`` and ``sys_store_priv_park`` exercise these cases
       at the default size and check every lookup against the interface's
       lookup bound.
   * - Front-end bound for every slice figure
     - ``core_front-figures`` lets the solver choose ``P`` and ``F`` and was
       not decided in 600 s (Bitwuzla) or 2,700 s (Yices, smaller ranges),
       nor in 1,500 s with ``P`` held at 34. The bound is therefore proved
       at the figures that the tasks set, which are every ``F`` that a slice
       task proves (2,363 to 2,088,379 at ``P`` = 34, and 463 at ``P`` =
       135). A new slice figure needs its own run.
   * - Bounds under invalidations count from the last operation
     - The front-end bound with invalidations on (``core_front-bound_inv``,
       ``core_front-matched_inv``, ``core_front-link_inv``) counts from the
       later of the lookup's acceptance and the last cycle in which any
       operation was on the channel. The slice and walk bounds with
       invalidations on count from the completion or acknowledgment of the
       last operation. Only the walk request bound counts from acceptance
       while operations keep arriving, under the shootdown controller's
       starving hold (``walk_bound-progress_hold``,
       ``walk_bound-latency_hold``). No proof bounds a lookup while
       operations keep arriving, which the interface specification's lookup
       bound under operation streams covers in simulation
       (``sys_walk_op_stream``, ``sys_slow_walk_ops``). The
       front-end proof assumes that a fill naming a miss entry allocated since
       the last operation carries the epoch counter. ``slice_epoch-fill``
       and ``slice_epoch-fill_stall`` prove this on the slice for misses
       popped after the channel had been idle for a whole cycle, with fill
       links that stall for up to 6 cycles and a walk side that answers
       within four cycles. That
       such a miss entry is popped only after a whole idle cycle, and that
       the fill link passes fills unchanged, is read from the RTL.
       ``walk_store-dirty_inv`` proves the store
       walk rule with invalidations on. A replay from a stale copy is
       exercised only in simulation.
   * - Walk bounds at other memory latencies and with stalled ports
     - The whole-walk bounds are proved at memory latencies of 2 and 15
       cycles, with ready ports and, with invalidations off, with a result
       port that stalls for up to 6 cycles and a memory-request port that
       stalls for up to 6 (``walk_bound-progress_stall``,
       ``walk_bound-latency_stall``), and at the tag engine's refusal
       bounds of 88 and 114 cycles (``walk_bound-progress_stall_tag``,
       ``walk_bound-latency_stall_tag``). Those proofs are written for two
       contexts. The memory port is proved to keep to the stall of 6 cycles
       only under the environment of ``mem_port-bound`` at its reduced port
       (``mem_port-refusal``), and to refuse for at most one cycle while its
       check queue has a place for every source, as at the shipped port
       sizes with two walk and two tag contexts (``mem_port-refusal_full``).
       With four sources per requester and the slower answers of
       ``mem_port-ids`` the figure is 9 cycles (``mem_port-refusal_ids``),
       and the walk unit test at sixteen contexts saw a refusal of 37
       cycles. In the walk unit tests at two contexts the result queue never
       filled and the memory port never stalled, so the simulation forms do
       not reach those cases. With invalidations on and ready ports, the
       bound from acceptance is proved only under the shootdown controller's
       starving hold, with the network's register read from the RTL
       (``walk_bound-progress_hold``, ``walk_bound-latency_hold``), and its
       figures are loose (68,295 and 114,315 cycles). With invalidations on
       and stalled ports the walk bounds are proved counted from the last
       acknowledgment (``walk_bound-progress_stall_inv``,
       ``walk_bound-latency_stall_inv`` and their ``_tag`` forms). The bound
       from acceptance under the hold is proved with ports stalling for up
       to 6 cycles (``walk_bound-progress_hold_stall``,
       ``walk_bound-latency_hold_stall``, 313,235 and 359,255 cycles), which
       take 13 and 15 minutes and are not part of ``make formal``, and not at
       the tag engine's refusal bounds. Counted in every cycle under operations at
       the highest rate, the 9-cycle grant bound is proved without a depth
       limit with ready ports (``walk_bound-grant_inv``), and with stalled
       ports to 20 cycles only (``walk_sched-safety``). The wait of a
       refused walk request for a free context is proved for one and two
       slices at two contexts (``walk_bound-progress_slices``), and the
       figure for more contexts or slices is reasoning.
   * - Bounded proofs
     - The slice receipt check is proved through eight later operations,
       beyond which the drop of a too-old item is read from the RTL.
   * - Proof assumptions not proved on the neighbour
     - The top level wiring one broadcast to every target is structural and
       not proved. Fence addresses of translated regimes are assumed to be
       sign-extended, and items are assumed to trail the epoch counter by at
       most 126 epochs. The slice invalidation proofs assume that miss entry
       keys hold only what the links send. The stale tag attribute proof
       rests on the memory port answering only reads it took, which
       ``mem_port-responses`` proves without bound at four AXI IDs and a
       check queue of four.
   * - Cover points reached only in unit tests
     - ``make coverage`` measured 98.0% of lines and 97.4% of branches and
       hit all 129 cover points. Two walk cover points, a non-canonical
       VS-stage address and a Bare address beyond the physical range, are
       hit only by the walk unit tests, because the L1 answers such a lookup
       with its fault before any walk. All 32 AXI IDs cannot be held at the
       default size, so ``cp_all_ids_out`` is hit in an eight-ID top-level
       build (``top_axi_ids8``).
   * - Walk contexts in flops
     - The sixteen walk contexts (about 750 bits each) stay in registers.
       Up to three contexts are written in one cycle and an invalidation
       compares all sixteen in its first cycle, so a single-port RAM macro
       cannot hold them. Every other array over 4,096 bits that is not a
       CAM is behind the RAM wrapper.
   * - Gate-level test at one size, without timing
     - ``make gls`` simulates the synthesized top at one core, one slice,
       four walkers and 16 DTLB entries, with cell models that have no
       delays. The default configuration (about 1.57 million cells) and the
       routed netlists are not simulated, and the timing of the netlist is
       left to the static timing of ``make pnr``.

Failing tests
-------------

These are listed in ``dv/known_failing.txt`` and do not fail ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``isa_amo_order``
     - For an AMO that the VS stage refuses over a G stage that refuses the
       write, QEMU reports the guest-page fault of the final address. The ISA
       orders the VS-stage page fault first, which the design reports.
   * - ``isa_mxr_tables``
     - QEMU applies ``mstatus.MXR`` to the G-stage check of implicit VS
       page-table reads. The design does not (see the deviation below).
   * - ``isa_table_no_write``
     - QEMU updates VS-stage A and D through a G-stage page without W. The
       implicit write needs G-stage W and faults in the design.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - L2 hits: 3.5 fills per cycle, median latency 8 cycles or less
     - Met: 3.52 fills per cycle while all eight cores send misses and a
       median of 6 cycles (``top_bench_l2hit`` in ``make test``). The
       margin is thin, and the figure moves with the benchmark's random
       stimulus: the same RTL gave 3.63 under a testbench build that drew
       its random numbers in another order.
   * - Walks: one fill every 20 cycles under the Sv48x4 benchmark
     - Met with ASIDs and VMIDs shared across cores: one fill every 17.7
       to 18.2 cycles, 3.99 to 4.00 memory reads per walk. With per-core
       IDs (``CTRL.SHARED_IDS`` = 0, the reset value) every walk-cache
       entry matches only the core that walked it, eight copies of the
       upper levels do not fit, and the same guest gives one fill every
       27.1 to 28.3 cycles, 5.66 to 5.76 reads per walk (missed, reported).
       The strictest reading, 4 KiB pages in both stages with page tables
       spread over the footprint, gives one fill every 62.3 to 67.1
       cycles, 12.03 to 12.37 reads per walk (missed, reported). The
       figures move with the benchmark's random pages; each is the range
       over seeds 1 to 16 of ``sys_bench_walks`` (``make test`` runs seed
       1, and the other seeds ran the same line with only its seed
       changed). A VS-stage read of a two-stage walk takes one
       step-pipeline pass less than other reads, and no step is taken
       straight from the R beat.
   * - Single-page global shootdown acknowledged within 48 cycles
     - Met: SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA within 12 cycles under
       the L2-hit workload (``sys_bench_shootdown``).
   * - 1 GiB tag-policy invalidation within 400 cycles, lookups at half peak
     - Met: finished within 325 cycles while slice lookups kept 0.67 of
       their workload rate (``sys_bench_tag_policy``).
   * - 384 MHz on ASAP7
     - Met in synthesis, by the synthesis tool's layout estimate: +7 ps for
       the whole top, and every unit met alone (``make synth``). With an
       ideal clock and wires by fan-out only, before any buffering, the top
       shows -305 ps, the slice -157 ps and the core front end -104 ps.
       Layout must buffer these wide nets. The estimate takes the clock
       behind each clock gate as ideal like the rest, so the delay of the
       gate is left to the clock tree of the layout. Hold is not timed
       before layout. In layout (``make pnr``, figures in the README) all
       nine units meet setup and hold at both corners after routing, with
       the least setup slack +115.5 ps (tag engine, WC) and the least hold
       slack +3.6 ps (crossbar, BC). The whole top at the smallest tested
       configuration, laid out as one block, meets setup by +374.7 ps and
       hold by +17.3 ps, and its paths between units by at least +491.1 ps
       and +17.3 ps.

Deviations from the ISA
-----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - ``mstatus.MXR`` does not apply to the G-stage check of implicit
       VS-stage page-table reads
     - Follows the ISA reference simulator, where the ISA text leaves room
       for either reading. QEMU applies it (``isa_mxr_tables``).

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Area
     - The whole top is about 1.57 million cells, 268,355 um2 of cells and
       386,582 flops (``make synth``). Synthesis gates the clock of 94% of
       the flops. Of the 22,020 flops without a gate, 5,890 have an enable
       that fewer than four bits share and keep a hold multiplexer, and the
       rest have no enable, such as pipeline registers written every cycle.
       The eight core front ends are 59% of the cells, most of it the DTLB
       CAM compared for two lookups a cycle.
   * - CI run time
     - The aim is half an hour for ``.ci/run`` on an eight-core machine with
       23 GB (missed). The coverage runner translates and compiles each build
       in two steps, in eight compile units of each kind, runs the tests of a
       build as soon as it is compiled, and takes no job slot. Its builds and
       runs are held to the memory that the slots leave (1.25 GB kept for
       each slot, 4 GB for a translation, 3.5 GB for a compile job, 1 GB for
       a run) and to ``JOBS`` runs, and ``make ci`` runs the proofs at nice
       10, longest first. No proof, test or mutant was taken out. The last
       full run, on a clean clone of commit 573f5a9 with an empty
       ``HOME``, passed in 36 minutes 56 seconds with 119 proofs, 34 mutants
       and 366 tests, 6 minutes 56 seconds over the aim. It ran alone on the
       machine, with the Debian packages already installed.
   * - ``make synth`` memory and time
     - The whole top needs about 13 GB (a peak of 12,739 MB by the synthesis
       tool's report) and took 5.2 minutes on four threads, on a machine
       shared with other work. Run it with no other job holding more than
       half of the machine's memory.
   * - Proof run times
     - Under heavy load, ``walk_sched-safety`` has hit its limit. The walk
       proofs take about one to four minutes each at a load average near 30
       (``doc/formal.rst``), and ``slice-link`` took 607 s at a load average
       of about 30.
   * - Stale copy marking may lie outside the L1 proof harness
     - ``l1_front-merge`` proves ``l1_copy_marked`` without bound, and its
       induction fails when the marking is removed from a scratch copy of
       the RTL. No trace from reset to that failure was found, though: BMC
       to 13 cycles finds none, and a PDR run on the faulty copy did not
       finish. With two entries per TLB and four waiting requests the
       harness may never hold a copy through an operation's sweep, and then
       the marking is checked only in simulation (``l1_copy_stale_refill``
       fails with the same fault). Found while checking the proof against
       faults.
   * - The memory port harness withholds some B beats
     - The harness counts W beats in three bits and allows the B of an
       atomic only while at most two later atomics have sent their W. With
       two atomic slots, the B of an atomic that waits while the other slot
       completes atomics is therefore withheld until the count wraps, and the
       memory port proofs do not cover that order. The latency rule forces
       most B beats before it arises. Found by reading the harness.
   * - Held fills with several slices or more waiting entries
     - The held-fill bound is proved at one, two and four slices and at four
       and sixteen waiting entries (``doc/formal.rst``, "Held fills with
       several slices"). At the default configuration a fill link lacks a
       credit for at most 21 cycles in a row, or 25 with invalidations on.
       The slice proofs with stalled fill links still assume 6, the figure
       of one slice and four waiting entries, and have not been run at 21
       or 25. The argument needs at most four slices, one for each fill copy
       of a TLB. A fill that waits at the head of the round robin also keeps
       back fills of other slices that name only the other TLB, which costs
       throughput under mixed data and instruction misses. The L2-hit
       benchmark has data misses only and is unchanged by it (3.52 fills per
       cycle, median 6 cycles, ``top_bench_l2hit``).
   * - The tag engine has no refusal path for stale leaves
     - A leaf that an invalidation overlaps after it leaves the walker is
       forwarded with its old epoch and dropped by the slice, which then
       repeats the walk. This is correct but costs a walk.
   * - A tag-policy invalidation restarts every busy walk
     - Correct but conservative. It costs walks under frequent tag-policy
       changes.
   * - Protocol models leave out epoch wrap-around and fairness
     - The message model uses absolute epochs with at most five operations,
       and its liveness check has no fairness assumption. The pipeline model
       has one core and one operation.
   * - The L1 relies on the slice never dropping a miss
     - A miss carries no translation and the slice never drops one, but an
       L1 request would hang if it did.
   * - Store walks chosen by privilege and SUM
     - A store joins an L1 or slice miss entry only if the entry's walk sets
       D wherever the leaf allows the joining store. The leaf is not known at
       that point, so some pairs walk twice where one walk would have
       served. In ``slice_store_priv`` a U-mode store followed by an S-mode
       store with SUM set takes 2 walks on a U page, where 1 would have
       served. Before the rule, 6 of its 13 rounds answered an allowed
       store with D clear, and that store walked again after its answer.
   * - Shared IDs and memory types on guest page-table pages
     - Misses whose ``ADUE`` or ``PBMTE`` bits differ never share a walk,
       and a cached memory type answers only lookups with Svpbmt on in
       every stage (``sys_shared_adue``, ``sys_shared_pbmte`` and
       ``sys_shared_pbmte_guest``). Cached two-stage translations and the
       VS-stage and G leaf walk caches do not record the memory type of the
       VS-stage page-table pages that their walk read, though. With
       ``CTRL.SHARED_IDS`` set, a core with ``menvcfg.PBMTE`` clear could
       therefore use a translation whose table read would have faulted for
       it, if the hypervisor gives the guest's page-table pages a PBMT other
       than 0. The interface specification forbids that combination, and the
       block does not check it. Found by reading the design, not seen in a
       test.
   * - Superpage beside pieces of a smaller leaf
     - A superpage install clears the way entries whose filter bits name
       the same leaf, or a larger older one. After a page-table change that
       no fence has covered yet, a 4 KiB or 64 KiB piece of an older,
       smaller leaf can stay beside the new superpage, and both match one
       lookup. The slice then answers from exactly one of them (a
       forwarded install first, then the superpage, then the lowest way),
       never a mix, and ``alp_l2_slice_one_answer`` checks this. The L1
       removes every overlapping entry when it installs a fill, so an L1
       never holds both, and the walk caches take the first match.
       ``sys_superpage_over_leaf`` builds the case, sees 8 of 8 fetches
       meet both entries in the slice and all answered from the superpage,
       and the old single-match assertion fired there. Both translations
       are allowed until the fence, so this is not a corruption.
   * - Random ISA images avoid QEMU's known differences
     - The random images turn three kinds of access into others (a
       two-stage AMO meeting VS D = 0 over a faulting final G stage becomes a
       load, a two-stage AMO refused by the VS stage becomes a store, and VS
       table pages keep G-stage R and W). Each image log counts them, and the
       directed images cover them. The ``isa_vs_dirty`` image also keeps D
       set in the G-stage leaf of a VS table page, because QEMU translates
       the walk's own store to a VS PTE as a load in the G stage and never
       sets that D bit (the difference ``isa_table_no_write`` shows).
   * - Random ISA images beyond the listed seeds can meet that difference
     - Of 40 seeds of the random image tried by hand, seed 22 fails: a fetch
       whose VS-stage A update goes through a table page with G-stage D = 0,
       which the model sets and QEMU does not. The listed seeds 1 to 6 pass.
       The random images do not yet keep G-stage D set on VS table pages.
   * - QEMU and ``mstatus.MPV``
     - QEMU 10.0 ignores M-mode writes of ``mstatus.MPV``, so the agreement
       runtime enters VS-mode and VU-mode through SRET from HS-mode.
   * - Random start state at time zero
     - Under a random start state the simulator sees no falling reset edge
       at time zero, so the flops clear at the first clock edge of a test.
       The reset checks skip that edge, and the slice and shootdown
       testbenches pulse their first reset.
   * - Fences wait behind a starving miss
     - An L1 miss entry, a waiting lookup or a walk that is starving holds
       the next shootdown operation until every waiter that was starving
       when the hold began is answered, without a time limit. A fence can
       therefore wait up to the quiet time of the workload, plus 64 cycles,
       for each operation ahead of it and for its own, as the interface
       specification states. Under the walk benchmark a waiting lookup can
       pass the mark without fences (12,414 cycles seen), and a fence sent
       then waits for it. The mark is above the longest miss wait seen under
       the walk benchmark, not derived from a worst case.
   * - Stalled memory holds invalidations
     - A hold has no time limit, so while a waiter starves, memory that
       stops answering keeps the next operation waiting until it answers.
       The earlier 4,096-cycle limit let operations go on in that case, but
       it also let an operation undo a lookup whose queue took longer than
       the limit to clear, which left that lookup without a bound. Memory
       must answer every access for any of the bounds to hold.
   * - Quiet time not proved at the default size
     - The lookup and fence bounds of the interface specification rest on
       the quiet time Q. The formal proofs give it only at their small size,
       and not for a miss that is parked in the slice, so at the default size
       it is argued, not proved. The system tests check the Q that their
       figures assume against the longest wait after the last operation that
       they see: 4,096 cycles at 80-cycle memory (``sys_walk_op_stream``,
       ``sys_s5_gvma_stream``), 8,192 cycles at 1,800-cycle memory
       (``sys_fence_spin``), 16,384 cycles for the parked-miss streams
       against 250 to 400-cycle memory, and 20,480 cycles with four walk
       contexts (``sys_park_stream_fence_all_c8s1w4d48``).
       Each figure was set above the longest wait seen, so it describes the
       workload and is not derived. The front-end bound with invalidations on
       was run at the default sixteen waiting entries with the slice figures
       of ``core_front-matched_inv`` (``core_front-matched_inv_w16``, depth
       3). It passed its base case, but its induction failed at
       ``helper_blocked`` after 12 minutes of solver time. Whether it needs
       more depth, another helper assertion or a change in the design was
       not found out, so the task is not part of ``make formal``. The
       harness formula gives a ``QuietBound`` of 63,494 cycles at that size.
       The held-fill part of the argument is proved there
       (``core_front-hold_inv_s4_w16``). Before the slice took pending miss
       entries round robin, ``slice_pending_fair`` saw a miss wait for 638
       walk requests of other entries under a slow walk side.
   * - Hold buffers on unit ports
     - The layout budgets launch inputs from the unit's earliest flop less
       25 ps and capture outputs at its latest flop plus 25 ps. Ports that
       meet a flop directly are padded for the spread of the unit's own tree
       plus the allowance: about 112,000 buffers on the crossbar, against
       146,473 at the clock-tree step alone when the budgets counted from the
       ideal edge.
   * - Port budgets and clock insertion delay
     - Each unit assumes that its neighbours' flops lie within its own
       spread of insertion delays, widened by 25 ps. No layout of the top at
       the default size confirms this. One set of constraints serves both
       corners, so the budgets count from reference flop pins rather than
       from a virtual clock latency, which would be one figure for both.
   * - RAM macro corners
     - ``fakeram7_128x64`` has one timing view, at 0.7 V and 25 C, which both
       layout corners use. Paths into and out of the slice and walk
       scheduler macros are therefore not timed at the slow or the fast
       corner.
   * - Fast-corner arcs of XOR2x2 and XNOR2x2
     - The fast-corner library gives these cells a non-unate arc from each
       input that the slow-corner library, to which the netlist is linked,
       lacks. Layout timing passes that arc by at the fast corner and keeps
       the positive and negative unate arcs of both libraries.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 34 deliberate test bugs,
each applied only to a copy of the tree. Rows M05, M21 and M22 left the table
because their lines are gone (the L1 store merge now applies the store-class
rule, the walk-cache install was registered, and the level-3 leaf fault was
removed for 512 GiB pages). M31 and M32 were drawn in place of M21 and M22,
and M33 in place of M05, from the data lines of the L1 files, so that the
table keeps 16 control and 14 data rows. M23 is waived as equivalent, with
its reason in the table: it reads one entry past the end of an array, which
changes nothing that can be observed.

M34 to M36 were added by hand for the order of the VS-stage D update of a
two-stage store, and M37 for the L1 key compare of address bits 55:50. They
are not drawn, and the drawn 30 keep their 16 control and 14 data rows.
