Alappuzha-TLB microarchitecture
===============================

The block runs on one clock and one active-low asynchronous reset. Each core
has a front end with a data TLB, an instruction TLB and a fault and response
unit. Misses cross a crossbar to one of the L2 slices, chosen by the address
bits above 2 MiB. A slice that misses hands the walk to the walk scheduler,
which runs the walks over three walk caches and the memory port. Each walk
result passes through the tag-attribute engine, which joins the page's tag
attributes, and then fills the slice and the L1s that wait for it. The
shootdown controller runs the invalidations one at a time on an
invalidation channel of its own. The ports and registers are specified in the
interface specification.

Units
-----

Numbers in parentheses are the fields of ``alp_pkg::alp_cfg_t`` with their
default values.

.. list-table::
   :header-rows: 1
   :widths: 18 27 15 40

   * - Unit
     - Modules
     - Instances
     - Storage
   * - core front end
     - ``alp_core_front``, ``alp_l1_epoch``
     - one per core
     - request-link registers, history of five operations
   * - L1 TLB
     - ``alp_l1_tlb``, ``alp_l1_cam``, ``alp_l1_miss``, ``alp_l1_plru``
     - DTLB and ITLB per core
     - ``DtlbEntries`` (48) or ``ItlbEntries`` (32) entries, tree PLRU,
       four miss entries and four fill copies, all in flops
   * - fault and response
     - ``alp_resp``, ``alp_resp_check``, ``alp_perm_check``
     - one per core
     - ``RespWaitEntries`` (16) waiting requests in flops
   * - crossbar
     - ``alp_xbar``, ``alp_link_buf``
     - one
     - a receive buffer of ``LinkDepth`` (2) entries and a credit counter
       per link
   * - invalidation network
     - ``alp_inv_net``
     - one
     - broadcast and acknowledgment registers, a two-entry fence buffer per
       core
   * - shootdown controller
     - ``alp_shootdown``
     - one
     - a fence queue of ``FenceQueueDepth`` (4) entries per core, one
       command register
   * - L2 slice
     - ``alp_l2_slice``, ``alp_l2_ways``, ``alp_l2_super``, ``alp_l2_miss``,
       ``alp_l2_fill``, ``alp_l2_fill_queue``, ``alp_l2_inv``
     - ``NumSlices`` (4)
     - four way RAMs of 128 x 125 bits, valid, PLRU and filter flops, a
       32-entry superpage CAM, eight miss entries, an eight-entry park
       buffer, a three-entry output queue per core
   * - walk scheduler
     - ``alp_walk_sched``, ``alp_walk_age``, ``alp_walk_step``,
       ``alp_walk_queue``
     - one
     - ``NumWalkers`` (16) walk contexts, age matrix, four-entry memory and
       result queues
   * - walk caches
     - ``alp_walk_cache``
     - VS non-leaf, G non-leaf, G leaf
     - 32, 32 and 128 entries. Keys and valid bits in flops, data of
       52 bits an entry in ``alp_ram_sp`` (flops in the non-leaf caches, one
       ``fakeram7_128x64`` macro in the G leaf cache)
   * - tag-attribute engine
     - ``alp_tag_engine``, ``alp_tag_cache``, ``alp_tag_epoch``,
       ``alp_tag_out``, ``alp_tag_arb``
     - one
     - ``TagContexts`` (8) contexts, a cache of ``TagCacheEntries`` (64)
       words, a two-entry bypass queue
   * - memory port
     - ``alp_mem_port``, ``alp_mem_pool``
     - one
     - an eight-entry check queue, a free list and table of ``AxiIds`` (32)
       IDs, four AtomicCompare data slots
   * - control block
     - ``alp_ctrl``
     - one
     - APB4 registers, a command queue of ``CmdQueueDepth`` (4) entries
   * - top level
     - ``alp_top``
     - one
     - none

Arrays larger than 4,096 bits go through the RAM wrapper ``alp_ram_sp``,
which maps them to the PDK's RAM macros. The L2 way arrays and the G leaf
cache data (128 x 52 bits) are that large. Associative searches are CAMs in
flops, and no unit searches a RAM with a loop. The waiting requests of a
fault and response unit (16 x 219 = 3,504 bits) are under the limit and stay
in flops. The walk contexts (16 x 749 bits) are state registers rather than
an array, as described under Walk contexts below.

An array with one entry per core or per slice that is read by a core or
slice number is read through a copy padded to a power of two, with the extra
entries held at zero. At one core, one slice or a core count such as five,
every value of the index then names an entry, and the elaboration check of
``make elab``, which runs at every tested core and slice count, refuses a
read that could pass the end of an array. Assertions check that the padded
entries are never selected.

Translation entries
-------------------

An entry maps one looked-up virtual (or guest-virtual) page to a host-physical
page. It is keyed by the regime (Bare, single-stage, two-stage or G-stage
only), the ASID unless the entry is global, the VMID for V = 1, the page
number and the size. In the shared structures it also keeps the core that
missed, which takes part in the match while ``CTRL.SHARED_IDS`` is 0. It
holds the host PPN, the VS-stage (or single-stage) permissions R, W, X, U and
D, the G-stage permissions R, W, X and D, the effective PBMT and the tag
attributes. The entry also keeps the size of the leaf it was built from,
because an address fence must remove all entries built from the leaf it
names.

The entry size is the smallest of the VS-stage leaf, the G-stage leaf, 1 GiB
and the tag rule, so a 512 GiB leaf fills as the 1 GiB piece that was looked
up, with leaf size 512 GiB. With tagging on, a page wider than 2 MiB fills as the 2 MiB piece
that was looked up, and that piece is kept whole only over a uniform region
or outside the tag table. A page over a non-uniform region fills as the
looked-up 4 KiB page. With tagging off, pages fill whole. Bare translations
are cached too, because the load-store unit needs the tag mode of each
access. A Bare walk returns a 1 GiB page, which the tag rule cuts down like
any other, and a Bare entry compares the page number against its PPN field.

A leaf with A = 0 is never cached, and neither is a fault. A store or AMO
that hits an entry with D = 0 in either stage is a miss, so that its walk
sets D (Svadu) or reports the page fault (Svade). Cached entries do not hold
the guest-physical page. A guest access whose VS-stage check passes but
whose G-stage check fails is therefore sent again as a walk-required miss,
because only a walk knows the guest-physical address for ``htval``.

Core front end
--------------

``alp_core_front`` joins the two DTLB ports and the ITLB port of a core into
one row of three lookup ports. They share the fault and response unit, the
waiting buffer, the invalidation target and the request links to the slices.

Lookup pipeline
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Accept a new lookup or a replay on each port. Check the address range
       and canonical form. Compare the page against all CAM entries at the
       entry's size, and against the fill taken in this cycle and the entry
       installed in this cycle. The lookup presents address bits 55 to 12 to
       every entry unchanged. A translated entry compares bits 49 to 12 and a
       Bare entry all of them, so no regime mux sits in front of the CAM.
   * - 2
     - Select the hit with the valid flops as they are now, or read the
       fill copy for a replay. Run the permission check in the ISA's order
       and register the response, or offer the miss to the miss entries.

A response is valid two cycles after its lookup was accepted. The response
ports have no ready, and hits are answered under outstanding misses. A lookup
that meets a fill in stage 1 hits the incoming entry in stage 2 instead of
starting a second miss.

Misses
~~~~~~

Each TLB has four miss entries. A stage-2 miss merges into a busy entry for
the same page and walk context. The walk context ignores the privilege (U or
S), SUM and MXR, which change only each request's own check. A store or AMO
merges only into an entry sent for a store whose walk sets D wherever the
leaf allows the merging store, by the slice's rule (see "Miss entries
and the park buffer" below, and the package functions ``alp_store_class`` and
``alp_store_walk_serves`` that both use). A walk-required miss merges only
into a walk-required entry. A miss that does not merge is parked in the
waiting buffer.

Each TLB has one park candidate register. It takes parked misses round
robin, or a miss straight from stage 2 of the TLB's first port when nothing
else is parked. The candidate merges into a busy entry or allocates the
lowest free entry, and a new entry is offered to its link in the cycle it is
allocated. Each request link has one register, loaded round robin from the
eight miss entries (four DTLB, four ITLB) of its slice.

Each miss entry counts the cycles since it was allocated, up to
``StarveWaitCycles`` (8,192). The front end registers the OR of the entries
that have reached the mark as its ``starving`` output, which drops in the
cycle after the last such entry is answered. Under the walk benchmark
(``sys_bench_walks``) a miss entry can wait several thousand cycles in the
walk queue, and the mark is placed well above that, so only a miss that
fences keep from filling raises the flag.

A lookup that misses while all four miss entries of its TLB are busy waits
parked in the waiting buffer, where no miss entry counts for it. Each waiting
entry of the response unit therefore counts its own cycles from the miss in
stage 2, up to the same mark, and the count clears only when the entry is
freed. The front end's ``starving`` output is also raised while a waiting
entry at the mark is not yet answered, so a lookup that fences keep waiting
for a miss entry is covered as well. A refused fill keeps the waiting entry
and its count. The flag stays up while the entry holds its fill copy and
replays. The waiters of one fill replay one per cycle on their port, and an
operation let go as soon as the fill was taken would mark the copies of the
later replays stale and send them back to park. Unlike a miss entry, a waiting
entry can pass the mark without fences: under the walk benchmark a lookup
waited up to 12,414 cycles. An operation that arrives then is held until the
lookup is answered.

Both counts stop one short of the mark while the shootdown controller's
``starve_hold`` output is high, and go on when it falls. This keeps the set of
starving waiters fixed for the length of a hold (see "Shootdown controller").

The waiting buffer holds the requests that are not answered in stage 2. A
waiting request, a miss entry and a request-link register keep the
translation state in packed form. Of ``satp`` and ``vsatp`` only the root in
use is kept (``vsatp`` when V is 1), with ``hgatp`` and the mode bits, and
the other root reads as zero on the request link. Waiting entries move
through these states.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - free
     - available
   * - parked
     - waiting for a miss entry
   * - candidate
     - held in its TLB's park candidate register
   * - on a miss
     - waiting on a miss entry in flight
   * - filled
     - its fill was taken in the last cycle. It replays at once if the fill
       was current and goes back to parked if not
   * - answered
     - holding a fill copy, waiting for its port
   * - replaying
     - back in the lookup pipeline

Fills and replays
~~~~~~~~~~~~~~~~~

The core takes one fill per cycle from its fill receive buffers, round robin
over the slices. The fill at the head of the round robin waits in the first
two cycles of an operation and while a TLB that it names has no free fill
copy, and no fill of another slice is taken meanwhile. Fills of other slices
could otherwise take each copy that it waits for as soon as it is released.
A fill therefore waits for at most ``W`` + ``N`` cycles with ``W`` waiting
entries and ``N`` slices, plus up to 2 x ceil(``N`` / 3) cycles of
operations (see the formal proofs, "Held fills with several slices"). The
fill's miss-entry mask names the entries it answers, and they are all freed
when the fill is popped. A parked miss can take an entry freed in that cycle
and goes out on its link in the next cycle.

The receipt check (see `Invalidation and epochs`_) decides whether the fill is
current. Every fill taken is written into a free fill copy of each TLB it
names, and its waiters become filled. In the next cycle they replay or become
answered if the fill was current, and become parked if it was not, so the
check reaches the waiting buffer from a register without delaying a replay. A
current fill that is not a fault is installed in the CAM in the next cycle.
The install first removes any entry that matches the same page and key, then
writes over one of them, else over a free entry, else over the PLRU victim.
Hits and installs touch the tree PLRU.

Answered waiters replay through their own lookup port, where a replay takes
priority over a new request, and read their fill copy in stage 2 instead of
the CAM. A fault fill is not installed but still answers its waiters. A later
lookup to a faulting page therefore walks again. A fill that fails the receipt
check answers nobody. Its copy is left unreferenced, and its waiters go back
to parked and send the miss again. A replay that misses again (a copy marked
stale, a store that meets D = 0, or a G-stage failure without a guest-physical
page) merges or parks like a new miss, because the entry that answered it is
already free. A G-stage failure is answered directly only in G-stage-only
translation, where the request address is the guest-physical address, or from
a fill that a walk-required miss brought.

Ready rule
~~~~~~~~~~

A port is ready when it is not replaying and the free waiting entries are at
least the new lookups still in stage 2 plus the ports that are not replaying.
All ports see the same count, which keeps any of them from starving while the
buffer runs low. Ready is low in reset. ``RespWaitEntries`` counts per core,
is shared by the DTLB and the ITLB, and must be at least three.

Each new lookup in stage 2 has a free waiting entry reserved before its miss
is known. The first DTLB port takes the lowest free entry and the second the
highest, and the ITLB port takes whichever of the two is left over, else the
entry above the lowest. The ready rule guarantees that these are distinct for
every port that needs one.

Area
~~~~

Before clock gating, the eight core front ends, 152,001 cells each when
synthesized alone, made up 57% of the 2,146,385 cells of the whole top
(``make synth``). The table gives each part synthesized alone at full size
(``make synth-unit``) without clock gating, with its ports budgeted as for a
unit. With clock gating the whole core front end synthesizes to the figures
of the README's synthesis table, and the parts have not been measured again.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Flops
     - Area (um2)
   * - ``alp_core_front`` (whole)
     - 152,001
     - 23,524
     - 20,798.1
   * - ``alp_l1_tlb`` as the DTLB (48 entries, two ports)
     - 61,798
     - 9,632
     - 8,401.3
   * - of which ``alp_l1_cam``
     - 48,355
     - 7,155
     - 6,588.4
   * - of which ``alp_l1_miss``
     - 13,530
     - 2,339
     - 1,802.0
   * - ``alp_resp``
     - 38,563
     - 5,269
     - 5,033.0
   * - ``alp_l1_epoch``
     - 4,713
     - 1,083
     - 765.3
   * - rest, by difference (ITLB, request links, arbiters)
     - 46,927
     - 7,540
     - 6,598.5

The CAMs dominate. The DTLB CAM alone is a third of the front end, because
each of its 48 entries of 143 bits is compared for two lookups every cycle,
and without clock gating each of its bits had a hold multiplexer (the cell
library has no enable flop).
The next largest part is the response unit, whose 16 waiting requests of 219
bits are read by index for the replays.

Crossbar
--------

Every core has a request link to every slice, and every slice a fill link to
every core. A link is an ``alp_link_buf``, a receive buffer of ``LinkDepth``
entries at the receiver with a credit counter at the sender. The counter
starts full, and a credit returns in the cycle after the receiver pops. The
sender drives the link from a register of its own (the core's request-link
register, or the first slot of the slice's output queue), and the receive
buffer is the only register on a link. A slice is never held up by a busy core
on another link, and the fill side needs no allocator.

The slice of a page is the XOR fold of virtual-address bits 21 and up into
log2(``NumSlices``) bits, so a 2 MiB page lives in one slice. A 1 GiB entry
can be held by several slices, each copy filled on that slice's own miss. A
fill carries the core's miss-entry mask (four DTLB and four ITLB bits), so
one message answers all merged misses of that core.

L2 slice
--------

A slice holds a 4-way array of 128 sets for 4 KiB and 64 KiB entries and a
32-entry fully associative CAM for 2 MiB and 1 GiB entries. The set index is
VA[18:12] XOR VMID[6:0], with the VMID taken as 0 for V = 0. A 64 KiB entry,
and any 4 KiB piece of a larger leaf, lives in the set of the 4 KiB page that
missed. A way entry is 125 bits. It holds the key without the regime and the
page bits that the set index implies. The regime, the size (4 KiB or
64 KiB) and the leaf size sit in the filter flops beside the valid bit.

The set count is ``L2Sets`` in the configuration struct, a power of two from
2 to 128. With fewer than 128 sets the index is the low log2(``L2Sets``) bits
of the same XOR, and the RAM word grows by the page bits between the index
and bit 7, which the way entry no longer implies. The
``*_4sets`` and ``*_8sets`` slice tests run such small arrays.

Way RAMs
~~~~~~~~

Each way is one ``alp_ram_sp`` of 128 words of 125 bits. The wrapper picks
its form from the array size. An array of more than 4,096 bits is built from
``fakeram7_128x64`` macros, one per 64-bit column, so a way takes two macros
and a slice eight. The top three bits of the second macro are written as zero
and never read. A smaller array, as in a slice with a reduced ``L2Sets``, stays
in flops. The parameter ``FlopArray`` forces the flop form, and the RAM
wrapper test (``ram_sp_125`` and ``ram_sp_128``) uses it to run both forms
side by side.

.. list-table::
   :header-rows: 1

   * - Wrapper port
     - Macro pin
     - Use
   * - ``clk_i``
     - ``clk``
     - clock
   * - ``req_i``
     - ``ce_in``
     - access in this cycle
   * - ``we_i``
     - ``we_in``
     - write (no write mask)
   * - ``addr_i``
     - ``addr_in[6:0]``
     - word
   * - ``wdata_i``
     - ``wd_in[63:0]``
     - write data, one column a macro
   * - ``rdata_o``
     - ``rd_out[63:0]``
     - read data, registered in the wrapper

A read takes two cycles. The address is presented in S1 and the macro
drives its data in S2, 218 ps after the clock edge at the slow corner. The
wrapper registers the data at the end of S2, so the tag compare in S3 starts
from a flop. A macro's read data is unknown in a write cycle, and the
wrapper never registers it then. The macros need 50 ps of setup on every
input.

With ``RegisterOutput`` cleared, the wrapper has no output register and
``rdata_o`` is the macro's own output, good only in the cycle after the read
(``rvalid_o``). The G leaf cache uses this form. The wrapper test runs it at
52 bits (``ram_sp_52_direct``).

The simulation model of the macro is ``rtl/macros/fakeram7_128x64.sv``,
listed in ``rtl/macros.f``. It has the platform's module and pin names, so
synthesis and layout bind the real macro, and it is read only by
simulation, lint and the elaboration check, never by synthesis. The layout
takes the macro's abstract and timing through ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS`` (``fakeram7_128x64.lef`` and ``fakeram7_128x64.lib`` of
the ASAP7 platform).

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S1
     - Grant one operation, compute the set, start the RAM read and compare
       the superpage CAM.
   * - S2
     - Read the RAM, register its data and select the first superpage match.
   * - S3
     - Compare the tags against the valid flops as they are now, select the
       hit, check a store against D, compare the miss entries, touch the
       PLRU and push a hit's answer into the core's output queue. An
       install removes duplicates and writes here.
   * - S4
     - Merge, allocate or park the miss, and load the walk request register.

S1 grants, in this order, invalidation reads, walk-fill installs, parked
misses and new lookups. New lookups take the request links round robin. While
a miss is parked or retried, the pick stays on a waiting link until it is
popped, also while its own core holds it back, so that no link loses every
park place that frees. A new
lookup enters S1 only when its core's output queue has room for its answer,
counting the lookups in S2 and S3, when no walk answer waits for that core,
and when the park buffer has room for all lookups that might still park.
These reservations let the pipeline run without stalls, one lookup per
cycle.

S3 takes the hit from the install forwarded from the fill's holding
register, else from the superpage CAM's first match, else from the lowest
matching way. A lookup can meet more than one entry after a page-table change
that no fence has covered yet, for example an old 4 KiB piece in a way and a
new superpage over it, because an install clears only the entries of its own
set and those whose filter bits name its leaf. The answer is then exactly one
of them, which the ISA allows until the fence, and never a mix. An entry
whose memory type is not PMA hits only a lookup whose stages all have
``PBMTE`` set, because the entry does not say which stage gave the type. A
two-stage lookup with ``henvcfg.PBMTE`` clear and ``menvcfg.PBMTE`` set
therefore walks for such a page each time, and the install replaces the old
entry. Cached entries do not depend on ``ADUE``, because the A and D bits
that they hold are those in memory.

A hit is used unless the request is walk-required or is a store that meets
D = 0. Its answer carries the looked-up 4 KiB page, the entry's size and
attributes, the one miss bit of the request and the slice's
completed-operation count as its epoch. The slice's hit and miss events come
from registers, a cycle after S3. Each core has an output queue of
three entries whose first slot is the fill-link register. The two slots
behind it hold hits only, without the fault and guest-address fields, so a
walk answer waits until the queue is empty and no hit enters it in that
cycle. New lookups of that core wait meanwhile, so the queue drains in a
few cycles.

Miss entries and the park buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Eight miss entries merge misses for the same key and page from all cores,
D and I alike. The key is the regime, the ASID (single-stage and two-stage),
the VMID (V = 1), the core (while IDs are private, except for Bare) and the
``ADUE`` and ``PBMTE`` bits of each stage of the regime (``menvcfg`` for the
single stage and the G stage, ``henvcfg`` for the VS stage). A walk's result
depends on these bits, so misses of cores whose bits differ take walks of
their own. The L1 miss entries compare the whole walk context, which holds
the same bits. A
store or AMO merges only into an entry opened by a store whose walk sets D
wherever the leaf allows the merging store. The walk's store check reads the
privilege and the SUM bit of the stage (``vsstatus.SUM`` when V is 1), so
the entry must have been opened by a store of the same privilege and SUM, or
by an S-mode store with SUM set, which the leaf refuses only where it
refuses every store. SUM is ignored for U-mode stores, and in Bare and
G-stage-only translation no privilege is checked, so there any store walk
serves. MXR does not take part, because it widens reads only. A miss right
behind an allocating miss for the same page merges into the new entry in S4
under the same rule.

The rule can cost a walk. A U-mode store walk followed by an S-mode store
with SUM set gives two walks, although on a U page the first fill would
have served the second store, because the leaf is not known when the
second store arrives. In exchange, the slice never answers a store that its
own check allows with D clear, which would send it back for a second walk.

A new miss that cannot merge allocates only while no miss is parked or
retried. Otherwise it is parked in an eight-entry FIFO. The oldest parked
miss is retried, ahead of new lookups, only while more entries are free than
retries are in flight, so every retry finds an entry held for it and merges,
allocates or hits, and is never parked a second time. Entries therefore go
to misses in the order in which the slice popped them, and a parked miss
waits for at most seven misses ahead of it. A parked miss that could merge
into an entry opened after it parked waits for its turn all the same. Hits
keep flowing while misses are parked. The walk request register is loaded
from the entries that wait to walk (again) round robin, starting after the
entry it loaded last, else straight from S4. A pending entry is therefore
loaded before any other entry is loaded twice, however long the walk
scheduler refuses requests. Lowest entry first would let entries that free
and allocate again pass a pending one without bound.

Walk fills
~~~~~~~~~~

The slice takes one walk result at a time into a holding register. The
receipt check runs first. A result that fails it is dropped and its miss
entry walks again. A fault fill skips the install.

An install takes two S1 slots. In its own slot it reads the set and compares
the superpage CAM for duplicates. In S3 it removes the duplicates and picks
the place (a duplicate, else the lowest-numbered invalid way or slot, else the PLRU victim),
and it writes the RAM in the S1 slot of that cycle, which was kept free for
it. A lookup that read the RAM in the cycle before the write takes the
installed entry from the fill's holding register in S3. An operation that
overlaps the fill before the write aborts it, and the miss entry walks again.
The RAM write does not wait for that decision, to keep it off the path to the
macro's write enable. An aborted write still lands, and the valid bit of the
way it wrote is cleared instead.

The miss entry stops taking merges in the write cycle, and its answers go out
two cycles later. A miss that compared against the entry in the write cycle is
therefore still answered. Each waiting core gets one answer with its
miss-entry mask as soon as its output queue has room. The entry frees once all
its cores have their answers.

Walk scheduler and walk caches
------------------------------

The walk scheduler takes walk requests from the slices round robin into an
intake register, and in the next cycle places the request in the lowest idle
context. A context holds one walk and at most one memory access. It takes
the scheduler's own epoch when it is allocated.

Step pipeline
~~~~~~~~~~~~~

Contexts ready for a step compete through an age matrix, oldest allocation
first. One step enters the pipeline per cycle, and a context is never in the
pipeline twice.

Age order alone can keep a younger context waiting while operations stream
in. An operation holds the grant for four cycles, and the next one may start
after a single free cycle, so an older context that is ready again in every
free cycle would take each of them. Each context therefore counts the grants
that it loses to others while it waits (``passes_q``). At
``NumWalkers`` - 1 lost grants the context is overdue, and while any context
is overdue only the overdue ones compete, still oldest first. A waiting
context stays ready until it is granted, so the grant is never withheld and
the number of steps per cycle does not change. The count clears when the
context is granted. No other context can win twice while a context is
overdue, so a ready context loses at most 2 x (``NumWalkers`` - 1) grants
(30 at the default size). The mask depends only on the counts in flops, so
it settles early in the cycle and adds one input to the request gate in front
of the age matrix.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - grant
     - The age matrix picks the oldest ready context, or the oldest overdue
       one, when both output queues have room for all steps in flight and no
       operation is being applied.
   * - P1
     - The walk caches compare all entries. The PTE checks, the range checks
       and the AtomicCompare result are computed.
   * - P2
     - The walk caches select the deepest matching level and read the
       winner's data.
   * - P3
     - The cache answer arrives (the key from a register, the data from the
       data array). The step is resolved, written back to the context and,
       where it needs one, a memory access or the result is pushed and a
       walk cache is installed.

A step is a walk-cache lookup and the next address, a PTE decode, the check
of an A/D update, or a Bare translation. In a two-stage walk, the decode of a
VS-stage PTE also takes the G-stage lookup of the guest-physical address that
the PTE leads to (the next table, the PTE itself for its A or D update, or
the final page). That address is formed from the PTE in P1, so the G-stage
caches compare it while the PTE is checked. Each of the two output queues
(memory requests and results) has four entries.

Single-stage and two-stage walks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A single-stage walk starts at the deepest level that the VS non-leaf cache
holds, or at the root. Each pointer is installed in the VS non-leaf cache and
the next level is read. A two-stage walk translates each guest-physical
address it needs through a G-stage lookup whose purpose sets the permission
it needs.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Purpose
     - G stage must allow
     - Then
   * - table read
     - U and R, A set or set now
     - read the VS-stage PTE
   * - table write
     - U and W, A and D set or set now
     - AtomicCompare the VS-stage PTE, then look up the final page
   * - final
     - U, A set or set now, D set or set now for a store that both stages
       permit and that has no store-only failure yet
     - finish

A G-stage lookup uses a G leaf cache entry when it allows the purpose.
Otherwise it walks the G stage from the deepest level that the G non-leaf
cache holds, or from the 16 KiB root. G-stage pointers go into the G non-leaf
cache, and G-stage leaves of table pages into the G leaf cache. A cached leaf
that needs an A or D update is evicted and walked again.

A VS-stage leaf is updated before the final page is looked up, as the
privileged specification orders the steps. One AtomicCompare sets A where it
is clear and, for a store walk under Svadu, D where it is clear and the
VS-stage leaf permits the store. The final G-stage leaf is updated after
that, with D as the purpose table gives. A store that the final G stage
refuses can therefore leave VS-stage D set, which the privileged
specification allows.

An A/D update is an AtomicCompare of the old PTE against the updated one. A
failed compare (software changed the PTE) makes the walk read that PTE again
and redo the level. A refused update that sets A is an access fault of the
whole walk, and a G-stage failure on the way to a VS-stage PTE that gets A
fails the whole walk too. With ADUE clear, A = 0 is a page fault
(guest-page fault in the G stage).

A failure that only stores meet is kept in the context's ``store_fault``
while the walk goes on, so that loads merged into a store walk still get the
translation. Its stage tells the response unit where to apply it:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Store-only failure
     - Stage
   * - single-stage or VS-stage D = 0 with its ADUE clear
     - ``FAULT_AFTER_VS``
   * - refused single-stage or VS-stage D update (check port denial,
       ``atomic_ok`` = 0, SLVERR or DECERR)
     - ``FAULT_AFTER_VS``
   * - G-stage failure of the implicit store that sets VS-stage D (a
       guest-page fault with the PTE's guest-physical address, or an access
       fault)
     - ``FAULT_AFTER_VS``
   * - final G-stage D = 0 with G-stage ADUE clear
     - ``FAULT_AFTER_LEAF``
   * - refused final G-stage D update
     - ``FAULT_AFTER_LEAF``

After any of the VS-stage failures the walk still looks up the final
page for the loads that share it.

The result is a fault or the leaf with its permissions, its A and D state,
its guest-physical page and any store-only failure. A fault carries the point
at which the response unit applies it: before every permission check
(``FAULT_AT_WALK``), after the VS-stage check (``FAULT_AFTER_VS``) or after
the G-stage check as well (``FAULT_AFTER_LEAF``). A fault applied after a
check carries the permissions that the check reads. The walk sets A before
the waiting accesses are checked, so a refused A update is applied after the
check of the leaf it updates (``FAULT_AFTER_VS`` for a single-stage or
VS-stage leaf, ``FAULT_AFTER_LEAF`` for the final G-stage leaf). The result
carries the context's epoch and goes to the tag-attribute engine through the
result queue, which frees the context.

Walk caches
~~~~~~~~~~~

The three caches are fully associative. The keys and valid bits are a CAM in
flops, and the data (a PPN, R, W, X, U, A, D and PBMT, 52 bits) sits in a
one-port ``alp_ram_sp`` addressed by entry. A lookup compares in P1. In P2
it selects the deepest matching level, registers the winner's key and reads
the winner's data, so the data arrives in P3 beside the key. The G leaf cache
takes the first matching entry instead, because every leaf it holds for a page
is a translation of that page. The key is the regime, the ASID (VS non-leaf
only, unless global), the VMID, the core (while IDs are private), the mode
width, the level and the page. The winner is one-hot, so two matching entries
are never mixed. The key holds no ``ADUE`` or ``PBMTE`` bits. Pointers carry
no A, D or PBMT, and a G leaf is cached only once A is set in memory. The
VS non-leaf and G leaf entries do depend on the G-stage memory type of the
VS-stage table pages, though, which the interface specification covers with
a rule for shared IDs.

.. list-table::
   :header-rows: 1

   * - Cache
     - Entries
     - Data array
   * - VS non-leaf
     - 32
     - 32 x 52 bits in flops
   * - G non-leaf
     - 32
     - 32 x 52 bits in flops
   * - G leaf
     - 128
     - one ``fakeram7_128x64`` macro, output not registered

The G leaf cache's data comes straight from the macro into the step
resolution, 218 ps after the clock edge instead of a flop's clock to output,
so no cycle is added to a step. The macro's address is the encoded winner of
the registered match vector.

An install replaces an entry of the same page and level that its step found,
else takes a victim chosen a cycle ahead (an invalid entry, else the next
entry of the deepest level held). The install is registered with its slot and
written, key and data together, in the first cycle after the step in which
the data array is not read. A lookup never matches the slot of a waiting
install. An install that arrives while another still waits is dropped, which
only costs the entry. An install that repeats one of the last three installs
is dropped, and one that is waiting when an invalidation starts is cancelled.
The list of recent installs does not move while an install waits. The
non-leaf caches hold pointers only. A G-stage leaf at level 3 goes into the G
leaf cache with its level, and a hit on it gives the page inside the 512 GiB
leaf.

Walk contexts
~~~~~~~~~~~~~

Each context holds 749 bits: the request and its settings (190 bits), the
progress of the walk with its addresses and the last memory answer (252), the
two leaf PTEs with their A/D updates (132) and the translation found so far
(175). The contexts are state registers rather than an addressed array, and no
single-port RAM macro can hold them. In one cycle, allocation, the P3
write-back and a memory answer can each write a different context, and the
first cycle of an invalidation compares the address, ASID, VMID and regime of
all sixteen at once. Little of the state is a copy, because an AtomicCompare
needs both leaf PTEs and the last answer together.

Tag-attribute engine
--------------------

The engine takes each walk result, runs its receipt check and stamps a result
that passes with its own completed-operation count. Faults, results with
tagging off and pages outside the table need no read. They go to a two-entry
bypass queue with the attributes off, and with tagging on a page wider than 2
MiB is cut to 2 MiB. Other results take one of the contexts.

A context passes through a two-stage cache pipeline, picked round robin.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - P1
     - Compare the key against all cache entries. Check the region against
       the table size and form the summary address.
   * - P2
     - Resolve the hit word (or the word just read from memory) and choose
       the next step.

The cache key is either a region's summary or one 8-byte descriptor word,
which holds four descriptors. A miss reads the word through the memory port,
one read per context, and the returning word is written into the cache
(a free entry, else a rotating victim) on its next pass. The summary of
region n is read at ``TAG_BASE`` + 8n, and a descriptor word at the
summary's descriptor base with page bits 8:2. A uniform summary gives the
attributes and cuts the size to 2 MiB. A non-uniform one leads to the
descriptor, which gives the attributes and a 4 KiB size. A reserved encoding
or a memory error completes the translation with an access fault.

The output register takes the bypass queue and finished contexts in turn
when both wait, and the top level routes the fill to the slice it names.

Memory port
-----------

The walk scheduler and the tag engine share the port. It grants one of them
per cycle and alternates under contention. Each accepted access enters an
eight-entry queue that four pointers walk in order.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Pointer
     - Moves when
   * - tail
     - an access is accepted
   * - send
     - its check is sent on the check port
   * - check
     - its check answer is recorded
   * - head
     - it is issued, or answered with a fault if its check failed

A check fails when ``allow`` is 0, or for a PTE update when ``atomic_ok`` is
0. The head takes the lowest free ID from the 32-entry free list. A read is
one AR beat of the 8-byte word. An update is an AtomicCompare, with AW and W
issued together and an atomic data slot taken to hold its R data until its
B. The compare value sits in the half of the 128-bit beat that address bit 3
selects and the swap value in the other half, and a compare in the upper
half uses a WRAP burst. All AXI outputs come from registers.

A per-ID table records the requester, the context, the kind, the half and
the data slot. A read completes on R. An update completes on the later of R
and B and returns the original PTE. An ID goes back to the free list only
with its last response. SLVERR or DECERR on either channel makes that one
response a fault. Each requester receives at most one response per cycle,
and one more is held. B ready drops only when a requester would need a
third.

Control block
-------------

The control block is an APB4 completer without wait states. ``pready`` is
asserted in each access phase, and ``pslverr`` marks an unmapped address, a
write to a read-only register and a refused push. The register map is in
the interface specification. The tag and ID settings drive the units
directly from their registers.

A push computes the command's range at once, from ``CMD_BASE`` and
``CMD_PAGES``, with the last page saturating at the top of the physical
space. Commands wait in a four-entry shift queue and are offered to the
shootdown controller one at a time. The block counts commands taken but not
completed and stops offering at four to keep its counts from wrapping.

Invalidation and epochs
-----------------------

An invalidation runs as one operation on a channel of its own, which carries
no other traffic. No target needs the miss path to make progress on it.

Invalidation network
~~~~~~~~~~~~~~~~~~~~

``alp_inv_net`` registers the operation, its valid and the completed count
once for all targets, and registers the acknowledgments on the way back.
Each target pulses its acknowledgment for one cycle, and the controller
ORs them into its own vector. The vector has ``NumCores`` + ``NumSlices`` + 2
bits in this order.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Bits
     - Target
   * - 0 to ``NumCores`` - 1
     - the L1 TLBs of each core
   * - ``NumCores`` to ``NumCores`` + ``NumSlices`` - 1
     - each slice
   * - ``NumCores`` + ``NumSlices``
     - the walk scheduler with its walk caches
   * - ``NumCores`` + ``NumSlices`` + 1
     - the tag-attribute engine

The network also holds each core's fence buffer, a two-entry ``alp_link_buf``
in front of the controller's queue, and registers each fence acknowledgment
on its way to the core.

Shootdown controller
~~~~~~~~~~~~~~~~~~~~

The controller moves fences from the buffers into per-core queues of
``FenceQueueDepth`` entries, and holds one APB command in a register. It
picks among the core queues and the command register round robin and runs
one operation at a time. The operation is numbered with the next epoch and
completes when all bits of the acknowledgment vector have been seen. At
completion the completed count advances, the core's queue pops and the
fence is acknowledged (or the command reported done). The acknowledgment
reaches the core two cycles after completion.

An SFENCE.VMA keeps its address and ASID operands. An HFENCE.VVMA always names
a VMID, the current one that the core sends. An HFENCE.GVMA takes its address
as the guest-physical address. A barrier (SFENCE.INVAL.IR) at the head of its
queue has nothing older left in its core and is acknowledged at once without a
broadcast.

A stream of operations can mark a walk stale before its first read returns
every time. The walk scheduler therefore raises ``walk_starving`` while any
busy context has restarted four times. A walk that completes can still lose
its fill, because the next operation then overlaps it on its way to the slice
or the L1 and the receipt check drops it. The controller's starving input is
therefore the OR of ``walk_starving`` and the ``starving`` output of every
core front end, and it stays high until the L1 miss entry that waited too long
has its fill and the waiting lookup that did is answered. While it is high
and an operation waits, the controller holds that operation and raises its
registered ``starve_hold`` output, which goes to every core front end. The
hold has no time limit and ends, with the start of the operation, in the
first cycle in which the starving input is low. During the hold the walk, the
tag join, the slice install and the L1 fill complete without a drop.

A hold must not last for ever. While ``starve_hold`` is high, a miss entry or
a waiting entry whose count is one short of the mark does not advance, so
nothing in the front ends becomes starving during a hold and its set of
starving waiters only shrinks. Only operations restart walks, so a walk
becomes starving during a hold only if the operation before the hold marked
it, and it then completes within the walk bound. The held waiters reach the
mark two cycles after the operation starts, and their flag reaches the
controller four cycles after the start, while the operation is still running,
so the next operation is held for them. At least one operation therefore
starts between two holds.

Operations that mark no walk never raise ``walk_starving``. They only delay
the steps of the walks in flight, and the overdue rule of the step grant
bounds that delay, so the walks finish without a hold.

A fill that the L1 refuses sends its waiters back to park, and their miss
comes back in a new entry. The TLB keeps the oldest age of the refused
entries and gives it to the next parked miss that allocates, and the front
end stays starving in between if that age is at the mark. A miss whose
fills keep being refused therefore still reaches the mark.

The bounds of the interface specification (Fences) follow from the waiting
entry's own count, which starts at the miss in stage 2 and runs until the
answer, whatever happens to the miss entries it waits for or on, and from the
quiet time Q. Every waiter in the set of a hold was accepted before the hold
began, and so was the last completion, so each is answered within Q of the
hold's start. A hold therefore lasts at most Q cycles plus the flag delay.
Take a lookup accepted in cycle a. Its count is one short of the mark in
cycle a + 8,191 at the earliest. Two cases follow:

- No hold is published then. The lookup reaches the mark, and its flag
  reaches the controller within four cycles. An operation that is running
  finishes within T\ :sub:`op`, and one that starts before the flag arrives
  is the only one, because the flag is faster than an operation. The next
  operation is held until the lookup is answered, within Q of the last
  completion, so within 8,192 + T\ :sub:`op` + Q cycles of a.
- A hold is published. The count waits one short of the mark until the hold
  ends, within Q, and the held operation starts and runs for at most
  T\ :sub:`op`. The lookup then reaches the mark, and the next operation is
  held until the lookup is answered, within Q of that completion, so within
  8,192 + 2 x Q + T\ :sub:`op` cycles of a.

In both cases at most one operation starts after the mark. The 64 cycles
added to the second case cover the registered flags, the broadcast and the
replay. An operation waits for at most one hold of Q + 64 cycles and runs for
T\ :sub:`op`, which gives the fence bound for k operations ahead.

When a new waiter reaches the mark during every hold, it is held one short of
the mark until that hold ends, one operation starts, and the new waiter
begins the next hold. Holds and operations then alternate, each hold ends
within Q + 64 cycles, and every waiter is answered within the hold that it
begins or the one after. No cap is needed, because the set of a hold is fixed
when it begins and Q bounds it. A cap shorter than Q lets an operation undo
a lookup whose queue takes longer than the cap to clear, which the earlier
4,096-cycle cap did when every core missed into one slice against slow
memory.

Q is finite at every queue depth and memory latency because every queue on
the path of a miss serves its waiters in turn and every stage completes
within a bound when no operation arrives. The park candidate of a TLB and
each request-link register take their misses round robin, the slice places
parked misses in the order it popped them (see the formal proofs, "Parked
misses"), its walk request register takes pending entries round robin, the
walk scheduler grants by age, and each walk, the tag join and the fill
complete within the proved walk and slice bounds. The formal proofs give Q
at their small size as ``QuietBound`` (see "Chain from a lookup to its
answer"). At the default size Q is not proved. The system tests check the
quiet time that their figures assume.

Epochs
~~~~~~

A translation in transit or in a context carries an epoch, the number of
operations its holder has applied to it. A receiver checks an arriving item
against the last four operations it has finished and the one in progress.
It drops the item if one of those is newer than the item and overlaps it, or
if the item is more than four operations behind. The 8-bit counters compare
modulo 256 inside that window, and an item one operation ahead is accepted.
A holder that finishes an operation refreshes the epoch of the held items
that the operation does not overlap and marks the others stale. The owner of a
dropped or stale item replays it.

Overlap with an item in transit is decided conservatively, because its leaf
size may not be known. An SFENCE.VMA or HFENCE.VVMA overlaps an item of its
regime in the same 1 GiB region of virtual address whose ASID and VMID match
those the fence names. The walk scheduler compares the 512 GiB region instead
for a walk whose first stage is Sv48, and the tag engine does so for a result
built from a 512 GiB leaf. An HFENCE.GVMA overlaps all V = 1 items of its VMID. A
tag-policy operation overlaps an item whose host range meets the operation's
range, and any fault.

.. list-table::
   :header-rows: 1
   :widths: 20 52 28

   * - Target
     - In the first cycle of an operation
     - Acknowledges
   * - L1 TLBs of a core
     - record the operation and drop an install. The block mask of a
       tag-policy range is recorded in the second cycle. From the third
       cycle the covered CAM entries are cleared, sixteen entries of each
       TLB a cycle, and the overlapping fill copies are marked stale in the
       third cycle
     - in the cycle after the last group of entries (the sixth cycle with
       48 DTLB entries, the seventh with 64)
   * - slice
     - flash-clear by filter bits and the superpage CAM, start the set reads
     - in the cycle after the last read has cleared in S3, or in the next
       cycle without reads
   * - walk scheduler
     - mark overlapping contexts, clear covered walk-cache entries, stop
       intake, steps and installs
     - three cycles later, once the step pipeline has drained
   * - tag-attribute engine
     - for a tag-policy operation, clear cached words of the touched
       regions, restart the touched contexts, drop the passes in flight
     - in the next cycle

L1 TLBs
~~~~~~~

Each core acknowledges all operations, but an operation applies to a
core's L1s only when it is global, a tag-policy operation or the core's own.
The CAM matches an address at each entry's leaf size, so an address fence
anywhere in a 512 GiB leaf removes every 1 GiB piece of it. The receipt check
of a fill uses the key of the lowest miss entry it answers (regime, ASID,
VMID and 1 GiB region, or 512 GiB region when the fill's leaf is that large)
and the page and size of the fill. Fill copies are checked with the same key.
Because no fill is taken in the first two cycles of an operation, the history
alone holds the operations the check needs.

The CAM entries share sixteen compare lanes for invalidations
(``CoverLanes`` in ``alp_l1_pkg``), because operations run one at a time.
A fill taken while the groups are checked does not overlap the operation, so
it may be installed over an entry that is not yet checked. A lookup may hit
a covered entry until its group is cleared, which is before the
acknowledgment.

The L1 compares a tag-policy range by aligned blocks instead of magnitude. The
block size is the smallest power of two of pages that exceeds the distance
from the first page of the range to the last, so the range lies within the two
blocks that hold its ends. An entry or fill is covered when its own page
range, widened to the block size, is one of those two blocks. The two blocks
span at most four times the range, and every entry that overlaps the range is
among those removed. Each entry needs two masked equality compares in place of
two 44-bit magnitude compares. The block mask is computed once per operation
and kept in the history with it.

Slices
~~~~~~

Beside its valid bit, each way entry keeps 19 filter bits in flops: the
regime, the size, the leaf size, a 4-bit hash of the leaf's address region,
a 4-bit hash of the VMID, a bit that marks a 512 GiB G-stage leaf and a
4-bit hash of the guest-physical region. The guest region is 1 GiB, or
512 GiB when that bit is set. In the first cycle of an operation the slice flash-clears the way
entries that the filter bits may cover and the superpage entries that the
operation covers exactly, then reads the sets that are left to check.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Operation
     - Flash-cleared way entries
     - Set reads
   * - SFENCE.VMA or HFENCE.VVMA with an address
     - entries from a larger leaf whose leaf hash (and VMID hash) match
     - the set of the page
   * - SFENCE.VMA or HFENCE.VVMA without address or ASID
     - every entry of the regime (of the VMID hash)
     - none
   * - SFENCE.VMA or HFENCE.VVMA with an ASID only
     - none
     - all 128 sets
   * - HFENCE.GVMA
     - every V = 1 entry, narrowed by the VMID hash and, with an address,
       the guest-region hash
     - none
   * - tag-policy range
     - none
     - all 128 sets
   * - tag-policy of the whole space
     - every entry
     - none

A 512 GiB leaf is cached as pieces of at most 1 GiB, 1 GiB pieces in the
superpage CAM and smaller ones in the ways. Its way pieces keep the leaf
size 512 GiB and a hash of the 512 GiB region, and the CAM compares an
address at 512 GiB, so an address fence anywhere in the leaf reaches every
piece. A G-stage-only entry holds the guest-physical page as its page
number, and an HFENCE.GVMA with an address also clears such entries whose
leaf region matches. A two-stage entry keeps the width of its G-stage leaf
as well. The walk marks a fill whose G-stage leaf is 512 GiB
(``g_leaf_512g``), the tag engine passes the bit on, and the slice hashes the
guest 512 GiB region of such an entry in its way filter bits and in its
superpage CAM slot. An HFENCE.GVMA with an address compares each entry's
guest region at the entry's own width, so a fence anywhere in a 512 GiB
G-stage leaf removes the two-stage entries built from every 1 GiB of it. An
install of a superpage piece clears the way pieces
whose filter bits name the same leaf. That clear and the flash clear share one
leaf-region compare per way entry, so an operation that arrives in the write
cycle of an install starts a cycle later. The slice's receipt check compares a
walk result from a 512 GiB leaf, and a fault, by 512 GiB region instead of
1 GiB.

A set read clears, in S3, the valid ways that the operation covers
exactly. Set reads start in the cycle after the flash clear, so that the
channel stays off the S1 grants. A sweep starts at set 0 and takes every S1 slot
while nothing else waits, but at most two of any five slots while other work
waits. The slice's receipt check counts the operation in progress from its
first cycle. A hit during the operation carries the epoch before it until
the acknowledgment. A walk result in the holding register is refreshed at
the acknowledgment or, if the operation overlaps it, marked stale, which
aborts its install.

Walk contexts and walk caches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An operation marks the busy walks that it overlaps by the rule above, and a
tag-policy operation marks all of them. A marked walk restarts from its
first step with the new epoch when its step reaches P3, or when its
outstanding access returns, whose data is dropped. Walks left unmarked take
the operation's epoch at the acknowledgment. Each restart counts towards
``walk_starving``, and the count clears when the context is allocated again.

A fence with an address leaves the non-leaf caches alone.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cache
     - Cleared by
   * - VS non-leaf
     - SFENCE.VMA and HFENCE.VVMA without an address (matching ASID and
       VMID), HFENCE.GVMA without an address (two-stage entries of the
       VMID)
   * - G non-leaf
     - HFENCE.GVMA without an address (matching VMID)
   * - G leaf
     - every HFENCE.GVMA (matching VMID)

Tag engine
~~~~~~~~~~

The engine compares an arrival with the operation in its first cycle directly
from the channel. Tag-policy operations clear the cache by region range and
restart the contexts they touch, and therefore never leave a context stale. A
restarted context that waits on memory drops the word when it returns and
reads again. At the acknowledgment the engine refreshes its contexts, its
bypass queue and its output register. An item that a fence overlaps, or a
finished item whose host range a tag-policy operation meets, keeps its old
epoch. An item that fails the receipt check is forwarded with its old epoch as
well, and the slice drops it and walks again.

Reset
-----

``rst_ni`` resets all valid flops, miss entries, contexts, queues, credit
counters, epoch counters and registers. The filter flops and the superpage CAM
are reset too, to keep them in flops. RAM contents are not reset and are read
only behind a valid flop. The lookup ports accept in the first cycle after
reset. The fence ports, the APB port, the controller's command register, the
walk scheduler's intake and the memory port's R and B ready open one cycle
later.

Clock gating
------------

The RTL has no clock gate of its own. Synthesis gates the clock of every
register that an enable holds: each set of up to 16 flops that share an
enable gets an integrated clock gate from the cell library in place of its
hold multiplexers. The enable is seen only where the whole word is written
under it (``if (write) q <= next;``). A word whose bits are written under
enables of their own (``q[index] <= 1'b1``), or that a default assignment
rewrites every cycle, keeps its multiplexers. For this reason the waiter
masks and valid bits of the slice, the tag engine's bypass slots and the walk
age matrix are written a whole entry, set, slot or matrix at a time. The PLRU
trees keep their multiplexers, because every node has an enable of its own,
and so do the pipeline registers, which are written every cycle. The
settings are described in ``tools/README.rst``.

Budgets
-------

Measured figures come from the named test in ``make test``, at the seed of its
list entry, and the clock from ``make synth`` and from ``make pnr``, which lays
out each unit alone and the whole top at the smallest tested configuration. In layout a unit's port budgets count from the clock pins
of its own earliest and latest flops, widened by a 25 ps skew allowance that
the top-level clock tree must meet between neighbouring units.

.. list-table::
   :header-rows: 1
   :widths: 16 22 32 30

   * - Figure
     - Target
     - Design
     - Measured
   * - clock
     - 384 MHz on ASAP7, slow corner
     - L1 compare and select in separate stages, slice RAM read over two
       stages, one decision per walk step stage
     - met by the synthesis estimate at the whole top (+7 ps, 1,574,212
       cells, 386,582 flops of which 364,562 clock-gated, 268,355 um2,
       33 ``fakeram7_128x64`` macros) and in every unit synthesized alone at
       full size (``make synth``). In layout (``make pnr``) all nine units
       meet setup and hold at both the slow and the fast corner, and so does
       the whole top at one core and one slice laid out as one block
   * - L1 hit
     - 2 D and 1 I lookups per cycle per core
     - answered two cycles after acceptance
     - two cycles (``l1_seed1`` case ``hit_latency``, ``top_superpages``)
   * - slice lookups
     - one per cycle
     - reservations in S1, no stalls
     - 1.000 per cycle from every core and from one (``slice_throughput``)
   * - L2 hits
     - 3.5 fills per cycle over eight cores, median L1-miss-to-fill
       latency 8 cycles or less
     - 5 cycles unloaded (receive buffer, S1, S2, S3 into the fill-link
       register, L1 fill buffer), and a 6-cycle loop per miss entry
     - 3.52 fills per cycle while every core sends misses, median 6 cycles,
       5 cycles unloaded (``top_bench_l2hit``)
   * - walks
     - one fill every 20 cycles
     - three dependent reads per walk in the benchmark, about 17 cycles per
       fill over sixteen contexts (estimate)
     - one fill every 17.7 to 18.2 cycles with IDs shared across cores,
       3.99 to 4.00 reads per walk. With per-core IDs 27.1 to 28.3 cycles,
       and with 4 KiB pages in both stages and spread tables 62.3 to 67.1
       cycles, both reported as misses (``sys_bench_walks``, range over
       seeds 1 to 16)
   * - single-page global shootdown
     - acknowledged within 48 cycles
     - a single set read in each slice, the other targets in one to three
       cycles
     - 12 cycles for SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA under the
       L2-hit workload (``sys_bench_shootdown``)
   * - 1 GiB tag-policy invalidation
     - within 400 cycles, lookups keeping half their peak rate
     - 128 set reads per slice in parallel, paced as described under
       Slices
     - 325 cycles with slice lookups at 0.67 of their workload rate under
       the L2-hit workload (``sys_bench_tag_policy``), and 321 cycles with
       0.601 lookups per cycle in one slice (``slice_throughput``)
