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

Seven units have testbenches of their own: the core front end (L1 TLBs and
the fault and response unit), the L2 slice, the walk subsystem (walk
scheduler, walk caches and memory port), the memory port alone, the control
block, the shootdown controller and the tag-attribute engine. The top-level
testbench drives every core port of ``alp_top`` and answers its AXI5 manager
and check port with models that add random latency, reorder responses by ID,
refuse accesses and return errors. An error rule of the memory model can name
reads or AtomicCompares, and for an AtomicCompare the R response, the B
response or both, so that reads of the same word still succeed. The memory
model can hold the reads that an error rule fails until the test releases
them, to place an error response in a chosen cycle. The system testbench adds
the fence ports and the APB registers, so fences, tag-policy commands and resets meet lookups
in flight. Every test has a cycle watchdog, prints its progress, ends with a
line that starts with ``PASS`` or ``FAIL`` and exits non-zero on failure.

Running the tests
-----------------

The tests are listed in ``dv/model/tests.list``, ``dv/unit/*/tests.list``,
``dv/tb/tests.list`` and ``dv/sys/tests.list``. ``make test`` joins these
lists and runs every line through ``dv/run_tests.sh`` and the simulator
wrapper in ``tools/``. A line of a list reads::

   name filelist top seed [+define+X=Y ...] [+plusarg ...] [expect_miss=TARGET]

File lists hold paths relative to the repository root, and every command runs
from there. To run one test, give the wrapper a log file and the rest of the
line::

   tools/sim_run.sh build/one.log dv/tb/tb.f tb 1 +test=guest_faults

The test passes when the wrapper exits with 0 and the log has a ``PASS`` line
and no ``FAIL`` line, unless the line is marked ``expect_miss`` (see below). ``make test`` then compiles the register header with
the RISC-V compiler (``header_compile``) and runs the ISA agreement images of
``dv/isa/images.list`` through ``dv/isa/run_images.sh``, which reports
``PASS`` or ``FAIL`` for each image. Set ``ISA_LIST=`` to leave the images out
of a narrowed run. The results of the last run are kept in
``doc/known_issues.rst`` and the README, not in this plan. The testbenches
also build under Verilator with ``--binary --timing --assert``, which
``make coverage`` uses.

Random start state
~~~~~~~~~~~~~~~~~~

A list line can start every flop of the design from a random value instead
of an unknown one. The token ``+random_start=MODULE[,MODULE]:N`` names the
design modules, whose whole subtrees start random, and the seed ``N`` of the
values, so a failure repeats. The wrapper turns it into the simulator's
options and does not pass it on as a plusarg. Each testbench's random test
has such a line:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Test
     - Random test it repeats
     - Modules started random
   * - ``top_reset_initreg``, ``top_random_initreg``,
       ``top_random_start_errors``, ``top_random_start_c2s2w4d64``
     - ``top_reset``, ``top_random_*``, ``top_random_errors``
     - ``alp_top``
   * - ``sys_fence_random_start``, ``sys_reset_random_start``
     - ``sys_fence_random_s1``, ``sys_reset``
     - ``alp_top``
   * - ``top_smoke_unit_random_start``
     - ``top_smoke_unit``
     - ``alp_top``
   * - ``l1_random_start``
     - ``l1_seed1`` (every case)
     - ``alp_core_front``
   * - ``slice_random_start``
     - ``slice_random``
     - ``alp_l2_slice``
   * - ``walk_random_start``
     - ``walk_random``
     - ``alp_walk_sched``, ``alp_mem_port``
   * - ``mem_port_random_start``
     - ``mem_port``
     - ``alp_mem_port``
   * - ``ctrl_random_start``
     - ``ctrl``
     - ``alp_ctrl``
   * - ``shootdown_random_start``
     - ``shootdown_random``
     - ``alp_shootdown``, ``alp_inv_net``
   * - ``tag_random_start``
     - ``tag_random``
     - ``alp_tag_engine``
   * - ``ram_sp_125_random_start``
     - ``ram_sp_125``
     - ``alp_ram_sp``
   * - ``ram_sp_52_direct_random_start``
     - ``ram_sp_52_direct``
     - ``alp_ram_sp`` without its output register

Every testbench checks its design's outputs around reset, in the top-level
harness ``alp_top_harness`` and with ``alp_reset_check`` in the unit
testbenches and the memory harness. From the first rising edge that finds
reset asserted until reset is released, every valid output (and at the top
level every ready output and the shootdown events) must be low, on both clock
edges. From the first clock edge on, every valid, ready and acknowledgment
output must be known, and at the top level every payload whose valid is set.
A violation fails the test. The first rising edge is skipped because a random
start state sees no falling reset edge at time zero, so the flops clear only
at that edge. For the same reason the slice and shootdown testbenches pulse
their first reset before the first clock edge.

A failure that appears only from a random start state is a design fault
(something relies on an initial value). It is listed in
``dv/known_failing.txt`` and ``doc/known_issues.rst``.

Lines that must miss a target
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A benchmark fails when it misses a target (see Targets below). To show that
this check can fail, a list line can run a benchmark against a target that it
cannot meet. The plusarg ``+target_NAME=VALUE`` replaces target ``NAME`` for
that run only, and the word ``expect_miss=NAME`` marks the line as one that
must fail on that target. The runner keeps the word from the simulator. The
line passes only when all of the following hold:

- The simulation exits non-zero, not at the time limit, and prints no
  ``PASS`` line.
- At least one error message reads ``target NAME missed:``.
- The testbench's ``FAIL`` line counts exactly as many errors.
- The wrapper's closing line ``simulator errors: N`` gives the same number,
  so no failed assertion or other error is hidden behind the miss.

A marked line that passes, crashes, times out or fails for any other reason
fails. The mutant runner judges a row that names a marked line by the same
rule. The coverage runner refuses a marked line, because the coverage build
stops at its first error.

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
     - top-level and system scoreboards
   * - ``walk(walk_req)``
     - the walk result (``fill_t``), tag attributes off
     - walk subsystem testbench
   * - ``tag_join(fill, ctrl)``
     - the fill after the tag rule, or a tag-table fault
     - tag engine testbench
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
new one. The system testbench checks every response through it.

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

Each table gives the list entries of one testbench and what they check.
Entries that differ only in seed or defines are named together, and
`Configurations`_ gives the defines.

Model and testbench models
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``ref_selftest``
     - the model against hand-computed cases: every PTE rule, permissions
       with SUM, MXR and HLVX, Svadu and Svade, Bare, Sv48 and 512 GiB leaves
       in both stages,
       two-stage and G-stage-only faults with ``htval``, tag attributes, walk
       results and fault stages, the invalidation tracker and the table
       builders
   * - ``ref_consistency``
     - ``predict`` against ``walk``, ``tag_join`` and ``answer`` on 20,000
       random walks with four waiters each
   * - ``top_models``
     - the AXI5 subordinate and check-port models against a shadow memory,
       with IDs and addresses made to collide

Core front end
~~~~~~~~~~~~~~

Every ``l1_*`` entry runs all cases below in one simulation, except
``l1_copy_stale_refill``, ``l1_leaf_512g``, ``l1_starving``,
``l1_store_priv`` and ``l1_store_priv_rounds``, which run their one case
(``+TEST=name`` selects a case). The testbench's slice model merges a store
into a store walk only where that walk serves it, by the rule of the
interface specification, which it evaluates from the leaf's U check.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Checks
   * - ``reset_first_cycle``
     - a lookup presented during reset is accepted in the first cycle after it
   * - ``hit_latency``
     - a hit is answered two cycles after acceptance on every port
   * - ``starving``
     - a miss whose fill takes 300 cycles longer than 8,192 raises
       ``starving_o`` within 8 cycles of the mark and drops it within 4
       cycles of the answer, and a miss answered 100 cycles before the mark
       never raises it. A fifth load parked behind four busy miss entries,
       each answered 3,000 cycles before the mark, raises it within 8 cycles
       of the mark counted from the load's acceptance
   * - ``merge``
     - lookups to one page share one miss per TLB
   * - ``miss_exhaust``
     - at most four misses per TLB in flight, every lookup answered
   * - ``plru``
     - every entry is used before any is replaced
   * - ``r2_stale_fill``
     - a fill that fails the epoch check answers nobody and is sent again:
       older than a completed fence, more than the history behind, far behind
       the count (150 operations), during the operation and in its first cycle
   * - ``r5_load_store``
     - a load then a store to one page two cycles apart, the store never
       waiting on the load's miss entry
   * - ``store_priv``
     - a U-mode store that a supervisor page refuses, then an S-mode store
       to the page while the first miss is held. Both misses must leave the
       L1 before any fill, as many as the reference's leaf check says the
       page needs (2), no further miss follows, the S-mode store is answered
       after a fill with D set, and the page's D bit is set
   * - ``store_priv_rounds``
     - the same pair, while refused stores stream in on the other port and
       each round fences the page as the refused store's fill lands. The
       allowed store must be answered after at most one fill of the page
       with D clear
   * - ``inv_kinds``
     - every invalidation kind at the L1, a fractured superpage, a local
       operation of another core
   * - ``copy_stale``
     - a fill copy that a fence covers is not used for waiters still queued
   * - ``copy_stale_refill``
     - a page fenced in the cycle after its fill while its waiters queue for
       replay, with a second fill taken while the stale copy still has
       waiters, so the page is missed again
   * - ``leaf_512g``
     - two 1 GiB pieces of one 512 GiB leaf, an address fence at the leaf's
       base removes both and keeps a neighbouring leaf, and a fill of a third
       piece begun before the fence is dropped and sent again
   * - ``miss_loop``
     - a miss entry freed by a fill carries the next miss in the following
       cycle
   * - ``fill_meet``
     - lookups at every offset around a fill's arrival share its one miss
   * - ``walk_required``
     - a G-stage write refusal on a cached guest page is sent as walk-required
   * - ``fault_fill``
     - a walk fault answers every merged waiter and is never cached
   * - ``random_small``, ``random_wide``
     - random lookups on all ports with operations and remaps between them
   * - ``reset_mid_traffic``
     - reset with lookups, misses and fills in flight, then a lookup in the
       first cycle

L2 slice
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``slice_smoke``
     - unloaded hit latency of 5 cycles, a store that meets D = 0 walks again,
       faults are never cached, superpage and 64 KiB pieces
   * - ``slice_random``, ``slice_random_seed2``, ``slice_random_2cores``,
       ``slice_random_1core``
     - random lookups, fills, invalidations and remaps from every core, with
       walk-required and private-ID phases
   * - ``slice_merge``
     - same-page merges across cores, stores only on store walks, private IDs
       keeping cores apart
   * - ``slice_park``
     - full miss entries park later misses, and every parked miss is answered
   * - ``slice_park_order``
     - a freed miss entry goes to the oldest parked miss, not to a new miss
       arriving 0 to several cycles after the free
   * - ``slice_park_starve``, ``slice_park_starve_seed2``,
       ``slice_park_starve_seed3``
     - one parked target miss per round, while walks hold every miss entry,
       new misses from every core and from the target's own core park
       around it, and walks are released one at a time at fixed, random or
       park-following gaps (76 rounds). The target must be filled before
       the stream ends plus a drain allowance, no miss popped after it may
       take a miss entry before it, and at most seven misses may take one
       between its pop and its own, as the interface specification's rule
       for misses that find every miss entry busy gives
   * - ``slice_pending_fair``, ``slice_pending_fair_2cores``
     - misses to fresh pages from every core keep every miss entry busy
       while the walk side takes a request in about 4, 10 or 20 percent of
       cycles and answers in two. Between the pop of a miss and its own walk
       request at most 24 other walk requests may leave: those of the eight
       entries held at its pop, of up to eight parked misses ahead of it,
       and one of each other entry while its own is pending
   * - ``slice_link_starve``
     - two cores and two miss entries, as in the proofs. Core 1 parks walks,
       and core 0 sends walks and hits ahead of a target miss, so that its
       fill queue is full while places free. In every other round core 0's
       fill link is held for up to six cycles at a time. No link may be
       popped twice while another waits, and in the rounds with ready fill
       links the target must be popped within the pop bound proved at ``S``
       = 0, ``W`` = 2 and ``R`` = 0 (135 cycles)
   * - ``slice_credit``
     - link credits exhausted, fill links and the walk port stalled
   * - ``slice_link_space``
     - a stalled fill link keeps its whole reservation while the other cores
       run at full rate
   * - ``slice_plru``
     - hits and walks of random loads over more leaves than places, each
       predicted from the replacement rule, in one way-array set and in the
       superpage array
   * - ``slice_reset``
     - reset in mid-traffic, then a lookup in the first cycle
   * - ``slice_throughput``
     - one lookup per cycle from all cores and from one core, and a 1 GiB
       tag-policy range swept within 400 cycles at half the lookup rate
   * - ``slice_inv_race``
     - a fill and lookups racing each invalidation kind at every sweep
       position, address fences over leaves held as pieces, HFENCE.GVMA
       cleared by the filter bits
   * - ``slice_smoke_4sets``, ``slice_random_8sets``,
       ``slice_inv_race_4sets``, ``slice_plru_8sets``
     - the same checks at 4 and 8 sets, where the way arrays stay in flops
       and the RAM word carries the extra page bits
   * - ``slice_leaf512``, ``slice_leaf512_seed2``
     - 1 GiB pieces of one 512 GiB leaf in the superpage array and 4 KiB
       pieces in the ways, an address fence at the leaf's base removes every
       piece and keeps another leaf's entries
   * - ``slice_leaf512_guest``
     - two-stage pieces (1 GiB in the superpage CAM, 4 KiB in the ways) of
       512 GiB G-stage leaves in four 1 GiB regions, HFENCE.GVMA at the base
       of one leaf and 300 GiB into another, the pieces of a neighbouring
       leaf and of another VMID kept
   * - ``slice_answered_resend``
     - two cores merged on one walk while core 1's fill link is stalled
       behind three hits, core 0 answered and its miss entry sent again at
       once, to another page and to the same faulting page. A second slice
       entry then names the same L1 miss for 35 cycles per round. Each
       round checks 2 walks, exactly one fill per miss of either core and
       every miss answered
   * - ``slice_store_priv``
     - two stores or AMOs to one page in 13 rounds of privilege, SUM
       (``sstatus.SUM`` or ``vsstatus.SUM``), U or S page, regime and arrival
       (one after the other, or in one cycle through the merge in S4). The
       walk count of each round follows the store merge rule of the slice,
       no store that its own check allows is answered with D clear, and the
       walker model sets D only for a store that the leaf allows

Walk subsystem
~~~~~~~~~~~~~~

In every walk test the testbench checks each step grant wait: a ready
context loses at most 2 x (contexts - 1) grants to others, and waits at
most five cycles for each lost grant or cycle without step credits, plus
four.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``walk_sv39``, ``walk_sv48``
     - every PTE fault rule, check-port denials, SLVERR and DECERR on each
       level
   * - ``walk_pages``
     - 64 KiB, 2 MiB and 1 GiB leaves, PBMT, the Sv48 512 GiB leaf
   * - ``walk_ad``
     - Svadu updates, Svade faults, refused updates, no D for a store that
       faults on permission
   * - ``walk_race``
     - an AtomicCompare that loses to a software write of the PTE
   * - ``walk_error``
     - an AXI error on one walk while fifteen others and a fence wait
   * - ``walk_exhaust``, ``walk_exhaust_ids8``
     - more walks than contexts, more contexts than AXI IDs (8 IDs)
   * - ``walk_inv``
     - covered walks restart, other walks continue, far-behind epochs
   * - ``walk_starving``
     - a walk restarted four times by overlapping fences raises
       ``walk_starving`` until it completes
   * - ``walk_grant_ops``
     - fences back to back, one free cycle after each acknowledgment, first
       over 48 walks that no fence marks (``walk_starving`` stays low), then
       over six walks behind an older one that every fence restarts, with no
       hold for its starving flag. The younger walks must complete while the
       fences keep coming
   * - ``walk_held_ops``
     - twelve walks under fences back to back that restart every one of
       them, with the next fence held while ``walk_starving`` is up. Every
       walk must complete, and the flag must have been raised
   * - ``walk_gvma_leaf``
     - an HFENCE.GVMA drops the cached G-stage leaves of guest page-table
       pages
   * - ``walk_cache_fill``
     - thirty pointers, each installed by several walks a cycle or two apart,
       all fit the VS non-leaf cache and serve later walks
   * - ``walk_terapage``
     - 512 GiB leaves in the VS stage and the G stage: the 1 GiB piece and
       leaf size of each fill, a leaf misaligned by one page, A and D under
       Svade and Svadu, and guest tables behind one G-stage 512 GiB leaf
   * - ``walk_gpa``
     - the exact guest-physical address of G-stage faults on the final
       address, Sv39 over Sv39x4 and Sv48 over Sv48x4
   * - ``walk_gstage_a_refused``
     - a refused A update of the final G-stage leaf (``atomic_ok`` = 0,
       ``allow`` = 0, SLVERR or DECERR on R or on B), G-stage only and two
       stages: each waiter's cause and ``gpa`` from the walk result (a store
       without W, a fetch without X and a load of an execute-only page with
       MXR clear give guest-page faults, permitted accesses access faults),
       and A left clear
   * - ``walk_vs_dirty_chain``
     - a VS-stage D update whose store to the VS PTE is translated in the
       step that decodes the VS leaf, with a Bare G stage and with a G leaf
       cache hit
   * - ``walk_vs_ad_before_g``
     - two-stage S-mode store and U-mode AMO to a VS leaf with A and D
       clear, Sv39 over Sv39x4 and Sv48 over Sv48x4: one AtomicCompare sets
       both before the final G-stage leaf is read, and the final G leaf gets
       its own update after it
   * - ``walk_vs_dirty_refused``
     - a VS leaf that needs D only, its update refused in six ways
       (``allow`` = 0, ``atomic_ok`` = 0, SLVERR or DECERR on R or on B),
       over a final G leaf with and without W: a store access fault staged
       after the VS leaf, no PTE-update check or AtomicCompare of the final
       G leaf, whose D stays clear, and a fill that still carries the final
       translation for loads
   * - ``walk_vs_dirty_gfault``
     - a VS leaf that needs D only, in a page-table page without G-stage W,
       or with G-stage D clear under G-stage Svade: a store guest-page fault
       with the guest-physical address of the VS PTE and ``implicit`` =
       ``implicit_write`` = 1, no update, and the final translation made
   * - ``walk_vs_dirty_then_g``
     - a store whose VS leaf and final G leaf both need D (also with A and D
       clear, a cached G leaf for the VS table page, a final G leaf without
       W, and a VS PTE changed under its AtomicCompare): every VS update
       comes before any access of the final G leaf
   * - ``walk_reset``
     - reset with walks in flight, then a walk in the first cycle
   * - ``walk_bare``
     - Bare walks read no memory, addresses beyond 56 bits
   * - ``walk_random``, ``walk_random_w4_s1``
     - 1,000 random walks with refusals and errors, with 16 walkers and four
       slices and with 4 walkers and one slice
   * - ``walk_two_stage``
     - Sv39 over Sv39x4 and Sv48 over Sv48x4, final and implicit guest-page
       faults, A update of a read-only table page, the Sv48x4 512 GiB leaf,
       G-stage only

Memory port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``mem_port``, ``mem_port_seed2``, ``mem_port_ids8``
     - directed reads and AtomicCompares, random traffic with denials,
       atomic refusals, AXI errors and software writes, R and B of one
       atomic together, all IDs out, throughput, reset in mid-traffic

Control block
~~~~~~~~~~~~~

The testbench checks every APB access and the command port against a
register model, with a random shootdown controller model behind it. Its
offsets, field positions, reset ID and queue depth are named constants, and
every entry first compares them with the software header
``sw/include/alp_regs.h``, which ``dv/unit/ctrl/ctrl_header.c`` compiles into
the testbench through DPI-C. A value that differs, or that one side has and
the other lacks, fails the test. When you add a value to the header, add it
to the table in ``ctrl_header.c`` and a constant of the same name to the
testbench. ``header_compile`` in ``make test`` builds
``dv/unit/ctrl/alp_regs_use.c``, which uses the header, with
``riscv64-unknown-elf-gcc -Wall -Wextra -Wpedantic -Werror``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``ctrl``, ``ctrl_seed2``, ``ctrl_small``
     - reset values and a sweep of every word, unmapped accesses refused,
       random data and byte strobes on every RW register, writes to ID,
       CONFIG and CMD_STATUS refused, four commands queued and the fifth and
       empty ranges refused, ranges up to the top of the physical space,
       random drains, reset in an access phase, an access in the first cycle
       after reset
   * - ``ctrl_count_wrap``
     - the completed-command count wraps after 65535

Shootdown controller
~~~~~~~~~~~~~~~~~~~~

A reference model follows every fence until its acknowledgment, and the
targets acknowledge after random delays.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``shootdown_random``, ``shootdown_random_s2``,
       ``shootdown_random_c1s1``, ``shootdown_random_c3s2q3``
     - random fences from every core and commands, each broadcast compared
       with its fence, every fence and command answered exactly once, resets
       in mid-operation
   * - ``shootdown_barrier``, ``shootdown_barrier_c2s4q1``
     - a barrier completes after its own core's operations, never broadcasts
       and does not wait for another core
   * - ``shootdown_starve``, ``shootdown_starve_c2s4q1``
     - the starvation guard holds the next operation while the starving
       input is high, for 10,000 cycles and more without a limit, publishes
       the hold, starts the operation within five cycles of the release and
       holds the next one again, with a barrier and a reset during a hold.
       No operation may start while the input is high
   * - ``shootdown_reset``, ``shootdown_reset_c1s1``
     - reset at chosen points of an operation, nothing leaving the block in
       reset, a fence in the first cycle after it

Tag-attribute engine
~~~~~~~~~~~~~~~~~~~~

Fills are checked against ``tag_join`` at the epoch of each result, and the
memory answers out of order with random latency.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``tag_basic``
     - encodings, page sizes, table errors, bypass and reuse of cached
       summaries
   * - ``tag_s1_region_race``
     - an operation on one page meets a summary read of its region at every
       offset (S1)
   * - ``tag_r7_table_end``
     - a 1 GiB page across the end of the table, first access outside (R7)
   * - ``tag_epoch``
     - receipt checks and epoch refresh
   * - ``tag_bypass``
     - results that need no read pass contexts waiting on memory
   * - ``tag_off``
     - no table read with tagging off
   * - ``tag_reset``, ``tag_reset_small``
     - four resets under random traffic
   * - ``tag_random``, ``tag_random_slow``, ``tag_random_small``
     - random tables, results past the table end, walk faults, fences and
       policy changes, with slow memory (up to 200 cycles) and with two
       contexts and four cache entries

Top level
~~~~~~~~~

``top_smoke_unit`` is a small stand-alone testbench with its own Sv39
reference walk. The other ``top_*`` entries use ``dv/tb/tb.f``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``top_smoke_unit``
     - a barrier in the first cycle after reset, one Bare and one Sv39 miss
       end to end, hits, a global single-page SFENCE.VMA acknowledged within
       48 cycles that removes the page from both cores and the slice, the ID
       register, the count of table reads
   * - ``top_smoke``
     - Bare and Sv39 lookups on every port of every core
   * - ``top_pte_faults``
     - every PTE rule under Sv39 and Sv48, check-port denial, DECERR, refused
       A update, 512 GiB leaf
   * - ``top_perms``
     - every permission rule, single-stage and two-stage
   * - ``top_guest_faults``
     - guest-page faults with ``htval`` and implicit flags, MXR, Svade and
       Svadu in each stage, HLVX, G-stage only
   * - ``top_g_pte_faults``, ``top_g_pte_faults_c2s2w4d16``
     - every G-stage PTE rule (W without R, reserved bits, PBMT with PBMTE
       clear, PBMT = 3 and PBMT on a pointer, N on a pointer, on a 2 MiB leaf
       and with a bad PPN, A, D or U on a pointer, a pointer at level 0) broken
       in three places: the final guest-physical address with the G stage
       alone, the same under a VS stage, and the G-stage mapping of a VS
       table page. Each case has its own G-stage tables and VMID. The test
       checks the model's cause, ``gpa`` and implicit flag against its own
       prediction, and the design's responses against the model
   * - ``top_superpages``
     - 64 KiB, 2 MiB and 1 GiB pages in the L1 and the L2, Sv39, Sv48 and
       Sv39 over Sv48x4
   * - ``top_merges``
     - every port of every core on one page, one walk for one core's three
       ports
   * - ``top_exhaustion``
     - miss entries, waiting buffers, slice miss entries and link credits all
       full under slow memory
   * - ``top_axi_error``
     - SLVERR on one leaf read among 48 walks
   * - ``top_axi_ids``, ``top_axi_ids8``
     - 128 walks of eight cores against memory of 150 to 250 cycles, with A
       and D updates and SLVERR or DECERR on four leaf reads, then L2 hits
       from every port of every core. The AXI IDs held at once are counted at
       the ports and must reach the smaller of ``AxiIds`` and
       ``NumWalkers``, never exceed ``NumWalkers`` plus ``TagContexts``, and
       with more than eight IDs exceed eight at an error response.
       ``top_axi_ids8`` is built with eight IDs (``ALP_AXI_IDS``), so walks
       wait for a free ID
   * - ``top_ad_race``
     - an A update that loses to a software PTE write
   * - ``top_svadu_svade``
     - A and D in memory after Svadu, Svade faults, merged load, store and
       fetch, load then store two cycles apart
   * - ``top_merged_outcomes``
     - merged load, store and fetch each keep their own outcome under G-stage
       W = 0, G-stage X = 0 and a refused D update
   * - ``top_guest_write_protect``
     - a guest store after a load to a G-stage read-only page
   * - ``top_vs_dirty_order``
     - nine two-stage stores to a VS leaf with W and A set and D clear, each
       with a load beside it, whose VS D update is refused by ``allow`` = 0,
       ``atomic_ok`` = 0, SLVERR on R or DECERR on B, over a final G leaf
       with and without W, or whose VS table page lacks G-stage W: the
       store's cause, ``gpa`` and implicit flags, the load translated, and
       the final G leaf left without a PTE-update check, an AtomicCompare or
       D
   * - ``top_asids``
     - Bare, Sv39 and Sv48 spaces with 16-bit ASIDs over the same addresses
   * - ``top_high_addresses``, ``top_high_addresses_c1s1w4d16``
     - Bare pages that differ only in physical address bits 55:50, looked up
       one after another on the DTLB and the ITLB of every core in M-mode and
       S-mode, low page first and high page first. Each first lookup must be
       an L1 miss answered with its own address, and a repeat of every page
       must hit the L1. Then Sv39, Sv48 and Sv48 over Sv48x4 spaces with
       4 KiB and 2 MiB pages at upper-half addresses and at lower-half
       addresses with the same low bits, each half in a round of its own.
       After one walk on each TLB, every repeat must be answered in two
       cycles with no memory read, and the repeats must add one L1 hit event
       each and no L1 miss or L2 event
   * - ``top_random_s1`` to ``top_random_s3``, ``top_random_errors``
     - 3,000 random lookups over every regime and page size, with random
       subordinate and check-port errors in ``top_random_errors``
   * - ``top_reset``
     - four resets in mid-traffic, each followed by a lookup in the first
       cycle
   * - ``top_reset_initreg``, ``top_random_initreg``,
       ``top_random_start_errors``, ``top_random_start_c2s2w4d64``
     - reset and random traffic with every flop of ``alp_top`` starting from
       a random value
   * - ``top_bench_l2hit``
     - the L2-hit target and the unloaded 5-cycle latency
   * - ``top_bench_l2hit_missed``
     - the L2-hit benchmark against 100 fills per cycle, which must fail on
       ``l2hit_rate`` alone

Port rules
~~~~~~~~~~

``iface_ports`` checks the rules of the interface specification that the
other testbenches leave open, at two cores, two slices, four walkers and 16
DTLB entries, with a check port that allows every access and a memory that
answers in order after six cycles. Its expected values come from the
specification and from its own Sv39 walk of the image.
``iface_ports_random_start`` runs it with every flop of ``alp_top``
starting from a random value. ``iface_rules`` and the superpage entries run
other sequences on the same testbench, with the same checks at the AXI,
check and APB ports.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``iface_ports``, ``iface_ports_random_start``
     - ``events_o`` all 0 in reset, and 0 for the cores and slices that the
       configuration lacks. After each of two resets (the second with a walk
       in flight), a lookup taken in the first cycle, a barrier and the
       ``ID`` register read from the first cycle, and the fence ports, R
       ready and B ready open in the second. ``pready`` only in access
       phases. Every AR and AW against the fixed field values (``lock``,
       ``len``, ``size``, ``burst``, ``cache``, ``prot``, ``qos``, ``atop``,
       aligned address, no ID reused before its last response) and against
       an earlier allowed check of the same address and kind, and every check
       address an aligned word. W strobes and
       ``last``. AtomicCompares on even and odd PTE slots that set A for
       loads and A and D for stores under Svadu, and a page fault for a
       store to D = 0 under Svade. An L1 hit answered two cycles after
       acceptance, ``gpa`` 0 outside guest-page faults, PMA and tag mode off
       with tagging disabled. Bare loads, stores and fetches beyond the
       56-bit physical space as access faults with ``tval``. ``CONFIG``
       against the configuration, an unmapped read and a write of ``ID``
       refused, a read of ``CMD_PUSH`` as 0. A barrier that starts no
       invalidation, and one start and one completion event each for a
       global SFENCE.VMA and a tag-policy command, with ``CMD_STATUS``
       counting the command
   * - ``iface_rules``
     - Events: a cold miss on DTLB port 1 sets only bit 1 of
       ``l1d_misses`` two cycles after acceptance and counts one L2 miss and
       no hit for its replay, an L1 hit on port 0 sets bit 0 of ``l1d_hits``,
       an ITLB miss that hits the slice counts one L2 hit, and two misses to
       one page in one cycle set both bits and count one L2 miss. Eight walks
       fill the miss entries of one slice and a store to the first page
       parks behind them, and the nine misses count nine L2 misses and no hit
       (with ``CTRL.SHARED_IDS`` set). A fetch on a DTLB port and a load on
       the ITLB port checked and answered by their kind, and ``hlvx`` ignored
       on a store, an AMO and a fetch. Lookups whose unused ``ctx`` fields
       (``vsatp``, ``hgatp``, the ``vs_`` bits, and ``satp`` in M-mode) hold
       other values hit the entries made without them, and two such misses
       share one leaf read. Twelve fences offered back to back against
       ``fence_req_ready_o``, high below six operations outstanding and low
       at six, with their acknowledgments in order. With tagging enabled, a
       descriptor in the second halfword of its word: the check requests of
       the summary and the descriptor carry their aligned words, and the
       response carries the descriptor's attributes
   * - ``iface_super_pieces``, ``iface_super_pieces_shared``
     - a global 4 KiB leaf cached by core 0, its region then remapped as
       one 2 MiB leaf and fenced by ASID only, which leaves global entries,
       and another page of the region walked by core 0. Lookups of the first
       page from the slice (ITLB) and from the L1 (DTLB) must return the old
       or the new translation whole, and only the new one after a full
       global fence. The second entry sets ``CTRL.SHARED_IDS``, so that core
       1 shares the entries. Both fail on the slice assertion that no lookup
       meets two entries (known issue "Superpage install over pieces of a
       smaller leaf"), while every response seen was the new translation

System
~~~~~~

Each ``sys_*`` entry uses ``dv/sys/sys.f`` with ``+test=name``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``sys_fence_random`` (four entries)
     - every fence kind, local and global, Svinval groups with their barrier
       and fences that cover nothing, racing random lookups and PTE changes
       from every core, checked through ``alp_inv_tracker``, then strict
       lookups of the changed pages after each acknowledgment (private and
       shared IDs)
   * - ``sys_r1_gstage_fracture``
     - a fence at the base of a VS 2 MiB leaf held as 4 KiB pieces over 4 KiB
       G-stage pages (R1)
   * - ``sys_r1_tag_fracture``
     - the same over a non-uniform tag region (R1)
   * - ``sys_r1_1g_pieces``, ``sys_r1_1g_pieces_c2s4w4d16``
     - a 1 GiB page held as 2 MiB pieces with tagging on (R1)
   * - ``sys_r2_stale_fill``
     - a fence while the fill of a walk that read the old PTE is in flight,
       lookups accepted from the acknowledgment on seeing the new page (R2)
   * - ``sys_r7_table_end``
     - a 1 GiB page across the end of the tag table, first access outside
       (R7)
   * - ``sys_s2_gstage_dirty``
     - a guest store that sets VS-stage D sets G-stage D of the table page,
       and takes a store guest-page fault with both D bits clear when the G
       stage refuses the write (S2)
   * - ``sys_s3_remap_d0``
     - a store that hits D = 0 after a remap without a fence never returns a
       mix of the old and new page (S3)
   * - ``sys_s3_superpage_over_pieces``
     - a larger entry installed over cached pieces of the same range, either
       translation allowed before the fence or command and a mix never (S3)
   * - ``sys_s4_private_ids``, ``sys_s4_private_ids_c2s1w4d16``
     - two cores with one ASID and different page tables under private IDs
       (S4)
   * - ``sys_s6_cow_store``
     - a Svadu store to a page it may not write leaves D clear (S6)
   * - ``sys_tag_policy``, ``sys_tag_policy_c2s2w4d16``
     - tag attributes set through the registers and changed under traffic by
       commands, part of a cached 2 MiB entry changed, the range taken at the
       push, several commands queued, reserved encodings as access faults,
       tagging switched off again
   * - ``sys_regs``, ``sys_regs_c1s2w4d64``
     - register reads, writes and error responses at the top level
   * - ``sys_reset``, ``sys_reset_c2s2w4d16``
     - reset in the middle of fences, commands and lookups, at a clock edge
       or mid-cycle, then a lookup, a fence and an APB access in the first
       cycle, and no cached translation surviving
   * - ``sys_axi_error_walks``, ``sys_axi_error_walks_c2s2w4d16``
     - every walk context busy, one leaf read answered with SLVERR and in a
       second round with DECERR, a global single-page SFENCE.VMA over the
       region of every walk while that read is outstanding, and a third round
       of two-stage walks (Sv39 over Sv39x4) fenced by HFENCE.VVMA. The
       memory model holds the failing read and answers it two cycles after
       the fence is accepted, and the test checks that the error response
       comes before the acknowledgment. The failing page's merged load,
       fetch, store and AMO take access faults with causes 5, 1, 7 and 7,
       every other walk fills, and the fence is acknowledged within 48 cycles
   * - ``sys_leaf_tag_window``, ``sys_leaf_tag_window_c2s2w4d16``
     - tagging on and the region's summary missing in the tag cache. From
       the R beat of the leaf read to the cycle the fill reaches the core,
       one iteration for each cycle sends a global SFENCE.VMA of the page
       with its PTE changed, and as many iterations push a tag-policy command
       over the region with its summary changed. Lookups accepted from the
       acknowledgment (for a command, from the status read that counts it)
       must see the new translation and attributes
   * - ``sys_s5_gvma_stream``, ``sys_s5_gvma_stream_c2s2w4d16``
     - two cores unmap guest pages with one global HFENCE.GVMA per 4 KiB
       page, back to back, while a third core walks other pages of the same
       VMID under Sv48x4 with 80-cycle memory. Every walk must be answered
       while the stream runs, each within the interface specification's bound
       for a lookup under single-page operations at a quiet time of 4,096
       cycles (16,496 cycles), and the starving rules below must hold. The
       unmapped pages then fault (S5)
   * - ``sys_terapage_vs``, ``sys_terapage_vs_c2s2w4d16``
     - two pieces 297 GiB apart of a VS-stage 512 GiB leaf, single-stage Sv48
       and two-stage Sv48 over Sv48x4, then the leaf remapped, an SFENCE.VMA
       or HFENCE.VVMA at its base, and both pieces after the acknowledgment
       (R1 for 512 GiB leaves)
   * - ``sys_terapage_g``, ``sys_terapage_g_c2s2w4d16``
     - the same for a G-stage 512 GiB leaf with HFENCE.GVMA at its base,
       G-stage only and under two 1 GiB VS-stage pages 300 GiB apart inside
       the G leaf
   * - ``sys_global_asid_fence``, ``sys_global_asid_fence_c2s2w4d16``
     - a global page made invalid, made readable from execute-only and made
       writable from read-only. After an SFENCE.VMA that names the ASID (with
       and without an address) either translation is accepted by the tracker,
       and after an SFENCE.VMA without an ASID only the new one
   * - ``sys_short_paths``, ``sys_short_paths_c1s1w4d16``
     - cold single-stage walks, a cold two-stage walk that must read more
       than three PTEs, ITLB fetches of the walked pages that must hit the
       slice once each, and an SFENCE.VMA and an HFENCE.GVMA after a remap,
       then strict lookups of every page. ``make gls`` runs it on the netlist
   * - ``sys_store_priv_l1``, ``sys_store_priv_l1_c2s1w4d16``
     - two stores of one core to a user page with A set and D clear, the
       second sent 1, 8, 30 or 60 cycles after the first while its miss is
       out, with Svadu and 80-cycle memory. One is an S-mode store without
       SUM, which the leaf refuses (cause 15), and the other an S-mode store
       with SUM or a U-mode store (VS-mode with ``vs_sum`` in the two-stage
       rounds), in either order. The allowed store must be answered without
       fault and the leaf updated by exactly one AtomicCompare, D must be
       set in memory, and a second allowed store must not read the leaf
       again. The leaf is read once when the S-mode store with SUM comes
       first, because its walk serves the refused store, and twice in every
       other order
   * - ``sys_store_priv_l1_stream``, ``sys_store_priv_l1_stream_c2s1w4d16``
     - in each of 24 rounds (the last six two-stage) the same core keeps
       sending refused stores to a page on both DTLB ports for 2,000 cycles,
       with a random 2 to 14 of them waiting, and the allowed store is placed
       at the head of port 1 a random 1 to 70 cycles after the first refused
       store is taken. At most two walks of the page may complete between the
       allowed store's acceptance and the AtomicCompare that sets D, the
       allowed store must be answered before the refused stream ends, every
       refused store must take its page fault, and in at least half the
       rounds the allowed store must be taken while the first refused miss is
       out
   * - ``sys_walk_op_stream``, ``sys_walk_op_stream_c2s1w4d16``
     - for 45,000 cycles every core keeps its fence port busy with
       single-page SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA, a third of them
       after a PTE change, and the command queue is pushed over APB as fast
       as it takes commands for 2 MiB regions whose summaries change, while
       every core keeps two uncached Sv48 over Sv48x4 walks in flight, each
       new one started beside an older one. Every walk and every lookup must
       be answered within 16,848 cycles (the bound with commands at a quiet
       time of 4,096 cycles), every fence acknowledged once and in order and
       within 4,160 cycles of hold for each operation that completed while it
       waited, its own included, beyond the time of those operations (48
       cycles for each fence, 400 for each command), the starving rules below
       must hold,
       every response accepted by the tracker, and the changed pages must
       read as they are after a full flush. The bound is the interface
       specification's bound for a lookup under a stream of operations that
       holds tag-policy commands
   * - ``sys_park_stream``, ``sys_park_stream_c8s1w16d48``,
       ``sys_park_stream_fences``
     - every port of all eight cores sends misses to fresh pages of slice 0
       (of the only slice in ``_c8s1w16d48``) against memory of 250 to 400
       cycles, so that walks hold every miss entry of the slice and misses
       park, and 12 watched target loads (4 with fences) are placed one at a
       time at the head of a port. Every lookup must match the model, the events must
       show no miss in another slice and at least eight busy walk contexts,
       and every lookup must be answered within the interface specification's
       bound at a quiet time of 16,384 cycles (41,072 cycles), with the
       starving rules below. ``sys_park_stream_fences`` adds back-to-back
       single-page SFENCE.VMA from the last core, ``sys_park_stream_fence_all``
       from every core, and ``sys_park_stream_fence_asid`` SFENCE.VMA of the
       whole ASID from every core (41,424 cycles, because such a fence
       sweeps every set). ``sys_park_stream_fence_all_c8s1w4d48`` runs the
       single-page stream with one slice and four walk contexts at a quiet
       time of 20,480 cycles (49,264 cycles)
   * - ``sys_fence_spin``
     - one core keeps reading one page on one port while every core fences
       that page back to back, against 1,800-cycle memory. Every lookup
       must be answered within the bound at a quiet time of 8,192 cycles
       (24,688 cycles), with the starving rules below
   * - ``sys_shared_adue``, ``sys_shared_adue_c2s1w4d16``
     - with ``CTRL.SHARED_IDS`` set, two cores load one page whose A bit is
       clear, one under Svade and one under Svadu. The Svade load must take
       its page fault and the Svadu load its translation, with A set exactly
       once, in both orders
   * - ``sys_shared_pbmte``, ``sys_shared_pbmte_c2s1w4d16``,
       ``sys_shared_pbmte_guest``
     - with ``CTRL.SHARED_IDS`` set, loads of an NC page from cores with
       ``menvcfg.PBMTE`` (and, in the guest test, ``henvcfg.PBMTE``) set and
       clear, together and after the slice holds the page. Each load must
       see the memory type of its own enables
   * - ``sys_superpage_over_leaf``, ``sys_superpage_over_leaf_c2s1w4d16``
     - a page-table change without a fence turns a region of cached 4 KiB
       pieces into one 2 MiB leaf, and fetches then meet both entries in the
       slice. Every answer must be exactly the old or the new translation,
       never a mix of two entries
   * - ``sys_park_fill_busy``
     - cores 1 to 7 send misses to fresh pages of slice 0 on every port
       against memory of 250 to 400 cycles, so that misses park, while core
       0 sends bursts of 24 lookups to eight fresh pages of the slice, ten of
       them to one page. One fill then answers many waiting lookups of core
       0 at once, and their replays hold its lookup ports while other fills
       arrive. Fourteen watched target loads are placed one at a time at the
       head of a port of the other cores. Every lookup must match the model
       and be answered exactly once, within the lookup bound at a quiet time
       of 16,384 cycles (41,072 cycles), with the starving rules below. The
       events must show eight busy walk contexts and no miss in another
       slice, core 0 must have sixteen lookups waiting at some point, and
       more misses must be open in slice 0 than its miss entries, its eight
       parked places and the request links hold together (32, counting at
       most four pages per TLB). The test reports the longest run of cycles
       in which a lookup port held valid without ready
   * - ``sys_slow_walk_ops``, ``sys_slow_walk_ops_c2s1w4d16``
     - for 60,000 cycles every core keeps two fences queued behind its fence
       port, so that the port offers one in every cycle and the block takes
       them as fast as its limit of six outstanding allows. They are
       single-page HFENCE.VVMA and HFENCE.GVMA of pages whose walks are open,
       and every fourth one follows a PTE change. The command queue is pushed
       over APB until it refuses. Every core keeps two uncached Sv48 over
       Sv48x4 walks in flight against memory of 250 to 350 cycles. Every
       lookup must be answered within 25,040 cycles (the bound with commands
       at a quiet time of 8,192 cycles), and every fence acknowledged within
       (k + 1) x (Q + 464) cycles, where k + 1 counts the operations started
       from its acceptance to its acknowledgment and one that ran at its
       acceptance. At least one operation must be held while no lookup has
       reached its mark: a gap of 64 cycles between operations while one
       waits, with every waiting lookup younger than 8,128 cycles. An L1 miss
       entry is never older than the lookups that wait on it, so such a hold
       is one for a walk that operations restarted four times. The fence
       ports must offer a fence in every cycle, every operation taken must
       start once, the starving rules below must hold, and the changed pages
       must read as they are after a full flush
   * - ``sys_slice_fan_in``
     - with ``CTRL.SHARED_IDS`` set, in each of 48 rounds core 0 looks up two
       fresh data pages and one fresh fetch page in every slice, with one to
       six loads of each data page and two to eight fetches of each fetch
       page in random order on its three ports, more than its miss entries
       and waiting entries hold. In odd rounds core 1 has brought the pages
       into their slices, so the fills are slice hits from every slice, and
       in even rounds they come from walks against memory of 40 to 120
       cycles. Cores 2 to 7 keep every slice busy with hits meanwhile. Every
       lookup must match the model and be answered within 16,496 cycles (the
       lookup bound at a quiet time of 4,096 cycles), and in at least one
       round in eight core 0 must have sixteen lookups waiting with misses of
       every slice among them. With all three ports offering misses, the
       waiting lookups were seen to stop at fifteen, so the sixteenth entry
       fills only in some rounds
   * - ``sys_store_priv_park``
     - cores 1 to 7 send misses to fresh pages of slice 0 against memory of
       250 to 400 cycles, and once more misses are open than the slice holds,
       core 0 sends 32 rounds of two or three stores or AMOs, 1 to 60 cycles
       apart, to one page of slice 0 with A set and D clear. Each store has a
       random privilege and SUM, and the page is a user or a supervisor page
       at random. The last eight rounds are two-stage, with VS-mode, VU-mode
       and ``vs_sum``. Every answer must match the model. The leaf must end
       with D set exactly when the model sets D for one of the round's stores
       walking alone, with at least one AtomicCompare of the leaf in that
       case and none otherwise. In at least half the rounds the first store
       must still wait when the later ones are taken, and slice 0 must have
       more than 32 misses open at the first store. The rounds must include
       both outcomes
   * - ``sys_fault_order_s1`` to ``_s3``, ``sys_fault_order_c1s1w4d16``,
       ``sys_fault_order_c2s2w4d16``
     - 1,500 rounds, each with fresh page tables, ASID and VMID, under Sv39
       or Sv48, Sv39x4 or Sv48x4 alone, the four two-stage pairs or a VS
       stage over a Bare G stage. The leaves of each stage get random R, W,
       X (the reserved W-only and WX included), U, A, D, G and PBMT bits,
       now and then reserved bits, a pointer at level 0, a Svnapot page or a
       misaligned superpage, and the page that holds the VS leaf gets a G
       leaf of its own with random bits. ``ADUE`` and ``PBMTE`` of both
       levels are random. One or two refusals are placed on PTEs of the
       walk: a PTE update refused with ``allow`` = 0 or ``atomic_ok`` = 0 or
       answered with SLVERR or DECERR on the R or the B of its
       AtomicCompare, or a PTE read refused or answered with SLVERR or
       DECERR. One to six lookups of random kind (load, HLVX, store, AMO,
       fetch on a DTLB port or the ITLB port), privilege, SUM and MXR go to
       one 4 KiB page, most in the same cycle so that they merge, from other
       cores too with ``CTRL.SHARED_IDS`` set in the second half. Every
       answer must match the model (fault, cause, ``tval``, ``gpa``,
       ``implicit`` and the translation), a translated access must leave A
       set in each stage and a translated store D as well, and D may be set
       only where the model sets it for one of the round's lookups. The test
       prints the rounds of each regime, the lookups of each kind and
       privilege, the expected and seen outcomes, and for each PTE the
       rounds in which each refusal was met at the ports. It fails if a
       regime, access kind, privilege or expected cause is never seen, if an
       update refusal is never met at a leaf or a read refusal at any PTE,
       or if no refused D update or no permission fault in a round with a
       refused update is met at a leaf. About 15% of the rounds are aimed
       at a two-stage store whose VS leaf needs D only, with a load beside
       it, taking in turn the one of six kinds met least so far: the VS D
       update refused by each of ``allow`` = 0, ``atomic_ok`` = 0, SLVERR
       and DECERR, the VS table page without G-stage W, and a final G leaf
       without W. A seventh kind, a final G leaf without W under a refused
       VS D update, is counted where it occurs. The final G leaf may get D
       only once the VS leaf has it. The test counts the stores and the
       loads beside them for each of these seven kinds and fails if a kind
       has none. The first failing answer of each kind is printed with its
       stimulus. ``+rounds=N`` sets the number of
       rounds, and ``+order_trace`` prints each round's tables and
       refusals
   * - ``sys_gstage_refused_a``, ``sys_gstage_refused_a_c1s1w4d16``
     - the A update of the final G-stage leaf refused in six ways: the check
       port answers ``allow`` = 0 or ``atomic_ok`` = 0, or the AtomicCompare
       gets SLVERR or DECERR on its R or on its B. Under each, G-stage only
       (``vsatp`` Bare, ``hgatp`` Sv39x4) and two-stage (Sv39 over Sv39x4,
       VS leaf with A and D set): a store and an AMO to a leaf without W
       (cause 23), a fetch from a leaf without X (20) and a load of an
       execute-only leaf with ``mxr`` clear (21), each with the
       guest-physical address of the access and ``implicit`` = 0, then the
       load with ``mxr`` set and a load, store and fetch of a leaf with R, W
       and X, which take the access fault (5, 7, 1), and a load, a store and
       a fetch of a leaf without W sent in the same cycle (5, 23, 1). It
       begins with the store to ``4964e20548`` over the leaf ``6a50b81b``.
       The model's answer must equal the cause given here before a lookup
       is sent, every answer must match the model, and every case must meet
       its refusal
   * - ``sys_bare_g_dirty``, ``sys_bare_g_dirty_c1s1w4d16``
     - VS-stage D updates whose store to the VS PTE is translated in the step
       that decodes the VS leaf. With ``hgatp`` Bare and ``vs_adue`` set: a VU-mode
       store through the VS 2 MiB leaf ``13510005f`` (W and A set, D clear),
       then a store and a load that hit, a store and an AMO sent together
       through a 4 KiB leaf, and a store after a load has cached the clean
       2 MiB leaf. With ``hgatp`` Sv39x4: a store to the guest page of the VS
       root table, through a 4 KiB and a 2 MiB VS leaf, after a load has put
       the G leaf of that page in the walk cache, which the store walk must
       not read again. Every store must be answered as the model predicts,
       the leaf must end with only D changed, by one AtomicCompare where one
       store walks alone, and no assertion may fire, which the simulator's
       exit status reports
   * - ``sys_vsdirty_refused_d``, ``sys_vsdirty_refused_d_c1s1w4d16``
     - an AMO and a store through a VS leaf with W and A set and D clear,
       over a final G leaf with W and D clear, the VS D update refused in
       six ways (``allow`` = 0, ``atomic_ok`` = 0, SLVERR or DECERR on R or
       on B). Each takes the store access fault (cause 7, ``gpa`` 0), and
       the final G leaf gets no PTE-update check and no AtomicCompare and
       keeps D clear
   * - ``sys_vsdirty_refused_d_gro``, ``sys_vsdirty_refused_d_gro_c1s1w4d16``
     - the same refusals over a final G leaf without W, where the store
       access fault comes ahead of the guest-page fault, and the VS table
       pages mapped without G-stage W, where the store takes the guest-page
       fault of the VS PTE (``implicit`` = ``implicit_write`` = 1)
   * - ``sys_vsdirty_order``, ``sys_vsdirty_order_c1s1w4d16``
     - a store, an AMO and a store to a VS leaf with A clear, whose VS leaf
       and final G leaf both need D: the VS AtomicCompare (A and D in one
       when both are clear) comes before any access of the final G leaf,
       and both leaves end with D set
   * - ``sys_vsdirty_g_readonly``, ``sys_vsdirty_g_readonly_c1s1w4d16``
     - a store and an AMO over a final G leaf without W: VS-stage D is set,
       then the guest-page fault of the final address with ``implicit`` = 0
   * - ``sys_vsdirty_shared_walk``, ``sys_vsdirty_shared_walk_c1s1w4d16``
     - a load and a store on one walk with the VS D update refused in the
       six ways: the load is translated, the store takes the access fault,
       and the final G leaf gets A but not D
   * - ``sys_vsdirty_sum_merge``, ``sys_vsdirty_sum_merge_c1s1w4d16``
     - an S-mode store with SUM set behind a store walk whose VS leaf
       refuses the first store, with the VS D update refused: the second
       store takes its own access fault. In each of the six
       ``sys_vsdirty_*`` tests every answer must match the model, whose
       answer is first compared with the cause given here, and the D bits in
       memory and the order and addresses of the PTE-update checks,
       AtomicCompares and reads are checked
   * - ``sys_bench_shootdown``
     - single-page global fences of each kind under the L2-hit workload with
       80-cycle memory, against 48 cycles (R9)
   * - ``sys_bench_tag_policy``
     - a 1 GiB tag-policy invalidation under the L2-hit workload, against 400
       cycles and half the lookup rate (R11)
   * - ``sys_bench_walks``
     - walks over a 16 GiB guest footprint under Sv48x4 with 2 MiB G-stage
       pages and tables in one 64 MiB range, against one fill every 20
       cycles, and the per-core-ID and all-4 KiB readings reported beside it
       (R10)
   * - ``sys_bench_shootdown_missed``
     - one round of the shootdown benchmark against an acknowledgment within
       0 cycles, which must fail on ``shootdown_cycles`` alone

The stream tests check the starving rules of the interface specification on
every lookup. At most one operation may start after a lookup has waited
8,192 cycles, and no lookup may wait longer after the last operation than
the quiet time that the test's bound assumes, because the bound holds only
under that quiet time.

The benchmarks print each figure beside its target with ``MET`` or
``MISSED``, and a missed target fails the test. The walk benchmark's readings
with per-core IDs and with 4 KiB pages in both stages are misses listed in
``doc/known_issues.rst``, so they are printed and never fail. The figures of
the last run are listed there too.

ISA agreement
~~~~~~~~~~~~~

Spike is not served by the package registries this project builds from, so
Debian's RISC-V system emulator stands in for it as the ISA simulator
(``qemu-system-riscv64`` of the ``qemu-system-riscv`` package, version
10.0.13, machine ``virt``). Its ``rv64`` CPU offers the hypervisor extension
and, as CPU properties, every extension the block implements: Svnapot,
Svpbmt, Svinval, Svadu and Svade. The images run with ``-cpu
rv64,h=true,svnapot=true,svpbmt=true,svinval=true,svadu=true,svade=true``,
so ``menvcfg.ADUE`` and ``henvcfg.ADUE`` choose between Svadu and Svade for
each access. The program is built with ``gcc-riscv64-unknown-elf`` and needs
no C library.

Each image is made by ``dv/isa/isa_gen.sv``, which runs in the simulator. It
builds page tables with the model's table builder (``alp_pt_builder``) for
eight translation contexts: one Bare, and single-stage Sv39 or Sv48,
two-stage Sv39 or Sv48 over Sv39x4 or Sv48x4, and G-stage only, each with its
own root, ASID and VMID. Every page is mapped so that a correct translation
lands in a 4 MiB signature region of host memory, with random sizes from
4 KiB to 512 GiB, random permission, U, G, A, D and PBMT bits, and now and
then a reserved bit, the reserved PBMT, a misaligned superpage, N on a
superpage or with a bad PPN, W without R, a non-leaf PTE with A, D, U, N or
PBMT, a pointer at level 0, or an invalid PTE. The G stage maps the guest
window with one 1 GiB or 512 GiB leaf, 2 MiB leaves, or 4 KiB and 64 KiB
leaves, each with random fault bits, and some VS table pages get G-stage
flags that refuse the implicit access. Some contexts have a leaf table that
physical memory protection keeps read-only or refuses, which the model sees
as check-port refusals. For each of 300 accesses the generator draws the
context, the page, the kind (load, store, AMO or fetch), the privilege (M, S,
U, VS or VU), SUM and MXR of both levels, ADUE and PBMTE of ``menvcfg`` and
``henvcfg`` (the ``henvcfg`` bits only where the ``menvcfg`` bit is set), and
sometimes a non-canonical address or a guest-physical address beyond the G
stage. The model predicts every access in order with its A/D updates applied.
The generator writes the image and the access table as C source, and the
model's result table.

The runtime in ``dv/isa/runtime`` copies the image into memory and fills the
signature region so that every 8-byte word reads as a ``lui a0`` of its own
index followed by ``ebreak``. A load or an AMO returns the word, a fetch
executes it, and either tells where the access landed. A store writes a mark
that the runtime then finds in the region. For each access the runtime sets
``satp``, ``vsatp``, ``hgatp``, ``menvcfg``, ``henvcfg``, ``mstatus``,
``vsstatus`` and the PMP, clears every cached translation with
``sfence.vma``, ``hfence.vvma`` and ``hfence.gvma``, and enters the mode
with ``mret`` (through an ``sret`` in HS-mode for VS and VU) at a gadget page
that every context maps. For a VS-mode or VU-mode access, ``medeleg``
delegates access, page and guest-page faults and breakpoints to HS-mode,
whose handler records ``scause``, ``stval`` and ``htval`` and hands over to
M-mode with ``ecall``. Traps of the other modes go to M-mode directly. The
runtime prints a line per access over the UART,
and the values of the leaf PTEs the model read, and stops the emulator
through the virt test device. It then writes the model's PTE values back, so
a speculative A update cannot steer later accesses.

``dv/isa/compare.py`` compares the two tables on every access the model
predicted: the address where the access landed, or the cause, ``tval`` and
``htval``, and every watched PTE. It accepts an A bit that the simulator set
on an access that trapped, because Svadu allows speculative A updates, and
counts those. Any other difference fails the image.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Image
     - Checks
   * - ``isa_mix_1`` to ``isa_mix_6``
     - 300 random accesses each over all regimes, page sizes and faults above
   * - ``isa_vs_dirty``
     - stores to VS leaves with D = 0 whose G-stage leaf refuses the write,
       where VS-stage D is set before the G-stage fault
   * - ``isa_vs_dirty_refused``
     - the same, with the VS leaf table read-only, so the D update is refused
       and the store takes the access fault ahead of the G-stage check
   * - ``isa_amo_order``
     - AMOs to VS leaves without W or with D = 0, over G-stage leaves that
       refuse the write
   * - ``isa_mxr_tables``
     - VS table pages whose G-stage leaf is execute-only, with
       ``mstatus.MXR`` mostly set
   * - ``isa_table_no_write``
     - VS table pages whose G-stage leaf is read-only, holding leaves with A
       and D clear

The last three images check cases in which the emulator differs from the
model, and they stay in the list as known failures. The random images leave
those cases out: a two-stage AMO that meets a VS leaf with D = 0 and then a
faulting final G stage is made a load, a two-stage AMO that the VS stage
refuses is made a store, and VS table pages keep G-stage R and W. Each image
log counts these changes. The ``isa_vs_dirty`` image keeps D set in the
G-stage leaf of its VS table pages, because the emulator never sets it for
the walk's own store to a VS PTE.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Image
     - Emulator
     - Model and the specification
   * - ``isa_amo_order``
     - reports a guest-page fault of the final address where the VS stage
       refuses the AMO's write, and sets VS-stage D first
     - the VS-stage page fault comes first
   * - ``isa_mxr_tables``
     - applies ``mstatus.MXR`` to the G-stage check of implicit VS
       page-table reads
     - ``mstatus.MXR`` does not apply to them, a listed deviation that
       follows the ISA reference simulator
   * - ``isa_table_no_write``
     - updates VS-stage A and D through a G-stage page without W
     - the implicit write needs G-stage W and faults without it

The images cover Bare, Sv39, Sv48, Sv39x4 and Sv48x4, every page size
including 64 KiB Svnapot and 512 GiB pages in both stages, SUM and MXR at
both levels, the reserved PBMT encoding and PBMT with PBMTE clear, and A/D
under Svadu and Svade. They do not exercise HLV, HLVX and HSV, fences, tag
attributes or Svinval, and the emulator does not model the check port, so
refusals are made with PMP instead.

Configurations
~~~~~~~~~~~~~~

The testbenches take their sizes from defines, which the list entries set.
Entries without defines use the default configuration (8 cores, 4 slices,
16 walkers, 48 DTLB entries).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Testbench
     - Defines varied
   * - core front end
     - ``L1_TB_DTLB`` (16, 32, 64), ``L1_TB_SLICES`` (1, 2),
       ``L1_TB_WAITS`` (8)
   * - L2 slice
     - ``SLICE_TB_CORES`` (1, 2)
   * - walk subsystem
     - ``WALK_TB_AXI_IDS`` (8), ``WALK_TB_WALKERS`` (4) with
       ``WALK_TB_SLICES`` (1)
   * - memory port
     - ``MEM_TB_AXI_IDS`` (8)
   * - control block
     - ``CTRL_TB_CORES``, ``CTRL_TB_SLICES``, ``CTRL_TB_WALKERS``,
       ``CTRL_TB_DTLB`` (1, 1, 4, 16)
   * - shootdown controller
     - ``SD_TB_CORES``, ``SD_TB_SLICES``, ``SD_TB_QUEUE`` in three sets
       (1/1/default, 3/2/3, 2/4/1)
   * - tag-attribute engine
     - ``TAG_TB_CONTEXTS`` (2), ``TAG_TB_CACHE`` (4)
   * - top level
     - ``ALP_CORES``, ``ALP_SLICES``, ``ALP_WALKERS``, ``ALP_DTLB`` in five
       sets (1/1/4/16, 2/2/4/64, 8/2/16/16, 2/4/16/48, 8/1/4/64), each running
       smoke, PTE faults, guest faults, superpages, exhaustion, AXI error,
       random and reset. The G-stage PTE test also runs at 2/2/4/16, the
       high-address test at 1/1/4/16, and the AXI ID test with
       ``ALP_AXI_IDS`` at 8
   * - port rules
     - none. ``tb_iface`` fixes two cores, two slices, four walkers and 16
       DTLB entries
   * - system
     - 2/2/4/16, 1/1/4/16, 2/4/4/16, 2/1/4/16 and 1/2/4/64 for the fence,
       review, tag-policy, register and reset tests, 1/1/4/16 for the
       short directed test and the walk order tests, and 1/1/4/16 and
       2/2/4/16 for the fault order test

Cover points
------------

Each cover point names the tests that reach it. A directed test reaches its
case by construction. A random test reaches a case with some probability,
and those entries say "random".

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
     - ``top_smoke_unit``, ``top_merges``, ``top_asids``, ``walk_bare``
   * - Sv39
     - 4 KiB, 64 KiB, 2 MiB, 1 GiB, misaligned superpages
     - ``top_smoke``, ``top_superpages``, ``top_pte_faults``, ``walk_pages``
   * - Sv48
     - 4 KiB, 64 KiB, 2 MiB, 1 GiB, 512 GiB
     - ``top_asids``, ``top_superpages``, ``top_pte_faults``,
       ``walk_pages``, ``ref_selftest``, ``isa_mix_*`` (random)
   * - Sv39 over Sv39x4, Sv48 over Sv48x4
     - VS 4 KiB and 2 MiB over G 4 KiB and 2 MiB
     - ``top_guest_faults``, ``walk_two_stage``, ``walk_gpa``,
       ``sys_r1_gstage_fracture``
   * - Sv39 over Sv39x4, Sv48 over Sv48x4
     - VS 64 KiB and 1 GiB over G 4 KiB and 2 MiB
     - ``top_random_s1`` (random), ``sys_fence_random`` (random)
   * - Sv39 over Sv48x4
     - VS and G 64 KiB, 2 MiB, 1 GiB
     - ``top_superpages``
   * - G-stage only, Sv39x4 and Sv48x4
     - 4 KiB, 64 KiB, 2 MiB, 1 GiB, beyond the range
     - ``top_guest_faults``, ``walk_two_stage``, ``top_random_s1`` (random)
   * - Sv48x4 512 GiB G-stage leaf
     - final and implicit accesses, misaligned, A/D
     - ``walk_two_stage`` (G-stage only), ``ref_selftest``, ``isa_mix_*``
       (random), ``sys_terapage_g`` (G-stage only and under VS 1 GiB pages)
   * - Sv48 over Sv48x4, VS 512 GiB leaf
     - VS 512 GiB over G 1 GiB and 512 GiB
     - ``sys_terapage_vs``

Fault causes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cause
     - Covered by
   * - fetch, load, store access fault (1, 5, 7) from check-port denial,
       SLVERR, DECERR and a refused A update
     - ``top_pte_faults``, ``top_axi_error``, ``top_random_errors``,
       ``walk_sv39``, ``walk_sv48``, ``walk_ad``
   * - fetch, load, store page fault (12, 13, 15)
     - ``top_pte_faults``, ``top_perms``
   * - fetch, load, store guest-page fault (20, 21, 23) with ``htval``
     - ``top_guest_faults``, ``top_guest_write_protect``, ``walk_gpa``
   * - guest-page fault on an implicit page-table read
     - ``top_guest_faults``, ``walk_two_stage``
   * - guest-page fault on an implicit A/D write
     - ``walk_two_stage``, ``ref_selftest``, ``sys_s2_gstage_dirty``
   * - access fault from a reserved tag summary or descriptor
     - ``ref_selftest``, ``tag_basic``, ``sys_tag_policy``
   * - each waiter's own check ahead of a staged fault (VS check before a
       final G-stage fault, G check before a refused G-stage A update or a
       tag-table fault)
     - ``ref_selftest``, ``ref_consistency``, ``walk_two_stage`` through
       ``fill_match``, ``walk_gstage_a_refused``, ``top_merged_outcomes``
       (G-stage refusals), ``sys_fault_order`` (random, every refusal kind
       in every stage), ``sys_gstage_refused_a`` (refused G-stage A update of
       the final leaf). A directed test of the order in the response unit is
       not yet written.

PTE checks
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Check
     - Single-stage and VS stage
     - G stage
   * - V = 0, leaf and pointer
     - ``top_pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``top_guest_faults`` (leaf), ``ref_consistency``
   * - W = 1 with R = 0
     - ``top_pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``top_g_pte_faults``, ``ref_consistency``
   * - reserved bits 60:54
     - ``top_pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``top_g_pte_faults``, ``ref_consistency``
   * - PBMT with PBMTE clear, PBMT = 3, PBMT on a pointer
     - ``top_pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``top_g_pte_faults``, ``ref_consistency``
   * - N on a pointer, above level 0, with a bad PPN
     - ``top_pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``top_g_pte_faults``, ``ref_selftest`` (Svnapot 64 KiB)
   * - A, D or U on a pointer
     - ``top_pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``top_g_pte_faults``, ``ref_consistency``
   * - misaligned superpage
     - ``top_pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``top_guest_faults`` (2 MiB)
   * - pointer at level 0
     - ``top_pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``top_g_pte_faults``, ``ref_consistency``
   * - non-canonical address, address beyond the G-stage range
     - ``top_pte_faults``, ``walk_sv39``, ``walk_sv48``
     - ``top_guest_faults``
   * - G-stage leaf with U = 0
     - not applicable
     - ``top_guest_faults``
   * - misaligned 512 GiB leaf
     - ``walk_pages``, ``ref_selftest``
     - ``ref_selftest``

Accessed and dirty bits
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Covered by
   * - Svadu sets A, and D on store walks only, PTEs checked in memory
     - ``top_svadu_svade``, ``walk_ad``
   * - Svade: A = 0 faults every access, D = 0 faults stores only
     - ``top_svadu_svade``, ``top_pte_faults``, ``walk_ad``
   * - Svadu and Svade in the VS stage and the G stage separately
     - ``top_guest_faults``
   * - VS-stage A/D update sets G-stage D of the table page
     - ``sys_s2_gstage_dirty``
   * - refused A update (access fault), refused D update (store only)
     - ``top_pte_faults``, ``top_merged_outcomes``, ``walk_ad``,
       ``sys_fault_order`` (random)
   * - refused G-stage A update of the final leaf, by the check port or by
       an error on the AtomicCompare's R or B, behind the leaf's own check
     - ``walk_gstage_a_refused``, ``sys_gstage_refused_a``
   * - VS-stage D update after a final guest-physical address that needs no
       G-stage read (Bare G stage, G leaf cache hit)
     - ``sys_bare_g_dirty``
   * - a store that would fault on permission never sets D
     - ``walk_ad``, ``ref_selftest``, ``sys_s6_cow_store``
   * - AtomicCompare that loses to a software PTE write
     - ``top_ad_race``, ``walk_race``, ``mem_port``

Merges, resources and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Covered by
   * - same-page merges in the L1, across cores in the slice, stores only on
       store walks
     - ``merge``, ``fill_meet`` (core front end), ``slice_merge``,
       ``top_merges``, ``top_merged_outcomes``
   * - stores of different privilege or SUM on one page in the slice
     - ``slice_store_priv``
   * - stores of different privilege or SUM on one page in the L1 miss
       entries
     - ``store_priv``, ``store_priv_rounds`` (core front end),
       ``sys_store_priv_l1``, ``sys_store_priv_l1_stream``
   * - an answered miss sent again while its slice entry still answers
       another core
     - ``slice_answered_resend``
   * - private IDs keep cores apart in the slice, merges and walk caches
     - ``slice_merge``, ``slice_random``, ``sys_s4_private_ids``
   * - L1 miss entries and waiting buffer full
     - ``miss_exhaust``, ``miss_loop``, ``top_exhaustion``
   * - slice miss entries full, parked misses and their order
     - ``slice_park``, ``slice_park_order``, ``slice_park_starve``,
       ``top_exhaustion``, ``sys_park_stream``
   * - link credits exhausted, fill links and walk port stalled
     - ``slice_credit``, ``slice_link_space``, ``top_exhaustion``
   * - L1, slice and walk-cache replacement
     - ``plru`` (core front end), ``slice_plru``, ``walk_cache_fill``
   * - more walks than contexts, all AXI IDs out
     - ``walk_exhaust``, ``walk_exhaust_ids8``, ``mem_port``,
       ``top_axi_ids8`` (eight IDs)
   * - AXI error on one walk among many
     - ``top_axi_error``, ``top_random_errors``, ``walk_error``,
       ``top_axi_ids`` (more than eight IDs held)
   * - AXI error on one walk while a shootdown is pending
     - ``walk_error`` (unit), ``sys_axi_error_walks``
   * - APB register map, queue full, refused accesses
     - ``ctrl``, ``ctrl_count_wrap``, ``sys_regs``

Invalidations
~~~~~~~~~~~~~

The units apply every kind from their own invalidation-channel models. At the
top level the fences come through the fence ports and the APB command queue.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Kind
     - Units
     - Top level
   * - SFENCE.VMA by address and ASID, by ASID, all
     - ``inv_kinds``, ``slice_inv_race``, ``walk_inv``,
       ``shootdown_random``
     - ``sys_fence_random``, ``top_smoke_unit``, ``sys_bench_shootdown``,
       ``sys_global_asid_fence`` (global pages)
   * - HFENCE.VVMA by address, by ASID
     - ``inv_kinds``, ``slice_inv_race``, ``shootdown_random``
     - ``sys_fence_random``, ``sys_bench_shootdown``
   * - HFENCE.GVMA by address, by VMID, all
     - ``inv_kinds``, ``slice_inv_race``, ``walk_inv``,
       ``walk_gvma_leaf``, ``shootdown_random``
     - ``sys_fence_random``, ``sys_r1_gstage_fracture``,
       ``sys_bench_shootdown``
   * - tag policy by range and in full
     - ``inv_kinds``, ``slice_inv_race``, ``walk_inv``, ``tag_epoch``,
       ``tag_random``, ``shootdown_random``
     - ``sys_tag_policy``, ``sys_r1_tag_fracture``, ``sys_r1_1g_pieces``,
       ``sys_bench_tag_policy``
   * - local and global operations, Svinval, ``FENCE_INVAL_IR``
     - ``inv_kinds`` (local of another core), ``shootdown_random``,
       ``shootdown_barrier``
     - ``sys_fence_random``
   * - fence without an address clears walk-cache pointers
     - ``walk_inv``
     - ``sys_fence_random``
   * - stale walk restarts, far-behind epochs
     - ``walk_inv``, ``r2_stale_fill``
     - ``sys_r2_stale_fill`` (stale fill). Far-behind epochs are not yet
       reached at the top level.
   * - starvation guard after four restarts
     - ``walk_starving``, ``shootdown_starve``
     - ``sys_s5_gvma_stream``, ``sys_walk_op_stream``

Reset
~~~~~

The block has one reset, so each reset alone is ``rst_ni``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Covered by
   * - reset in mid-traffic
     - ``top_reset``, ``top_reset_initreg``, ``sys_reset``,
       ``reset_mid_traffic``, ``slice_reset``, ``walk_reset``, ``mem_port``,
       ``ctrl`` (in an access phase), ``shootdown_reset``, ``tag_reset``,
       ``iface_ports``
   * - access in the first cycle after reset
     - ``top_reset``, ``sys_reset``, ``top_smoke_unit``,
       ``reset_first_cycle``, ``reset_mid_traffic``, ``slice_reset``,
       ``walk_reset``, ``mem_port``, ``ctrl``, ``shootdown_reset``,
       ``iface_ports`` (lookup, fence and APB ports together)

Design review cases
~~~~~~~~~~~~~~~~~~~

The cases are described in ``doc/design_review.rst``. The L1 cases run in
``l1_seed1`` and the other L1 entries without ``+TEST``.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Id
     - Covered by
     - Still to write
   * - R1
     - L1 case ``inv_kinds`` (fractured superpage), ``slice_inv_race``
       (leaves held as pieces), ``sys_r1_gstage_fracture``,
       ``sys_r1_tag_fracture``, ``sys_r1_1g_pieces``, ``sys_terapage_vs``,
       ``sys_terapage_g``, ``slice_leaf512_guest`` (512 GiB leaves)
     - none
   * - R2
     - L1 case ``r2_stale_fill``, ``sys_r2_stale_fill``,
       ``sys_leaf_tag_window``
     - none
   * - R3
     - ``top_guest_write_protect``, L1 case ``walk_required``,
       ``slice_random``
     - none
   * - R4
     - ``top_merged_outcomes``, ``top_svadu_svade``, ``walk_ad``
     - none
   * - R5
     - L1 case ``r5_load_store``, ``top_svadu_svade``
     - none
   * - R6
     - ``slice_inv_race``, ``slice_inv_race_4sets`` (every sweep position),
       the slice pipeline model (``make model``, outside ``make test``)
     - none
   * - R7
     - ``tag_r7_table_end``, ``sys_r7_table_end``
     - none
   * - R8
     - ``top_bench_l2hit``, ``slice_smoke``
     - none
   * - R9
     - ``slice_inv_race``, ``top_smoke_unit``, ``sys_bench_shootdown``
     - none
   * - R10
     - ``sys_bench_walks`` (every reading)
     - none
   * - R11
     - ``slice_throughput``, ``sys_bench_tag_policy``
     - none
   * - R12
     - ``make synth`` (the slice report holds two ``fakeram7_128x64`` macros
       per way, eight in all)
     - none
   * - S1
     - ``tag_s1_region_race``
     - none
   * - S2
     - ``walk_two_stage``, ``sys_s2_gstage_dirty``
     - none
   * - S3
     - ``slice_smoke``, L1 case ``r5_load_store``, ``top_svadu_svade``,
       ``sys_s3_remap_d0``, ``sys_s3_superpage_over_pieces``, and assertions
       in the L1 CAM and the slice that no lookup meets two entries
     - ``iface_super_pieces`` and ``iface_super_pieces_shared`` fail: a
       2 MiB install over a global 4 KiB piece of another leaf
   * - S4
     - ``slice_merge``, ``slice_random``, ``sys_s4_private_ids``
     - none
   * - S5
     - ``shootdown_starve`` (flag driven by the testbench),
       ``walk_starving`` (flag after four restarts), ``l1_starving``
       (miss-entry flag), ``sys_s5_gvma_stream`` (a stream of
       single-page HFENCE.GVMA operations against walks)
     - none
   * - S6
     - ``walk_ad``, ``ref_selftest``, ``sys_s6_cow_store``,
       ``l1_store_priv``, ``l1_store_priv_rounds``, ``slice_store_priv``
     - none

Requirement corner cases
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Covered by
   * - an invalidation between a leaf read and its tag join
     - ``tag_epoch``, ``tag_random`` (random), ``sys_tag_policy`` (random),
       ``sys_leaf_tag_window`` (every cycle of the window)
   * - a policy change over part of a cached 2 MiB entry
     - ``sys_tag_policy``, ``sys_r1_tag_fracture``
   * - a guest page-table address that faults in the G stage
     - ``top_guest_faults``, ``walk_two_stage``
   * - an AXI error on one walk while fifteen others and a shootdown are
       pending
     - ``walk_error`` (unit), ``sys_axi_error_walks``
   * - an AtomicCompare A update that loses to a software PTE write
     - ``top_ad_race``, ``walk_race``

Targets
~~~~~~~

The figures of the last run, and any target missed, are listed in
``doc/known_issues.rst``. The targets are constants of ``alp_tb_pkg``, and
each carries the name that ``+target_NAME`` and ``expect_miss`` take.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Target
     - Name
     - Test
   * - L2 hits: 3.5 fills per cycle
     - ``l2hit_rate``
     - ``top_bench_l2hit``
   * - L2 hits: median latency 8 cycles or less
     - ``l2hit_latency``
     - ``top_bench_l2hit``
   * - walks: one fill every 20 cycles under Sv48x4
     - ``walk_cycles``
     - ``sys_bench_walks``
   * - single-page global shootdown within 48 cycles
     - ``shootdown_cycles``
     - ``sys_bench_shootdown``, ``top_smoke_unit`` (idle block)
   * - 1 GiB tag-policy invalidation within 400 cycles
     - ``tag_sweep_cycles``
     - ``sys_bench_tag_policy``, ``slice_throughput`` (one slice)
   * - lookups at half their rate or more during that invalidation
     - ``tag_lookup_share``
     - ``sys_bench_tag_policy``, ``slice_throughput`` (one slice)

Sign-off outside CI
-------------------

Two targets run before a release rather than on every landing, because they
take from tens of minutes to hours and much of the machine's memory.
``make synth`` synthesizes the whole top and every unit at full size.
``make pnr`` lays out the units one at a time from their synthesis netlists,
with the port budgets of ``syn/alp_unit.sdc`` standing in for each unit's
neighbours. A unit passes when all of the following hold after routing:

- every signal net is routed,
- the router reports no DRC violation after its last iteration,
- setup slack at the slow corner (WC) and hold slack at the fast corner (BC)
  are zero or more, with the clock at 2,604 ps,
- every port but the clock has both a minimum and a maximum delay in the
  routed constraints, each counted from the clock pin of the earliest or the
  latest flop of the unit's own tree, as chosen after clock-tree synthesis.

``syn/layout/layout_report.py`` reads these figures from the flow's reports
and logs. A missing report, a missing figure or a line that it cannot read
fails the unit. ``make pnr`` lays out every unit it was given before it fails,
and the results of the last run are kept in the README and
``doc/known_issues.rst``.

Limits of the comparison
------------------------

One case lies outside ``ref_consistency``, and in it a merged waiter's
answer can differ from ``predict``. A waiter whose ``mstatus.MXR`` differs
from the walk's can meet a different G-stage result for the walk's
page-table reads. No test is written to reach it, and the top-level tests
that draw ``mstatus.MXR`` per lookup keep the G-stage table pages readable.
A merged store never has a privilege that the starting store lacked,
because neither the L1 miss entries nor the slice merge such stores.

Mutants
-------

``make mutants`` checks that the tests can fail. ``dv/mutants/mutants.tsv``
holds 34 deliberate test bugs across the L1, the slice, the crossbar, the
walk subsystem, the memory port, the control block, the shootdown
controller and the tag engine, each with the list entry that must catch it.
Each one is applied to a copy of the tree and its test is run there. A mutant
counts as caught when its test fails. M23 carries a waiver, because
equivalence checking shows it equal to the design. The target reports the
mutants caught, waived and missed.

Thirty rows were drawn by ``dv/mutants/draw.py``. Rows M34 to M36 were
written by hand for the order of a two-stage store, in which the VS leaf's D
update comes before the final G-stage translation. Row M37 was written by
hand for the L1 key compare of address bits 55:50. These four are outside
the drawn set, and their class follows the rule of the draw script.

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Row
     - Fault
     - Test
   * - M34
     - A refused D update of the VS leaf is staged after the G stage, so its
       store access fault loses to a G-stage fault.
     - ``walk_vs_dirty_refused``
   * - M35
     - The response check puts only a page fault of the VS stage ahead of the
       G-stage check, so a failed VS D update is ordered after it.
     - ``top_vs_dirty_order``
   * - M36
     - A failed VS D update no longer stops the D update of the final G leaf.
     - ``walk_vs_dirty_refused``
   * - M37
     - The L1 compares address bits 55:50 of translated entries and drops
       them from Bare entries, so a Bare page hits the entry of a page that
       differs only in those bits and an upper-half virtual address never
       hits the L1.
     - ``top_high_addresses``

Coverage
--------

``make coverage`` measures line, branch and cover-point coverage of the RTL
under Verilator. It reads ``dv/coverage/coverage.list``, which has the same
format as a test list. Lines with the same file list, top and defines share
one build, and every test of a build runs from its one binary with its own
seed and plusargs. The file lists in ``dv/coverage`` add the cover-point
modules to a testbench's own list. The target then merges the data of every
run and writes ``build/coverage/report.txt``.

To keep the builds short, every test of the top-level and system testbenches
runs in a process of its own, so the C++ of each test is a function of its
own, and the C++ is compiled at ``-O0`` in split files, grouped into eight
compile units of each kind (``--groups``). Each build is translated by
Verilator and then compiled in a second step, and the runs of a build start as
soon as it is compiled. Builds and runs share the memory that make's job slots
leave, at 4 GB a translation, 3.5 GB a compile job (``--build-jobs`` jobs at
most, 4 by default) and 1 GB a run, with 1.25 GB kept for each slot, and at
most ``JOBS`` runs go at once. They take no job slot of their own (see the
README on ``make ci``).

To measure part of the list, run ``python3 dv/coverage/run.py --list FILE
--build DIR --jobs N`` with a list of your own lines, or ``make coverage
COVERAGE_LIST=FILE COVERAGE_ARGS=--target=0``. ``--keep`` adds the runs to
the data already in ``DIR``.

Only the files under ``rtl/`` count. A line is hit when any coverage point on
it was reached, and the branches are Verilator's ``if``, ``else``, ``elsif``,
``case`` and ``?:`` arms. Every exclusion stands in
``dv/coverage/coverage.vlt`` with its reason above it, and the report lists
them. The target is 90% of the lines and 90% of the branches over the whole
RTL. The report gives each figure with ``MET`` or ``MISSED``. The target fails
when a build or a run fails, when no data or no cover point is written, or
when a section of the report is missing. A figure under 90% does not fail it
and is listed in ``doc/known_issues.rst``.

The report has these sections:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Section
     - Contents
   * - Builds
     - each build with its time, or its failure
   * - Runs
     - each run with ``PASS`` or ``FAIL`` and its time
   * - Lines and branches
     - hit and total lines and branches of every RTL file
   * - Total
     - the totals against the target
   * - Cover points
     - every cover property, hit or ``MISSED``, with its count summed over
       all instances and runs
   * - Exclusions
     - every exclusion with its reason

Cover properties
~~~~~~~~~~~~~~~~

The cover points of the tables above are written as cover properties in
``dv/coverage/alp_cover_*.sv``, one module per unit, each bound into its unit.
They watch the unit's ports and pipeline registers, so a point counts in the
unit testbench and at the top level alike. The report names a point by its
module and label, for example ``alp_cover_walk.cp_sv48_2m``. Verilator does
not write covergroup bins into its coverage data, so no covergroups are used.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Table
     - Cover properties
   * - Page sizes and regimes
     - ``alp_cover_walk``: ``cp_bare_1g``, ``cp_bare_beyond_pa``,
       ``cp_sv39_{4k,64k,2m,1g}``, ``cp_sv48_{4k,64k,2m,1g}``,
       ``cp_two_vs4k``, ``cp_two_vs2m_g4k``, ``cp_two_vs2m_g2m``,
       ``cp_two_vs64k``, ``cp_two_vs1g``, ``cp_two_sv39_over_sv48x4``,
       ``cp_two_sv48_over_sv48x4``, ``cp_gonly_{4k,64k,2m,1g}``,
       ``cp_g_beyond_range``, ``cp_g_leaf_512g``
   * - Fault causes
     - ``alp_cover_front``: ``cp_{fetch,load,store}_access``,
       ``cp_{fetch,load,store}_page``, ``cp_{fetch,load,store}_guest``,
       ``cp_guest_implicit_read``, ``cp_guest_implicit_write``,
       ``cp_staged_fault_fill``. ``alp_cover_tag``: ``cp_tag_table_fault``
   * - PTE checks
     - ``alp_cover_walk``, with ``vs`` for the single stage and the VS stage
       and ``g`` for the G stage: ``cp_{vs,g}_pte_v0``,
       ``cp_{vs,g}_pte_w_no_r``, ``cp_{vs,g}_pte_reserved``,
       ``cp_{vs,g}_pte_pbmt``, ``cp_{vs,g}_pte_napot``,
       ``cp_{vs,g}_pte_pointer_adu``, ``cp_{vs,g}_pte_misaligned``,
       ``cp_{vs,g}_pte_pointer_level0``, ``cp_vs_noncanonical``,
       ``cp_g_beyond_range``, ``cp_g_leaf_no_u``, ``cp_vs_leaf_512g``,
       ``cp_g_leaf_512g``
   * - Accessed and dirty bits
     - ``alp_cover_walk``: ``cp_svadu_a_update``, ``cp_svadu_d_update``,
       ``cp_svade_a_clear``, ``cp_svade_d_clear``, ``cp_svade_a_clear_g``,
       ``cp_vs_update_sets_g_d``, ``cp_update_refused``,
       ``cp_s6_store_leaf_without_w``, ``cp_amo_lost_race``.
       ``alp_cover_mem``: ``cp_update_check``, ``cp_atomic_refused``
   * - Merges, resources and errors
     - ``alp_cover_front``: ``cp_l1_merge``, ``cp_l1_miss_entries_full``,
       ``cp_l1_port_stalled``. ``alp_cover_slice``: ``cp_slice_merge``,
       ``cp_slice_merge_private_ids``, ``cp_slice_miss_entries_full``,
       ``cp_slice_park``, ``cp_slice_fill_link_stalled``,
       ``cp_slice_walk_port_stalled``, ``cp_slice_super_replace``.
       ``alp_cover_walk``: ``cp_all_contexts_busy``,
       ``cp_error_among_fifteen``. ``alp_cover_mem``: ``cp_all_ids_out``,
       ``cp_check_denied``, ``cp_slverr``, ``cp_decerr``,
       ``cp_error_among_many``, ``cp_r_and_b_together``. ``alp_cover_top``:
       ``cp_axi_error_during_shootdown``, ``cp_apb_refused``
   * - Invalidations
     - ``alp_cover_shootdown``: ``cp_sfence_address_asid``,
       ``cp_sfence_asid``, ``cp_sfence_all``, ``cp_hfence_vvma_address``,
       ``cp_hfence_vvma_asid``, ``cp_hfence_gvma_address``,
       ``cp_hfence_gvma_vmid``, ``cp_hfence_gvma_all``,
       ``cp_global_operation``, ``cp_local_operation``,
       ``cp_inval_ir_barrier``, ``cp_tag_policy_command``,
       ``cp_starvation_hold``. ``alp_cover_front``: ``cp_l1_sfence``,
       ``cp_l1_hfence_vvma``, ``cp_l1_hfence_gvma``, ``cp_l1_tag_policy``,
       ``cp_l1_local_operation``. ``alp_cover_slice``: ``cp_slice_sfence``,
       ``cp_slice_hfence_vvma``, ``cp_slice_hfence_gvma``,
       ``cp_slice_tag_policy``, ``cp_slice_flash_clear``.
       ``alp_cover_walk``: ``cp_fence_no_address``,
       ``cp_stale_walk_restart``, ``cp_walk_starving``
   * - Reset
     - ``alp_cover_front``: ``cp_reset_mid_traffic``,
       ``cp_lookup_first_cycle``
   * - Design review cases
     - R1 ``cp_r1_piece_fill``, R2 ``cp_r2_stale_fill_dropped``, R3
       ``cp_r3_walk_required``, R4 ``cp_r4_store_only_failure``, R5
       ``cp_r5_store_after_load`` (``alp_cover_front``), R6
       ``cp_r6_fill_during_operation``, R8 ``cp_r8_l2_hit``, R9
       ``cp_r9_gvma_address``, R11 ``cp_r11_sweep_with_hits``
       (``alp_cover_slice``), R7 ``cp_r7_1g_as_2m``, S1
       ``cp_s1_policy_during_read`` (``alp_cover_tag``), R10
       ``cp_all_contexts_busy``, S2 ``cp_vs_update_sets_g_d``, S5
       ``cp_walk_starving`` and ``cp_starvation_hold``, S6
       ``cp_s6_store_leaf_without_w``, S4 ``cp_slice_merge_private_ids``
   * - Requirement corner cases
     - ``cp_inv_between_leaf_and_join``, ``cp_policy_part_of_region``
       (``alp_cover_tag``), ``cp_guest_implicit_read``,
       ``cp_error_among_fifteen``, ``cp_axi_error_during_shootdown``,
       ``cp_amo_lost_race``

In ``alp_cover_mem`` an AXI ID counts as held from its AR or AW until its
last response, which is R for a read and the later of R and B for an
AtomicCompare, so ``cp_all_ids_out`` and ``cp_error_among_many`` count IDs and
not beats.

Some cover points are not events of the design and have no cover property:
R12 and the targets are figures of synthesis and of the benchmarks, the
far-behind epoch at the top level and the S3 duplicate install are checked
by the unit testbenches' own counters and assertions, and the cases that only
the reference model reaches (``ref_selftest``, ``ref_consistency``) are not
design events. The tag-table cover points stand in for the reserved encodings
too, because a tag-table fault and a refused G-stage A update of the final
leaf look the same at the engine's output.

Formal proofs
-------------

The proofs run on single units at a small configuration: two cores, one
slice, two walkers, two tag contexts, four AXI IDs and walk caches of two
entries each. Each unit is wrapped in a harness under ``formal/`` that
constrains its inputs with assumptions and instantiates a property module.
The same property module is bound into the unit testbench, where its
concurrent assertions run in the simulator. Every property is written twice
in that module: as a clocked assertion of one expression over helper
counters and shadow registers, which the proof tools read, and as ordinary
concurrent SVA for simulation. The proof tools read the RTL with
``SYNTHESIS`` defined, so the assertions inside the units are not part of
the proofs.

The invalidation and merged-miss proofs, and how their units fit together,
are described in ``doc/formal.rst``.

Run every proof with ``make formal``, or without the top Makefile::

   make -f formal/formal.mk -j4 formal

Each proof prints its engine, run time and result, and its files are kept in
``build/formal/<unit>-<task>/``. The target fails on any failed, undecided
or timed-out proof. Each proof's limit is set in its ``.sby`` file.

Environment
~~~~~~~~~~~

The harnesses reset the unit in the first cycle only. The other sides of
each port follow these rules.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Assumption
   * - memory-port requesters
     - a stalled request is held unchanged, and a requester reuses a
       source only after its response (four sources per requester, two in
       the reduced proofs)
   * - check port
     - ready within 2 cycles, one answer per sent check, in order, 1 to 3
       cycles after the check was sent
   * - AXI subordinate
     - AR, AW and W ready within 2 cycles, R and B only for an outstanding
       ID, B only after the W of its AW, R and B held while stalled, and
       an answer within 4 cycles of the address (or of W for B)
   * - walk requests
     - held while stalled, one walk per slice miss entry at a time
   * - walk results and memory requests
     - ready within 2 cycles
   * - walker memory answers
     - one answer per accepted access, 1 to 3 cycles after it, with any
       data and fault
   * - invalidation channel
     - held with a stable payload until the walker acknowledges

Results
~~~~~~~

The run times were measured with four proofs in parallel, except that of
``mem_port-responses``, which was measured with one other proof running on
a machine shared at a load average near 30.

.. list-table::
   :header-rows: 1
   :widths: 30 22 16 16 16

   * - Property
     - Proof
     - Engine
     - Depth
     - Time
   * - no AR or AW carries an outstanding ID, and AR and AW never share
       an ID
     - ``mem_port-ids``
     - PDR
     - unbounded
     - 6 s
   * - each memory-port response answers an accepted request of its own
       requester and source, and responses never outnumber requests
     - ``mem_port-responses``
     - k-induction
     - unbounded
     - 19 s
   * - every accepted memory-port request is answered within 15 cycles
     - ``mem_port-bound``
     - BMC
     - 25 cycles
     - 18 s
   * - a walk context is allocated only when idle, a context has at most
       one memory access outstanding, a memory answer finds its context
       waiting, a walk result answers an accepted walk, and a context ready
       to step waits at most 9 cycles for its grant, counted in every cycle
       with stalled ports
     - ``walk_sched-safety``
     - BMC
     - 20 cycles
     - 112 s
   * - a context ready to step waits at most 9 cycles for its grant and
       loses at most two grants, counted in every cycle with operations at
       the highest rate
     - ``walk_bound-grant_inv``
     - k-induction
     - unbounded
     - 187 s

The bound proof uses a reduced memory port (two sources per requester, two
AXI IDs, a check queue of two and one atomic slot), because its counting
does not converge at the full small configuration within the time limit.
The response proof is an induction at the full small configuration, and
its helper invariants are given in ``doc/formal.rst``. The bound proof also
uses the fastest environment
(every ready asserted, check and memory answers after one cycle). The
bound of 15 cycles is tight there, because a 14-cycle bound fails. With
slower answers the bound grows by the added check and memory latency of the
requests queued ahead, and it is checked in simulation with a bound of 4096
cycles.

Whole walks of every regime, two-stage walks included, have proved bounds
with both contexts walking, which the formal proofs document gives under
"Walk bound" with their memory latency. With invalidations the same bounds
are proved counted from the acknowledgment of the last operation, and the
wait of a refused walk request is bounded too.

Properties in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

The file lists in ``formal/sim/`` add the property modules and their bind
files to the unit testbenches. Run them like any other test::

   tools/sim_run.sh build/formal/sim/mem_port.log formal/sim/mem_port_sva.f tb 1
   tools/sim_run.sh build/formal/sim/walk.log formal/sim/walk_sched_sva.f tb 1 +test=walk_random

In simulation the response bound is 4096 cycles for the memory port and
65,535 cycles for a walk, which allows for invalidations that restart walks.

Not yet proved
~~~~~~~~~~~~~~

The following properties have no proof yet:

* the L2 slice fill bound of a parked miss with invalidations on (it is
  proved with invalidations off),
* the other parts listed under "Not covered" in ``doc/formal.rst``,
* the walk scheduler's grant bound in every cycle with stalled ports
  beyond 20 cycles (without stalls it is proved without depth limit), the
  whole-walk bounds with stalled ports, and the walk bounds at memory
  latencies other than 2 and 15 cycles,
* every core lookup answered within a bound while invalidations run, and
  the steps of the chain from a lookup to its answer that no proof
  discharges (the formal proofs document lists them under "Chain from a
  lookup to its answer").

Netlist sign-off
----------------

Two checks tie the netlists to the RTL. Both run outside CI, because they
need the flow under ``FLOW_HOME`` and take minutes per unit.

Equivalence of the routed netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make equiv`` proves each routed netlist of ``make pnr`` equivalent to the
RTL of its unit. The units are those that ``make synth`` builds alone, and
``UNIT=`` picks one or more of them. The netlist of unit ``U`` is read from
``$(PNR_DIR)/U/results/asap7/U/base/6_final.v``, and the hints are those of
the synthesis run that the layout started from
(``$(PNR_DIR)/../synth/U/hints``). ``EQUIV_NETLIST`` and ``EQUIV_HINTS``
take other patterns, with ``%`` standing for the unit, for example::

   make equiv UNIT=alp_l2_slice PNR_DIR=/path/to/build/pnr
   make equiv EQUIV_NETLIST='$(SYNTH_DIR)/%/%.v' EQUIV_HINTS='$(SYNTH_DIR)/%/hints'

The second form proves the netlists of ``make synth`` instead.

The proof is sequential. Every power-up state of the netlist must give the
same outputs as some state of the RTL, cycle by cycle and for every input
sequence, and an unknown value of the RTL does not excuse a difference.
Registers need not pair up by name, so the layout's buffering, resizing and
clock tree, and the register merging of synthesis, are all allowed. The RAM
macros are compared at their pins, and each clock gate stands for the enable
of the flops behind it. A unit passes only when the checker proves the
equivalence within its time budget (1,800 s). A difference, an input that
the checker refuses, no answer in time or a missing netlist or hints folder
fails the unit and the target. The proof does not cover timing, clock skew
or glitches on the clock and reset nets. Each unit keeps its job, log and
report in ``build/equiv/U/``, and ``build/equiv/summary.txt`` lists the
verdicts.

The routed small top, ``alp_gls_top`` (one core, one slice, four walkers,
16 DTLB entries), is compared in the same way with one difference: both
designs start from ``rst_ni`` held low for two cycles
(``EQUIV_TOP_RESET``, ``EQUIV_TOP_RESET_CYCLES``) instead of from every
power-up state, because the whole top's behaviour after power-up without a
reset is not defined by the interface. Its memory limit is 16 GB
(``EQUIV_RSS_GB``).

Gate-level test
~~~~~~~~~~~~~~~

``make gls`` synthesizes the top at the smallest tested configuration (one
core, one slice, four walkers, 16 DTLB entries, all else default) and runs
system tests on the netlist. The synthesis top is ``alp_gls_top`` in
``dv/gls/``, which builds the configuration struct from the defines
``ALP_CORES``, ``ALP_SLICES``, ``ALP_WALKERS`` and ``ALP_DTLB`` and gives
every core port as one packed vector. The synthesis reads the same defines,
so no RTL file changes. In simulation the harness instantiates
``alp_gls_dut`` (``+define+ALP_DUT=alp_gls_dut``), which has the ports of
``alp_top`` and maps them onto those vectors, and refuses to elaborate if
the harness configuration differs from the build.

Each test first runs on the RTL through the same two wrappers and must pass
there, so a fault in the port mapping shows up before the netlist runs. The
netlist then runs with the ASAP7 cell models and the RAM macro model, with
no delays and no timing checks. No random start is given, so every flop
and RAM word starts unknown and only the reset makes it known. The harness
checks that every ready and valid output is low while reset is asserted and
that every control output is known, and every payload whose valid is set,
from the first cycle after reset. Responses are checked against the
reference model as in every system test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - ``short_paths`` (seed 1)
     - cold single-stage walks, a cold two-stage walk, an L2 hit for every
       walked page, an SFENCE.VMA and an HFENCE.GVMA after remaps, and
       strict lookups after them
   * - ``fence_random`` (seed 4, 120 rounds)
     - every fence kind and Svinval groups racing random lookups and PTE
       changes, as ``sys_fence_random_c1s1w4d16``

Netlist results
~~~~~~~~~~~~~~~

The table gives the last run of ``make equiv`` on the routed netlists of
the nine units and of the small top. Times are wall-clock seconds of the
whole check on two threads of a shared eight-core machine. A result holds only for the RTL that
it was run on, so a change to a unit's RTL needs a new layout and a new
proof, and a change anywhere in the top needs a new ``make gls``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Routed netlist (instances)
     - Result and time
   * - ``alp_ctrl``
     - 2,468
     - equivalent, 2 s
   * - ``alp_inv_net``
     - 9,539
     - equivalent, 3 s
   * - ``alp_mem_port``
     - 8,802
     - equivalent, 4 s
   * - ``alp_shootdown``
     - 8,814
     - equivalent, 6 s
   * - ``alp_tag_engine``
     - 40,229
     - equivalent, 32 s
   * - ``alp_xbar``
     - 259,845
     - equivalent, 29 s
   * - ``alp_walk_sched``
     - 124,865
     - equivalent, 231 s
   * - ``alp_l2_slice``
     - 130,062
     - equivalent, 186 s
   * - ``alp_core_front``
     - 138,836
     - equivalent, 102 s
   * - ``alp_gls_top`` (whole top, 1 core, 1 slice)
     - 345,143
     - equivalent from a two-cycle reset, 518 s

The last ``make gls`` took 1.8 minutes, 1.4 of them in synthesis of the
301,891-cell netlist (83,905 flops). Both tests passed on the RTL and on the
netlist.

.. list-table::
   :header-rows: 1

   * - Test
     - RTL
     - Netlist
     - Netlist run time
   * - ``short_paths``
     - pass
     - pass: 20 lookups, 31 PTE and tag reads, 5 L2 hits, 2 fences
     - 4 s
   * - ``fence_random``
     - pass
     - pass: 5,180 lookups, 230 fences, 175 shootdowns
     - 15 s
