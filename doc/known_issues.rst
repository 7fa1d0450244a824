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
   * - Line and branch coverage (``make coverage``)
     - Not built yet. The unit testbenches and the top-level testbench build
       under Verilator, but no coverage run or exclusion list exists.
   * - SymbiYosys proofs of the slice and the L1
     - ``make formal`` proves the memory port (no AXI ID held twice,
       unbounded; one response per request, 15 cycles deep; every request
       answered within 15 cycles) and the walk scheduler (no context held
       twice and steps granted within 14 cycles, 20 cycles deep) at two
       cores, one slice, two walkers and two tag contexts. The proofs that
       merged misses receive the same fill, that every slice request gets one
       answer, and that nothing an acknowledged invalidation covers remains
       in the L1 are not written yet. The bound on a whole walk is derived
       from the step bound, not proved.
   * - Agreement runs against an ISA simulator
     - Not built yet. Spike is not served by the package registries here, so
       Debian's QEMU riscv64 system emulator is the planned stand-in.
   * - Layout (``make pnr``) and full-size synthesis (``make synth``)
     - Not run yet. The RAM wrapper ``alp_ram_sp`` has only its behavioural
       model, and the mapping to the PDK's 128 x 64 macros is not written.

Failing tests
-------------

None. ``make test`` passed every test on the last run. Failing tests would be
listed in ``dv/known_failing.txt``, with their reasons here.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - L2 hits: 3.5 fills per cycle, median latency 8 cycles or less
     - Met: 3.59 fills per cycle while all eight cores send misses and a
       median of 6 cycles (``top_bench_l2hit`` in ``make test``). Counted over
       the whole run, ramp-down included, the rate is 3.54. The figure moves
       by a few hundredths between seeds.
   * - Walks: one fill every 20 cycles under the Sv48x4 benchmark
     - Missed: one fill every 28.3 cycles, with 5.72 memory reads per walk
       (``sys_bench_walks`` in ``make test``). The strictest reading, 4 KiB
       pages in both stages with page tables spread over the footprint, gives
       one fill every 64.9 cycles and is reported only. The walk caches hold
       fewer upper levels than the plan's three reads per walk assume, and
       each read costs about 8 cycles of overhead. This is the first measured
       attempt.
   * - Single-page global shootdown acknowledged within 48 cycles
     - Met: SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA each acknowledged within
       10 cycles under the L2-hit workload (``sys_bench_shootdown``).
   * - 1 GiB tag-policy invalidation within 400 cycles, lookups at half peak
     - Met: finished within 324 cycles while slice lookups kept 0.66 of
       their workload rate (``sys_bench_tag_policy``).
   * - 384 MHz on ASAP7
     - Not measured. Synthesis estimates of single units met the period, but
       no layout has been run.

Deviations from the ISA
-----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - A level-3 leaf of Sv48 or Sv48x4 (a 512 GiB page) is a page fault
     - The customer's page sizes are 4 KiB, 64 KiB, 2 MiB and 1 GiB. The ISA
       allows 512 GiB pages, so software that uses them faults here.
   * - ``mstatus.MXR`` does not apply to the G-stage check of implicit
       VS-stage page-table reads
     - Follows the ISA reference simulator, where the ISA text leaves room
       for either reading.
   * - A VS-stage D update that is refused or meets an AXI error, on a page
       whose final G-stage check would also fault, reports the guest-page
       fault
     - The walk sets VS-stage D only after the final G stage allows the
       store, so the G-stage fault is found first. The ISA reference
       simulator would report the access fault.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Area
     - Unit synthesis estimates are about 174,000 cells per core front end,
       135,000 per slice and 144,000 for the walk scheduler, well above the
       40,000 cells that one layout run takes. Layout will have to run unit
       by unit or at reduced sizes.
   * - Walk step overhead
     - Each dependent read costs about 4 cycles of step pipeline plus about
       4 cycles in the memory port and the check latency, slightly above the
       plan's 8 cycles a read.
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
   * - Walk cache victim choice while the cache first fills
     - With one invalid entry left, the victim picked a cycle ahead can be a
       valid entry, so an install may evict a pointer while a slot is still
       free. It costs walks only, and only until the cache is full.
   * - Superpage install over pieces of a smaller leaf
     - A superpage install clears the way entries whose filter bits name the
       same leaf, or a larger older one. A 4 KiB or 64 KiB piece of a
       different, smaller leaf inside the new superpage's range can only
       exist after a page-table change, and both entries may then match one
       lookup until the fence that covers the change completes.
   * - In-flight invalidation tracker and global pages
     - ``alp_inv_tracker`` builds the old entry with the global bit clear
       when the old translation faults, so it would accept an SFENCE.VMA
       with an ASID as settling a change that made a global page fault. The
       system tests avoid that case by remapping global pages only.
   * - Top-level harness written twice
     - ``dv/sys/tb_sys.sv`` repeats the port declarations and the instance
       of ``alp_top`` from ``dv/tb/tb_top.sv`` instead of sharing one
       harness module.
   * - Verilator build times
     - The walk testbench takes over ten minutes to compile under Verilator,
       and the top-level testbench about four at ``-O0``. Coverage runs will
       need table-driven tests or split builds.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs,
each applied only to a copy of the tree. On the last run of ``make mutants``
29 were caught by their named tests. M23 is waived as equivalent, with its
reason in the table: it reads one entry past the end of an array, which
changes nothing that can be observed.
