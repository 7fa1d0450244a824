Alappuzha-TLB test plan
=======================

The block is verified against one transaction-level reference model, written
from the interface specification and the RISC-V privileged specification
without reference to the RTL. The model walks the same page-table and
tag-table images that the testbench memory serves, and it predicts every
response: the fault and its cause, ``tval``, the guest-physical address for
``htval``, the implicit-access flags, the physical address, the memory type
and the tag attributes. Where a test checks a value the model does not give
(a latency, a count of memory reads, a PTE left in memory), the expected
value is written by hand from the specification in the test itself.

Four units have testbenches of their own: the core front end (L1 TLBs and
the fault and response unit), the L2 slice, the walk subsystem (walk
scheduler, walk caches and memory port) and the memory port alone. The
top-level testbench drives every core port of ``alp_top`` and answers its AXI5
manager and check port with models that add random latency, reorder
responses by ID, refuse accesses and return errors. Every test has a cycle
watchdog, prints its progress, ends with a line that starts with ``PASS`` or
``FAIL`` and exits non-zero on failure.

Running the tests
-----------------

``make test`` runs every line of ``dv/tests.list`` through ``dv/run_tests.sh``
and the simulator wrapper in ``tools/``. A line of the list reads::

   name filelist top seed [+define+X=Y ...] [+plusarg ...]

File lists hold paths relative to the repository root, and every command runs
from there. To run one test, give the wrapper a log file and the rest of the
line::

   tools/sim_run.sh build/one.log dv/tb/tb.f tb 1 +test=guest_faults

The test passes when the wrapper exits with 0 and the log has a ``PASS`` line
and no ``FAIL`` line. The tables below give the list entry of each test. The
testbenches also build under Verilator with ``--binary --timing --assert``,
which the coverage target uses.

Reference model
---------------

The model is the package ``alp_ref_pkg`` in ``dv/model``. You use it at four
levels:

.. list-table::
   :header-rows: 1

   * - Method
     - Gives
     - Used by
   * - ``predict(req, ctrl)``
     - the exact response to one lookup, with the A/D updates it makes
     - top-level scoreboard
   * - ``walk(walk_req)``
     - the walk result (``fill_t``), tag attributes off
     - walk subsystem testbench
   * - ``tag_join(fill, ctrl)``
     - the fill after the tag rule, or a tag-table fault
     - the tag engine's testbench, once the engine exists
   * - ``answer(req, fill)``
     - the response of one waiting request answered from a fill
     - response checks, the model's own tests

A walk fault carries a stage. ``FAULT_AT_WALK`` arose before the VS-stage (or
single-stage) leaf was known and answers every waiter alike.
``FAULT_AFTER_VS`` arose after that leaf (A = 0 under Svade, a refused A
update, a G-stage fault of the final guest-physical address) and
``FAULT_AFTER_LEAF`` after both leaves (a refused G-stage A update of the
final leaf, a tag-table fault). For a staged fault, ``answer`` applies the
waiter's own checks first in the ISA's order: VS-stage permissions, a
VS-stage store fault, the staged fault if it is ``FAULT_AFTER_VS``, G-stage
permissions, any other store fault, then the staged fault. Under Svade a
store walk reports D = 0 as a store fault whatever the starting store's own
rights, so a merged store with other rights meets it in the same order.
``fill_match`` compares a walk result with the model's. It compares the stage
and the permissions of a fault fill through the answers that every possible
waiter would get, because some faults (a misaligned VS leaf, a G leaf with
U = 0) give the same answers at either of two stages.

``alp_inv_tracker`` records invalidations and page-table changes. While an
overlapping invalidation is in flight it accepts the translation from before
or after the change, and once the invalidation completes it accepts only the
new one.

The model's own tests come first, because every other test depends on them.
``ref_selftest`` checks the model against cases computed by hand from the
specification. ``ref_consistency`` builds 20,000 random walks over every
regime, with random PTE bits, leaf levels, corrupted pointers, check-port
refusals and tag tables. It compares ``predict`` with ``walk``, ``tag_join``
and ``answer`` for four waiters per walk and fails on any disagreement.
Waiters follow the merge rules of the design: a store or AMO waits only on a
walk started for a store or AMO, and waiters share the walk's
``mstatus.MXR``, because that bit changes the G-stage check of the walk's own
page-table reads.

Tests
-----

The last column gives the result of the run described in `What was run`_.

Model tests
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 32 38 12

   * - Test
     - List entry
     - Checks
     - Last run
   * - ``ref_selftest``
     - ``dv/model/tests/alp_ref_selftest.f alp_ref_selftest 1``
     - 154 checks of hand-computed cases: every PTE rule, permissions with
       SUM, MXR and HLVX, Svadu and Svade, Bare, Sv48 and 512 GiB leaves,
       two-stage and G-stage-only faults with ``htval``, tag attributes,
       walk results and fault stages, the invalidation tracker and the table
       builders
     - passes
   * - ``ref_consistency``
     - ``dv/model/tests/alp_ref_consistency.f alp_ref_consistency 1``
     - ``predict`` against ``walk``, ``tag_join`` and ``answer`` on 20,000
       random walks (about 80,000 answers)
     - passes, no disagreement
   * - ``tb_models``
     - ``dv/tb/tb_models.f tb_models 1``
     - the testbench's AXI5 subordinate and check-port models against a
       shadow memory
     - passes

Core front end
~~~~~~~~~~~~~~

All cases run in one simulation (``dv/unit/l1/l1.f tb_l1 1``). ``+TEST=name``
runs one of them.

.. list-table::
   :header-rows: 1
   :widths: 22 66 12

   * - Case
     - Checks
     - Last run
   * - ``reset_first_cycle``
     - a lookup presented during reset is accepted in the first cycle after it
     - passes
   * - ``hit_latency``
     - a hit is answered two cycles after acceptance on every port
     - passes
   * - ``merge``
     - lookups to one page share one miss per TLB
     - passes
   * - ``miss_exhaust``
     - at most four misses per TLB in flight, every lookup answered
     - passes
   * - ``plru``
     - every entry is used before any is replaced
     - passes
   * - ``r2_stale_fill``
     - a fill that fails the epoch check answers nobody and is sent again
     - passes
   * - ``r5_load_store``
     - a load then a store to one page two cycles apart
     - passes
   * - ``inv_kinds``
     - every invalidation kind at the L1, a fractured superpage, a local
       operation of another core
     - passes
   * - ``copy_stale``
     - a fill copy that a fence covers is not used for waiters still queued
     - passes
   * - ``walk_required``
     - a G-stage write refusal on a cached guest page is sent as walk-required
     - passes
   * - ``fault_fill``
     - a walk fault answers every merged waiter and is never cached
     - passes
   * - ``random_small``, ``random_wide``
     - random lookups on all ports with operations and remaps between them
     - passes
   * - ``reset_mid_traffic``
     - reset with lookups, misses and fills in flight, then a lookup in the
       first cycle
     - passes

L2 slice
~~~~~~~~

Each test is ``dv/unit/slice/slice.f tb 1 +TEST=name``.

.. list-table::
   :header-rows: 1
   :widths: 22 66 12

   * - Test
     - Checks
     - Last run
   * - ``slice_smoke``
     - unloaded hit latency of 5 cycles, a store that meets D = 0 walks again,
       faults are never cached, superpage and 64 KiB pieces
     - passes
   * - ``slice_random``
     - random traffic against the reference with every invalidation kind,
       shared and private IDs, Svade, walk-required misses
     - passes
   * - ``slice_merge``
     - misses of every core merge, a store needs a store walk, private IDs
       keep cores apart
     - passes
   * - ``slice_park``
     - every miss entry busy, misses parked, hits meanwhile
     - passes
   * - ``slice_credit``
     - fill links and the walk port stalled for long stretches
     - passes
   * - ``slice_reset``
     - reset in mid-traffic, then a lookup in the first cycle
     - passes
   * - ``slice_throughput``
     - one lookup per cycle from all cores and from one core
     - passes
   * - ``slice_inv_race``
     - a fill and lookups racing each invalidation kind at every sweep
       position
     - passes

Walk subsystem
~~~~~~~~~~~~~~

Each test is ``dv/unit/walk/walk.f tb 1 +test=name``, and
``dv/unit/walk/tests.list`` holds the entries with their configurations.

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Checks
     - Last run
   * - ``walk_sv39``, ``walk_sv48``
     - every PTE fault rule, check-port denials, SLVERR and DECERR on each
       level
     - passes
   * - ``walk_pages``
     - 64 KiB, 2 MiB and 1 GiB leaves, PBMT, the Sv48 512 GiB leaf
     - passes
   * - ``walk_ad``
     - Svadu updates, Svade faults, refused updates, no D for a store that
       faults on permission
     - passes
   * - ``walk_race``
     - an AtomicCompare that loses to a software write of the PTE
     - passes
   * - ``walk_error``
     - an AXI error on one walk while fifteen others and a fence wait
     - passes
   * - ``walk_exhaust``, ``walk_exhaust_ids8``
     - more walks than contexts, more contexts than AXI IDs (8 IDs)
     - passes
   * - ``walk_inv``
     - covered walks restart, other walks continue, far-behind epochs
     - passes
   * - ``walk_reset``
     - reset with walks in flight, then a walk in the first cycle
     - passes
   * - ``walk_bare``
     - Bare walks read no memory, addresses beyond 56 bits
     - passes
   * - ``walk_random``, ``walk_random_w4_s1``
     - 1,000 random walks with refusals and errors, with 16 walkers and four
       slices and with 4 walkers and one slice
     - passes
   * - ``walk_two_stage``
     - Sv39 over Sv39x4 and Sv48 over Sv48x4, final and implicit guest-page
       faults, A update of a read-only table page, the Sv48x4 512 GiB leaf,
       G-stage only
     - passes

Memory port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 32 38 12

   * - Test
     - List entry
     - Checks
     - Last run
   * - ``mem_port``, ``mem_port_seed2``, ``mem_port_ids8``
     - ``dv/unit/mem_port/mem_port.f tb 1``, seed 2, and 8 AXI IDs
     - directed reads and AtomicCompares, random traffic with denials,
       atomic refusals, AXI errors and software writes, R and B of one
       atomic together, all IDs out, throughput, reset in mid-traffic
     - passes

Top level
~~~~~~~~~

``top_smoke`` is ``dv/unit/top_smoke/top_smoke.f tb_top_smoke 1``. The others
are ``dv/tb/tb.f tb 1 +test=name``.

.. list-table::
   :header-rows: 1
   :widths: 22 66 12

   * - Test
     - Checks
     - Last run
   * - ``top_smoke``
     - one Bare and one Sv39 miss end to end, hits, events, APB refusal
     - passes
   * - ``smoke``
     - Bare and Sv39 lookups on every port of every core
     - passes
   * - ``pte_faults``
     - every PTE rule under Sv39 and Sv48, check-port denial, DECERR, refused
       A update, 512 GiB leaf
     - passes
   * - ``perms``
     - every permission rule, single-stage and two-stage
     - passes
   * - ``guest_faults``
     - guest-page faults with ``htval`` and implicit flags, MXR, Svade and
       Svadu in each stage, HLVX, G-stage only
     - passes
   * - ``superpages``
     - 64 KiB, 2 MiB and 1 GiB pages in the L1 and the L2, Sv39, Sv48 and
       Sv39 over Sv48x4
     - passes
   * - ``merges``
     - every port of every core on one page, one walk for one core's three
       ports
     - passes
   * - ``exhaustion``
     - miss entries, waiting buffers, slice miss entries and link credits all
       full under slow memory
     - passes
   * - ``axi_error``
     - SLVERR on one leaf read among 48 walks
     - passes
   * - ``ad_race``
     - an A update that loses to a software PTE write
     - passes
   * - ``svadu_svade``
     - A and D in memory after Svadu, Svade faults, merged load, store and
       fetch, load then store two cycles apart
     - passes
   * - ``guest_write_protect``
     - a guest store after a load to a G-stage read-only page
     - passes
   * - ``asids``
     - Bare, Sv39 and Sv48 spaces with 16-bit ASIDs over the same addresses
     - passes
   * - ``random``
     - 3,000 random lookups over every regime and page size
     - passes
   * - ``reset``
     - four resets in mid-traffic, each followed by a lookup in the first
       cycle
     - passes
   * - ``bench_l2hit``
     - the L2-hit target and the unloaded 5-cycle latency
     - passes (3.53 fills per cycle, median 6 cycles)

Configurations
~~~~~~~~~~~~~~

The testbenches take their sizes from defines. The default configuration runs
every test. These others were run:

.. list-table::
   :header-rows: 1
   :widths: 40 48 12

   * - Test
     - Defines
     - Last run
   * - top ``random``
     - ``ALP_CORES=1 ALP_SLICES=1 ALP_WALKERS=4 ALP_DTLB=16``
     - passes
   * - top ``random``
     - ``ALP_CORES=2 ALP_SLICES=2 ALP_WALKERS=8 ALP_DTLB=64``
     - passes
   * - top ``reset``
     - ``ALP_CORES=1 ALP_SLICES=1 ALP_WALKERS=4 ALP_DTLB=16``
     - passes
   * - ``slice_random``
     - ``SLICE_TB_CORES=1``
     - passes
   * - core front end, all cases
     - ``L1_TB_SLICES=1 L1_TB_DTLB=16``
     - passes
   * - ``walk_exhaust_ids8``, ``walk_random_w4_s1``
     - ``WALK_TB_AXI_IDS=8``, ``WALK_TB_WALKERS=4 WALK_TB_SLICES=1``
     - passes
   * - ``mem_port_ids8``
     - ``MEM_TB_AXI_IDS=8``
     - passes

Cover points
------------

Each cover point names the test that reaches it. A directed test reaches its
case by construction. A random test reaches a case with some probability,
which the coverage target will count once its cover groups exist, so those
entries say "random". A cover point whose unit is missing names that unit.

Page sizes and regimes
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Regime
     - Sizes
     - Covered by
   * - Bare (M-mode, satp Bare)
     - 1 GiB entries, addresses beyond 56 bits
     - ``top_smoke``, ``merges``, ``asids``, ``walk_bare``
   * - Sv39
     - 4 KiB, 64 KiB, 2 MiB, 1 GiB, misaligned superpages
     - ``smoke``, ``superpages``, ``pte_faults``, ``walk_pages``
   * - Sv48
     - 4 KiB, 64 KiB, 2 MiB, 1 GiB, 512 GiB leaf as a page fault
     - ``asids``, ``superpages``, ``pte_faults``, ``walk_pages``,
       ``ref_selftest``
   * - Sv39 over Sv39x4, Sv48 over Sv48x4
     - VS 4 KiB and 2 MiB over G 4 KiB and 2 MiB
     - ``guest_faults``, ``walk_two_stage``
   * - Sv39 over Sv39x4, Sv48 over Sv48x4
     - VS 64 KiB and 1 GiB over G 4 KiB and 2 MiB
     - ``random`` (random)
   * - Sv39 over Sv48x4
     - VS and G 64 KiB, 2 MiB, 1 GiB
     - ``superpages``
   * - G-stage only, Sv39x4 and Sv48x4
     - 4 KiB, 64 KiB, 2 MiB, 1 GiB, beyond the range
     - ``guest_faults``, ``walk_two_stage``, ``random`` (random)
   * - Sv48x4 512 GiB G-stage leaf
     - guest-page fault
     - ``walk_two_stage`` (G-stage only), ``ref_selftest`` (final and
       implicit)

Fault causes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cause
     - Covered by
   * - fetch, load, store access fault (1, 5, 7) from check-port denial,
       SLVERR, DECERR and a refused A update
     - ``pte_faults``, ``axi_error``, ``walk_sv39``, ``walk_sv48``, ``walk_ad``
   * - fetch, load, store page fault (12, 13, 15)
     - ``pte_faults``, ``perms``
   * - fetch, load, store guest-page fault (20, 21, 23) with ``htval``
     - ``guest_faults``, ``guest_write_protect``
   * - guest-page fault on an implicit page-table read
     - ``guest_faults``, ``walk_two_stage``
   * - guest-page fault on an implicit A/D write
     - ``walk_two_stage``, ``ref_selftest``, top-level test not yet written
   * - access fault from a reserved tag summary or descriptor
     - ``ref_selftest``, not yet written (waits for the tag-attribute engine
       and the control block)
   * - each waiter's own check ahead of a staged fault (VS check before a
       final G-stage fault, G check before a refused G-stage A update or a
       tag-table fault)
     - ``ref_selftest``, ``ref_consistency``, ``walk_two_stage`` through
       ``fill_match``, response unit and top-level tests not yet written

PTE checks
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Check
     - Single-stage and VS stage
     - G stage
   * - V = 0, leaf and pointer
     - ``pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``guest_faults`` (leaf), ``ref_consistency``
   * - W = 1 with R = 0
     - ``pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``ref_consistency``, design test not yet written
   * - reserved bits 60:54
     - ``pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``ref_consistency``, design test not yet written
   * - PBMT with PBMTE clear, PBMT = 3, PBMT on a pointer
     - ``pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``ref_consistency``, design test not yet written
   * - N on a pointer, above level 0, with a bad PPN
     - ``pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``ref_selftest`` (Svnapot 64 KiB), design test not yet written
   * - A, D or U on a pointer
     - ``pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``ref_consistency``, design test not yet written
   * - misaligned superpage
     - ``pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``guest_faults`` (2 MiB)
   * - pointer at level 0
     - ``pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``ref_consistency``
   * - non-canonical address, address beyond the G-stage range
     - ``pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``guest_faults``
   * - G-stage leaf with U = 0
     - not applicable
     - ``guest_faults``
   * - 512 GiB leaf
     - ``pte_faults``, ``walk_pages``, ``ref_selftest``
     - ``walk_two_stage``, ``ref_selftest``

Accessed and dirty bits
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Covered by
   * - Svadu sets A, and D on store walks only, PTEs checked in memory
     - ``svadu_svade``, ``walk_ad``
   * - Svade: A = 0 faults every access, D = 0 faults stores only
     - ``svadu_svade``, ``pte_faults``, ``walk_ad``
   * - Svadu and Svade in the VS stage and the G stage separately
     - ``guest_faults``
   * - refused A update (access fault), refused D update (store only)
     - ``pte_faults``, ``walk_ad``
   * - a store that would fault on permission never sets D (S6)
     - ``walk_ad``, ``ref_selftest``
   * - AtomicCompare that loses to a software PTE write
     - ``ad_race``, ``walk_race``, ``mem_port``

Merges, resources and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Covered by
   * - same-page merges in the L1, across cores in the slice, stores only on
       store walks
     - ``merge`` (core front end), ``slice_merge``, ``merges``
   * - L1 miss entries and waiting buffer full
     - ``miss_exhaust``, ``exhaustion``
   * - slice miss entries full, parked misses
     - ``slice_park``, ``exhaustion``
   * - link credits exhausted, fill links and walk port stalled
     - ``slice_credit``, ``exhaustion``
   * - more walks than contexts, all AXI IDs out
     - ``walk_exhaust``, ``walk_exhaust_ids8``, ``mem_port``
   * - AXI error on one walk among many
     - ``axi_error``, ``walk_error``
   * - AXI error on one walk while a shootdown is pending
     - ``walk_error`` (unit), top level not yet written (waits for the
       shootdown controller)

Invalidations
~~~~~~~~~~~~~

The units apply every kind from their own invalidation-channel models. At the
top level the fence ports and the APB command queue do nothing yet.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Kind
     - Units
     - Top level
   * - SFENCE.VMA by address and ASID, by ASID, all
     - ``inv_kinds``, ``slice_inv_race``, ``walk_inv``
     - not yet written (waits for the shootdown controller)
   * - HFENCE.VVMA by address, by ASID
     - ``inv_kinds``, ``slice_inv_race``
     - not yet written (waits for the shootdown controller)
   * - HFENCE.GVMA by address, by VMID, all
     - ``inv_kinds``, ``slice_inv_race``, ``walk_inv``
     - not yet written (waits for the shootdown controller)
   * - tag policy by range and in full
     - ``inv_kinds``, ``slice_inv_race``, ``walk_inv``
     - not yet written (waits for the shootdown controller, the control
       block and the tag-attribute engine)
   * - local and global operations, Svinval, ``FENCE_INVAL_IR``
     - ``inv_kinds`` (local of another core)
     - not yet written (waits for the shootdown controller)
   * - fence without an address clears walk-cache pointers
     - ``walk_inv``
     - not yet written (waits for the shootdown controller)
   * - stale walk restarts, far-behind epochs
     - ``walk_inv``
     - not yet written (waits for the shootdown controller)

Reset
~~~~~

The block has one reset, so each reset alone is ``rst_ni``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Covered by
   * - reset in mid-traffic
     - ``reset`` (top), ``reset_mid_traffic``, ``slice_reset``,
       ``walk_reset``, ``mem_port``
   * - access in the first cycle after reset
     - ``reset`` (top), ``reset_first_cycle``, ``reset_mid_traffic``,
       ``slice_reset``, ``walk_reset``, ``mem_port``

Design review cases
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Id
     - Covered by
     - Still to write
   * - R1
     - ``inv_kinds`` (fractured superpage in the L1), ``slice_inv_race``
       (fence at the base of a 2 MiB leaf, piece filled 300 pages in)
     - top-level test for tag-fractured, G-stage-fractured and 1 GiB pieces
       (waits for the shootdown controller and the tag-attribute engine)
   * - R2
     - ``r2_stale_fill``
     - top-level test (waits for the shootdown controller)
   * - R3
     - ``guest_write_protect``, ``walk_required``, ``slice_random``
     - none
   * - R4
     - ``svadu_svade`` (merged load, store and fetch under Svade),
       ``walk_ad``
     - merged waiters under G-stage W = 0, G-stage X = 0 and a refused D
       update at the top level
   * - R5
     - ``r5_load_store``, ``svadu_svade``
     - none
   * - R6
     - ``slice_inv_race``, slice pipeline model (``make model``, exists, not
       yet run)
     - top-level test (waits for the shootdown controller)
   * - R7
     - none
     - top-level test (waits for the tag-attribute engine and the control
       block)
   * - R8
     - ``bench_l2hit``, ``slice_smoke``
     - none
   * - R9
     - none
     - shootdown benchmark (waits for the shootdown controller)
   * - R10
     - none
     - walk benchmark with both figures (waits for the tag-attribute engine)
   * - R11
     - none
     - tag-policy benchmark (waits for the shootdown controller, the control
       block and the tag-attribute engine)
   * - R12
     - none
     - slice synthesis report (``make synth``, not yet run)
   * - S1
     - none
     - tag-engine test (waits for the tag-attribute engine)
   * - S2
     - ``walk_two_stage`` and ``guest_faults`` (table-page write permission)
     - a VS A/D update over a table page with G-stage D = 0
   * - S3
     - ``slice_smoke`` (store walk after D = 0), random remaps in the core
       front end and slice tests
     - directed reinstall with a changed PPN at the top level
   * - S4
     - ``slice_merge``, ``slice_random`` (private IDs)
     - top-level test (waits for the control block)
   * - S5
     - none
     - test of the restart limit (waits for the shootdown controller)
   * - S6
     - ``walk_ad``, ``ref_selftest``
     - none

Requirement corner cases
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Covered by
   * - an invalidation between a leaf read and its tag join
     - not yet written (waits for the shootdown controller and the
       tag-attribute engine)
   * - a policy change over part of a cached 2 MiB entry
     - not yet written (waits for the shootdown controller, the control block
       and the tag-attribute engine)
   * - a guest page-table address that faults in the G stage
     - ``guest_faults``, ``walk_two_stage``
   * - an AXI error on one walk while fifteen others and a shootdown are
       pending
     - ``walk_error`` (unit), top level not yet written (waits for the
       shootdown controller)
   * - an AtomicCompare A update that loses to a software PTE write
     - ``ad_race``, ``walk_race``

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Test
     - Last run
   * - L2 hits: 3.5 fills per cycle, median 8 cycles or less
     - ``bench_l2hit``
     - 3.53, median 6
   * - walks: one fill every 20 cycles under Sv48x4
     - not yet written (waits for the tag-attribute engine)
     - not measured
   * - single-page global shootdown within 48 cycles
     - not yet written (waits for the shootdown controller)
     - not measured
   * - 1 GiB tag-policy invalidation within 400 cycles at half the lookup
       rate
     - not yet written (waits for the shootdown controller, the control
       block and the tag-attribute engine)
     - not measured

Limits of the comparison
------------------------

Two cases lie outside ``ref_consistency``, and in both a merged waiter's
answer can differ from ``predict``. A merged store that has the privilege
the starting store lacked, on a two-stage page with VS-stage D = 0 under
Svadu, is answered with a tag-table fault of the fill, while its own walk
would first fault on the implicit write of the D update when the G stage
refuses writes to the table page. A waiter whose ``mstatus.MXR`` differs
from the walk's can meet a different G-stage result for the walk's
page-table reads. No top-level test reaches either case yet. Tag-table faults
need the control block, and the top-level tests that draw ``mstatus.MXR`` per
lookup keep the G-stage table pages readable.

What was run
------------

The results in this plan come from one run of the 50 tests listed above, each
at the seed of its list entry, in the default configuration and in the listed
configurations. All 50 passed. ``ref_selftest`` and ``ref_consistency`` also
passed under Verilator, and ``ref_consistency`` passed at eight more seeds
with 50,000 walks each. Lint, elaboration, the protocol models, the coverage,
formal and mutant targets and the Verilator builds of the other testbenches
were not run for this plan.
