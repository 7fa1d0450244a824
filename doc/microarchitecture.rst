Alappuzha-TLB microarchitecture
===============================

The block runs on one clock and one active-low asynchronous reset. Each core
has a front end with a data TLB, an instruction TLB and a fault and response
unit. Misses cross a crossbar to one of the L2 slices, chosen by the address
bits above 2 MiB. A slice that misses hands the walk to the walk scheduler,
which runs the walks over three walk caches and one AXI5 memory port. A
decoded leaf passes through the tag-attribute engine, which joins its tag
attributes, and fills the slice and every L1 that waits for it. The shootdown
controller runs every invalidation, one at a time, on an invalidation channel
of its own.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Instances
     - Storage
   * - core front end
     - ``alp_core_front``
     - one per core
     - none of its own
   * - L1 TLB
     - ``alp_l1_tlb``
     - DTLB and ITLB per core
     - entries, PLRU and miss entries in flops
   * - fault and response
     - ``alp_resp``
     - one per core
     - waiting requests in flops
   * - crossbar
     - ``alp_xbar``, ``alp_link_buf``
     - one
     - a two-entry receive buffer per link
   * - invalidation network
     - ``alp_inv_net``
     - one
     - registered broadcast and acknowledgments
   * - L2 slice
     - ``alp_l2_slice``
     - ``NumSlices``
     - four way RAMs of 128 x 128 bits; valid, PLRU and filter bits and a
       32-entry superpage CAM in flops
   * - walk scheduler
     - ``alp_walk_sched``
     - one
     - walk contexts, age matrix
   * - walk caches
     - ``alp_walk_cache``
     - VS non-leaf, G non-leaf, G leaf
     - 32, 32 and 128 entries in flops
   * - memory port
     - ``alp_mem_port``
     - one
     - AXI ID free list, requester table, check queue
   * - top level
     - ``alp_top``
     - one
     - none

Arrays larger than 4,096 bits go through the RAM wrapper ``alp_ram_sp``,
which has a behavioural model for simulation and maps to the PDK's macros in
layout. Only the L2 way arrays are that large. Every associative search is a
CAM in flops, and no unit searches a RAM with a loop.

Translation entries
-------------------

An entry maps one looked-up virtual (or guest-virtual) page to a host-physical
page. It is keyed by the regime, the ASID unless the entry is global, the
VMID for V = 1, the core when IDs are private to each core, the page number
and the size. It holds the host PPN, the VS-stage (or single-stage)
permissions R, W, X, U and D, the G-stage permissions R, W, X and D, the
effective PBMT and the tag attributes. The entry also keeps the size of the
leaf it was built from, because an address fence must remove every entry
built from the leaf it names.

The entry size is the smallest of the VS-stage leaf, the G-stage leaf and the
tag rule. With tagging on, a page wider than 2 MiB fills as the 2 MiB piece
that was looked up, and that piece is kept whole only over a uniform region
or outside the tag table. A page over a non-uniform region fills as the
looked-up 4 KiB page. Bare translations are cached too, because the
load-store unit needs the tag mode of every access. A Bare entry compares the
page number against its PPN field.

A leaf with A = 0 is never cached, and neither is a fault. A store or AMO
that hits an entry with D = 0 in either stage is a miss, so that its walk
sets D (Svadu) or reports the page fault (Svade). A guest access whose
VS-stage check passes but whose G-stage check fails is sent as a
walk-required miss, because only a walk knows the guest-physical address for
``htval``.

L1 TLB and response unit
------------------------

A lookup takes two cycles. The first checks the address range and compares
the page against every entry at the entry's size. The second selects the hit,
checks the permissions and registers the response. The DTLB answers two
lookups per cycle and the ITLB one.

A miss allocates one of four miss entries, or waits on an entry that already
covers its page. A store or AMO waits only on a miss entry that was sent for
a store. The waiting requests are held in the response unit. When a current
fill arrives, it is written into the CAM at the PLRU victim (after any other
entry for the same page is removed), and the waiting requests are replayed
through the lookup ports, where a replay takes priority over a new request.
A fault fill is not installed but still answers its waiters. A fill that
fails the epoch check answers nobody, and the miss entry sends its miss
again. A replayed request that misses again takes a new miss entry.

Crossbar
--------

Every core has a request link to every slice and every slice a fill link to
every core. A link ends in a two-entry receive buffer, which is its only
register, and the sender keeps a credit counter for it. The slice of a page
is the XOR fold of virtual-address bits 21 and up into log2(NumSlices) bits,
so a 2 MiB page lives in one slice. A fill carries the miss-entry mask of the
core (four DTLB and four ITLB bits), so one message answers every merged miss
of that core.

L2 slice
--------

A slice holds a 4-way array of 128 sets for 4 KiB and 64 KiB entries and a
32-entry fully associative array for 2 MiB and 1 GiB entries. The set index
is VA[18:12] XOR VMID[6:0]. A 64 KiB entry, and any 4 KiB piece of a larger
leaf, lives in the set of the 4 KiB page that missed.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S1
     - pick an operation, compute the index, present the address to the way
       RAMs, compare the superpage CAM
   * - S2
     - RAM access, register the read data and the CAM result
   * - S3
     - compare tags against the current valid flops, select the hit,
       compare the miss entries, update PLRU, register a hit's fill into
       the fill-link register
   * - S4
     - allocate or merge a miss entry, or park the miss, and send the walk
       request

S1 takes, in order, invalidation work, fill installs, parked misses and new
lookups. A sweep takes at most two of every five slots while lookups wait. A
lookup enters S1 only when the fill-link credit for its answer is reserved,
so the pipeline never stalls. Eight miss entries merge misses for the same
page and context from every core. A miss that can neither merge nor allocate
is parked and retried when an entry frees. A miss entry is freed only after
its fill is installed and visible to every lookup already in the pipeline.

Walks
-----

The walk scheduler holds up to sixteen walk contexts. Each holds one walk and
at most one memory access. Contexts that are ready for a step compete for one
step pipeline, oldest first through an age matrix, and the pipeline takes
one step per cycle: a walk-cache lookup, a PTE decode, or the issue of a
memory access. A walk starts at the deepest level that the VS non-leaf cache
holds. A two-stage walk translates every VS-stage table address, and the
final guest-physical address, through the G leaf cache or a G-stage walk that
starts at the deepest level the G non-leaf cache holds.

At a leaf that needs A (or, for a store walk, D) set with Svadu on, the walk
checks the store's permission and then issues an AtomicCompare of the old
PTE against the updated one. A failed compare makes the walk read the PTE
again and redo the level. The walk's result is either a fault that every
access meets, or the leaf with its permissions, A/D state, guest-physical
page and any failure that only stores meet.

Memory port
-----------

Every walk and tag access goes first to the check port, in order, and then
takes an ID from a 32-entry free list. Reads are single 8-byte beats, and A/D
updates are AtomicCompare transactions. Responses return to their requester
by ID in any order, and an ID is freed after its last response (R, and B for
an atomic). A denial, a refused atomic, SLVERR and DECERR become access faults
for the one requester.

Invalidation and epochs
-----------------------

The shootdown controller takes operations from the core fence queues and the
APB command queue in turn and runs them one at a time. It numbers each with
the next epoch, drives its descriptor to every target and waits for every
acknowledgment. A target acknowledges when no entry the operation covers
remains in it. Then the completed-epoch count that every unit sees advances
and the requester is told.

Every item in transit carries the epoch its holder has applied to it. A
holder refreshes the epoch of items the operation does not overlap and marks
overlapping ones stale. Each target keeps its last four finished operations
and the one in progress, counted from the cycle it starts. An arriving item
is dropped if one of those is newer than the item and overlaps it, or if the
item is more than four operations behind. The owner of a dropped or stale
item replays it. The rules, and the cases the protocol models found, are in
``doc/protocol_models.rst``.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Budget
   * - clock
     - 384 MHz on ASAP7, slow corner
     - L1 CAM over two stages, slice RAM read over two stages, one decision
       per walk step
   * - L1 hit
     - 2 D and 1 I lookups per cycle per core
     - answered two cycles after acceptance
   * - L2 hits
     - 3.5 fills per cycle over eight cores, median L1-miss-to-fill latency
       8 cycles or less
     - 5 cycles unloaded from the miss on the request link to the fill in
       the L1's receive buffer, and a 6-cycle loop per miss entry
   * - walks
     - one fill every 20 cycles
     - three dependent reads per walk in the benchmark, about 270 cycles
       per walk over sixteen contexts, about 17 cycles per fill
   * - single-page global shootdown
     - acknowledged within 48 cycles
     - about 20 cycles
   * - 1 GiB tag-policy invalidation
     - within 400 cycles, lookups keeping half their peak rate
     - 128 sweep reads per slice at two of every five slots, about 330
       cycles
