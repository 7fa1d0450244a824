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
   * - Layout (``make pnr``)
     - Not run. The whole top is about 2.15 million cells, so layout will have
       to run unit by unit or at reduced sizes. Timing so far is the
       synthesis estimate only.
   * - Slice miss bound for parked misses, and the front-end bound's slice side
     - ``slice-bound`` proves that a slice miss that is never parked is
       filled within 44 cycles of its pop. A miss that is parked has no
       proved bound, because the order invariant of the parked queue has not
       been written. The core front-end bound assumes a fill for every miss
       within that figure (S3 in ``doc/formal.rst``), a request link that is
       ready in every cycle (S4) and store fills with D set in both stages
       (S5). The slice meets only weaker forms: it pops a waiting miss within
       16 cycles while no miss is parked (``slice-link``), and a store fill
       faults, refuses the store or has D set in every stage that its regime
       uses (``slice-dirty``). A store that the leaf refuses gets a fill with
       D clear and no fault, which the front end answers with a page fault,
       so the front-end bound does not cover it. The assumption of
       ``slice-dirty`` on store walk results is not proved on the walk
       scheduler.
   * - Proofs with invalidations off
     - The front-end, slice and walk bounds and the slice merge proof run
       with invalidations off, because a refused fill or a marked walk
       repeats its work. Merging and the fill of every miss under fences are
       checked in simulation only (``formal_sva_slice_fence``,
       ``formal_sva_slice_r2``).
   * - Walk bounds at other memory latencies and with stalled ports
     - The whole-walk bounds are proved at memory latencies of 2 and 15
       cycles, with the result and memory-request ports always ready. With
       ready stalls and invalidations the step grant bound is proved to a
       depth of 20 cycles only (``walk_sched-safety``). The wait of a walk
       request for a free context is not bounded by a proof.
   * - Bounded proofs
     - ``l1_front-merge`` (merged L1 waiters read one unchanged copy, a
       refused fill answers nobody) is bounded at 8 cycles. The slice receipt
       check is proved through eight later operations, beyond which the drop
       of a too-old item is read from the RTL.
   * - Proof assumptions not proved on the neighbour
     - The top level wiring one broadcast to every target is structural and
       not proved. Fence addresses of translated regimes are assumed to be
       sign-extended, and items are assumed to trail the epoch counter by at
       most 126 epochs. The slice invalidation proofs assume that miss entry
       keys hold only what the links send. The stale tag attribute proof
       rests on the memory port answering only reads it took, which
       ``mem_port-responses`` proves to 15 cycles.
   * - Cover points reached only in unit tests
     - ``make coverage`` measured 97.9% of lines and 97.4% of branches and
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
   * - Equivalence of the routed crossbar
     - ``make equiv`` proved the routed netlists of eight units. The layout
       of ``alp_xbar`` had not finished, so its routed netlist was not
       checked. Its synthesized netlist is proved equivalent.
   * - Gate-level test at one size, without timing
     - ``make gls`` simulates the synthesized top at one core, one slice,
       four walkers and 16 DTLB entries, with cell models that have no
       delays. The default configuration (about 2.15 million cells) and the
       routed netlists are not simulated, and the timing of the netlist is
       left to the static timing of ``make pnr``.

Failing tests
-------------

These are listed in ``dv/known_failing.txt`` and do not fail ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``isa_vs_dirty``
     - QEMU sets the VS-stage D bit before the G-stage check of the final
       guest-physical address, so a store that takes a guest-page fault
       leaves D set. The model sets D only when both stages allow the store.
   * - ``isa_vs_dirty_refused``
     - A refused VS-stage D update on a page whose final G stage also
       refuses the store. QEMU reports the access fault, the design the
       guest-page fault (see the deviation below).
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
     - Met: 3.58 fills per cycle while all eight cores send misses and a
       median of 6 cycles (``top_bench_l2hit`` in ``make test``).
   * - Walks: one fill every 20 cycles under the Sv48x4 benchmark
     - Met with ASIDs and VMIDs shared across cores: one fill every 18.0
       cycles, 4.00 memory reads per walk (``sys_bench_walks``). With
       per-core IDs (``CTRL.SHARED_IDS`` = 0, the reset value) every
       walk-cache entry matches only the core that walked it, eight copies
       of the upper levels do not fit, and the same guest gives one fill
       every 27.6 cycles (missed, reported). The strictest reading, 4 KiB
       pages in both stages with page tables spread over the footprint,
       gives one fill every 63.4 cycles (missed, reported). The per-read
       overhead was cut by one step-pipeline pass for VS-stage reads of
       two-stage walks; taking the next step straight from the R beat was
       not done.
   * - Single-page global shootdown acknowledged within 48 cycles
     - Met: SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA within 12 cycles under
       the L2-hit workload (``sys_bench_shootdown``).
   * - 1 GiB tag-policy invalidation within 400 cycles, lookups at half peak
     - Met: finished within 323 cycles while slice lookups kept 0.64 of
       their workload rate (``sys_bench_tag_policy``).
   * - 384 MHz on ASAP7
     - Met in synthesis only, by the synthesis tool's layout estimate: +138
       ps for the whole top and every unit met alone (``make synth``). With an
       ideal clock and wires by fan-out only, before any buffering, the top
       shows -239 ps, the core front end -112 ps (the fill path, which is the
       L2-hit loop) and the slice -9 ps. Layout must buffer these wide nets,
       and no layout timing exists.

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
   * - A VS-stage D update that is refused or meets an AXI error, on a page
       whose final G-stage check would also fault, reports the guest-page
       fault
     - The walk sets VS-stage D only after the final G stage allows the
       store, so the G-stage fault is found first. The ISA reference
       simulator and QEMU report the access fault (``isa_vs_dirty_refused``).

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Area
     - The whole top is about 2.15 million cells and 387,000 flops
       (``make synth``). Much of it is one hold multiplexer per stored bit,
       because the cell library has no enable flop and the design has no
       clock-gate wrapper. The eight core front ends are 57% of the cells,
       and a third of each is the 48-entry DTLB CAM compared for two lookups
       a cycle. Since the first run the core front end was cut by 14% and
       the walk scheduler by 12% in cells, and the slice by 19% before its
       RAM macros.
   * - CI run time
     - ``.ci/run`` took 47 minutes on an otherwise idle eight-core machine,
       against an aim of half an hour. The 38 proofs take about 28 minutes
       of it with four in parallel, the four bounded single-walk proofs
       being the longest.
   * - ``make synth`` memory and time
     - The whole top takes 15 to 30 minutes and up to 9.3 GB. Run it with
       nothing else holding the machine's memory.
   * - Proof run times
     - Under heavy load, ``mem_port-responses`` and ``walk_sched-safety``
       have hit their limits. The four bounded single-walk proofs take 3 to
       11 minutes each, so ``make formal`` exceeds 10 minutes.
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
   * - Stores of different privilege merged into one slice miss entry
     - The slice miss key leaves out the privilege and SUM of a store. A
       store that the leaf allows can join an entry walked for one that it
       refuses, take a fill with D clear and miss again, which costs a walk.
       Found by reading the design, not seen in a test.
   * - Slice miss counted twice by an internal assertion
     - By reasoning only, ``alp_l2_miss_held_once`` could fire on correct
       behaviour if another core's fill link stalls for about six cycles
       while an answered miss is sent again and allocates a second entry. No
       second fill is sent. No test has shown it.
   * - Superpage install over pieces of a smaller leaf
     - A superpage install clears the way entries whose filter bits name the
       same leaf, or a larger older one. A 4 KiB or 64 KiB piece of a
       different, smaller leaf inside the new superpage's range can only
       exist after a page-table change, and both entries may then match one
       lookup until the fence that covers the change completes.
   * - Random ISA images avoid QEMU's known differences
     - The random images turn three kinds of access into others (a
       two-stage store meeting VS D = 0 over a faulting G stage becomes a
       load, a two-stage AMO refused by the VS stage becomes a store, and VS
       table pages keep G-stage R and W). Each image log counts them, and the
       directed images cover them.
   * - QEMU and ``mstatus.MPV``
     - QEMU 10.0 ignores M-mode writes of ``mstatus.MPV``, so the agreement
       runtime enters VS-mode and VU-mode through SRET from HS-mode.
   * - Random start state at time zero
     - Under a random start state the simulator sees no falling reset edge
       at time zero, so the flops clear at the first clock edge of a test.
       The reset checks skip that edge, and the slice and shootdown
       testbenches pulse their first reset.
   * - Fences wait behind a starving miss
     - An L1 miss entry that has waited 8,192 cycles holds the next shootdown
       operation until its fill arrives, so a fence can wait up to 4,096
       cycles beyond the operations ahead of it. The interface
       specification gives both figures. ``sys_s5_gvma_stream`` asserts the
       20,640-cycle lookup bound under a stream of single-page fences, and
       ``l1_starving`` checks the flag at the L1. The mark is above the
       longest miss wait seen under the walk benchmark, not derived from a
       worst case.
   * - Reads past a one-entry array at one core or one slice
     - Synthesis at one core and one slice warns that the read of ``fill_i``
       in ``alp_core_front`` and the reads of ``fill_space`` and
       ``send_want`` in ``alp_l2_slice`` can index past the end of a
       one-entry array. The RTL simulation gives an unknown there and the
       netlist any value. Both gate-level tests pass, and the index was not
       analysed further, so nothing proves that such a read never reaches an
       output. The full-size unit builds, whose netlists are proved equivalent,
       give no such warning.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs,
each applied only to a copy of the tree. Rows M21 and M22 left the table
because their lines are gone (the walk-cache install was registered, and the
level-3 leaf fault was removed for 512 GiB pages), and M31 and M32 were drawn
in their place. M23 is waived as equivalent, with its reason in the table: it
reads one entry past the end of an array, which changes nothing that can be
observed.
