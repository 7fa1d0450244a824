Formal proofs
=============

The proofs in ``formal/`` run SymbiYosys on single units at the small
configuration of two cores, one slice, two walkers and two tag contexts, with
the caches cut to a few entries. A unit that is too large for the engines as
a whole is split, and every assumption that one proof makes about a
neighbouring unit is asserted and proved on that neighbour. This document
says how the parts fit together, what each proof shows, with which engine and
to what depth, and what is left out.

Each unit has a harness (``*_fv.sv``) that drives its inputs and constrains
them with assumptions, and a property module (``*_props.sv``). The property
module is bound into the unit by a bind file or instantiated by the harness.
Every property is written twice in it: as a clocked assertion of one
expression over helper logic, which Yosys reads through ``read_slang``, and as
ordinary concurrent SVA, which runs in the simulator. Assertions named
``helper_*`` are invariants that k-induction needs, and they are proved with
the rest.

You run every proof with ``make formal``, or one proof with its target::

   make formal-l1_cam-clear

Each proof writes its log to ``build/formal/<unit>-<task>.log`` and prints its
engine, run time and result. An undecided proof, a timeout or a bounded run
that stops short of its depth fails the target.

Seventeen proofs run only by name or with ``make formal-extra``, not in
``make formal`` or CI. They repeat a proof of ``make formal`` at a smaller
figure of the same environment: the slice tasks ending in ``_tag2``,
``slice-link_any_stall`` (covered by ``slice-link_any_walk2``), and the
front-end tasks ending in ``_refuse2``, ``_refuse15``, ``_park_refuse2``,
``_park_refuse15`` and ``_tag2``, with ``core_front-link_inv_park_refuse15``.
A slice or walk side that meets the smaller figure also meets the larger one,
so the task at the larger figure (``_tag15`` or ``_park_tag15``) covers them
with a looser bound. Their results below are from runs by name.

Invalidation
------------

An invalidation is acknowledged by every target once nothing that it covers
remains there, and a walk that began before the operation must not install an
entry that the operation covers. The proofs below take this apart by holder.

L1 TLBs
~~~~~~~

The L1 of a core records every operation in its first cycle and the block
mask of a tag-policy range in its second. From the third cycle it checks one
group of 16 CAM entries a cycle over shared compare lanes and acknowledges in
the cycle after the last group (the sixth cycle with 48 DTLB entries). The
install of a fill taken in the cycle before the operation is cancelled in the
first cycle, and no fill is taken in the first two cycles, so every fill taken
later is checked against the complete history. A fill taken during the check
may install into a group that is already checked, because the receipt check
refuses every fill older than the operation that overlaps it. A newer fill
holds the new translation and is kept. The four proofs compose as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Proof
     - What it shows
     - Assumes, and where that is proved
   * - ``l1_cam-clear``
     - In the cycle after the last group is checked, no valid CAM entry is
       covered by the operation unless it was written during the check.
       Address fences are matched at the leaf size, a GVMA takes every entry
       of its VMID, and a tag-policy range takes every entry whose pages it
       overlaps. The CAM has 17 entries, so two groups are checked.
     - Groups are checked in order from zero with the operation and its
       block mask held. This order is not proved. ``l1_clear_applied`` in
       ``l1_front-glue`` shows only that the last group of each CAM is
       checked before the acknowledgment.
   * - ``l1_epoch-receipt``
     - From the cycle after its first cycle, the receipt check refuses every
       item older than an operation that reaches the core and touches the
       item (same address space and 1 GiB region, or 512 GiB region for a
       leaf of that size, same VMID for a GVMA, or a host-physical overlap
       for a tag-policy range), however many operations later, and every
       item more than four epochs behind.
     - The channel rules below
   * - ``l1_front-glue``
     - No fill is taken in the first two cycles of an operation, and no
       install lands in them. Every operation that reaches the core has the
       last group of both CAMs checked before it is acknowledged. The CAMs
       install only a fill that passed the receipt check in the cycle
       before. No fill copy is written while a waiter still reads it.
     - The channel and fill rules below
   * - ``l1_front-merge``
     - A fill that fails the receipt check answers no waiter, which is the
       L1 side of review finding R2. At the acknowledgment of an operation,
       every fill copy written before it whose item the operation touches is
       marked stale, so a waiter replayed from it misses again. Every
       operation that covers an installed entry touches the item that the
       receipt check compared, and no fill older than a running operation
       installs an entry that the operation covers
       (``l1_no_covered_install``). Also the merge properties below.
     - The channel and fill rules below
   * - ``l1_cam-clear``, ``l1_epoch-receipt`` and ``l1_front-merge`` together
     - After the acknowledgment, a covered entry can be valid only if it was
       installed from a fill at least as new as the operation.
     -

The design compares tag-policy ranges by aligned blocks, which removes more
than the range but never less. The properties name the exact overlap of the
range with the host pages of an entry or item (its page masked at its size),
so they hold for any block compare that contains it.

The item compare of ``l1_front-merge`` is what lets the receipt check stand
for the CAM clear. ``l1_front-merge`` is a k-induction of depth 3 that proves
the properties of ``l1_front-glue`` again together with its own, and rests on
these invariants of the harness (``formal/alp_l1_front_fv.sv``):

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``timing_operation``
     - the L1's record of the operation on the channel (first cycle,
       second cycle, sweep group and acknowledgment) follows the cycles
       since it started, the newest history entry holds it with its block
       mask, the property module's view of the channel matches, and an
       operation presented for longer than the L1 takes to acknowledge it
       has been acknowledged
   * - ``helper_waiters``
     - new lookups in stage 2 never outnumber the free waiting entries, a
       park candidate points at a waiting entry of its own TLB in the
       candidate state, a replay in stage 2 carries the request and port of
       its waiting entry, every waiting entry in the pipe state has exactly
       one replay, no waiting entry holds the unused state encoding or an
       unknown port, and the receipt result that the response unit
       registered for the last fill is the one the property module saw
   * - ``helper_keys_small``
     - every request in stage 2, every waiting request, every park
       candidate and every busy miss entry holds an address and context
       from the reduced space that the harness offers the core ports

Walk caches
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Proof
     - What it shows
     - Assumes, and where that is proved
   * - ``walk_cache-vs_nonleaf``, ``walk_cache-g_nonleaf``,
       ``walk_cache-g_leaf``
     - From a clear until the next install, no valid entry is covered by the
       operation and no install waits for the data array. A fence without an
       address takes the matching pointers, and a GVMA takes the
       guest-physical leaves it names.
     - No install in the cycle of the clear (``walk_inv-closed``)
   * - ``walk_inv-closed``
     - The walk scheduler clears all three caches in the first cycle of every
       operation and installs nothing from that cycle through its
       acknowledgment. A walk that an operation marked installs nothing
       before it restarts.
     - The existing walk scheduler harness
       (``formal/alp_walk_sched_fv.sv``)

Together they give that nothing covered is left at the walk scheduler's
acknowledgment, and that a walk begun before the operation and overlapping it
never installs afterwards.

Tag cache
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Proof
     - What it shows
     - Assumes, and where that is proved
   * - ``tag_cache-clear``
     - In the cycle after a clear, no valid entry lies in a 2 MiB region that
       the cleared page range overlaps.
     - No write in the cycle of the clear (``tag_engine-clear``)
   * - ``tag_engine-clear``
     - The tag engine clears the cache over the operation's range in the
       first cycle of every tag-policy operation, writes nothing in that
       cycle, and acknowledges in the next.
     - The channel rules (``shootdown-channel``)
   * - ``tag_engine-stale``
     - From the acknowledgment of a tag-policy operation on, a fill that
       leaves the engine with attributes taken from table data read before
       the operation started, and whose page the operation's range covers,
       carries an epoch older than the operation. Every receipt check that
       compares the operation drops it.
     - The channel rules (``shootdown-channel``). Memory answers only reads
       that it has taken. Items arriving, held and leaving trail the epoch
       counter by at most 126.

``tag_engine-stale`` follows one tag-policy operation, chosen freely by the
harness, and marks every register of the engine that holds table data from
before its first cycle: a context's data word, descriptor pointer and
attributes, a read in flight, a cache entry and the output register. The
marks move with the data. A read through a marked pointer returns marked
data, a cache write takes the mark of the written word, and a resolved
context takes the mark of the word it used, from its own data or from the
cache entry that hit. Results that need no table read (pages outside the
table and tagging off) carry no mark, and fault fills, which are never
installed, are left out. This is review case S1 and its neighbours: a summary
read in flight, a context that has finished but not left, and a fill waiting
at the output.

The induction rests on these invariants, proved with the property: a pass in
the lookup pipeline belongs to a context that waits for it in the step it was
taken in, a read in flight belongs to a waiting context, the operation on the
channel is numbered one past the counter and the history holds the last
operations newest first, a valid cache entry has a unique key and an old one
lies outside the watched range, old data in a context belongs to a region
that the operation does not touch, attributes from a table word are at most
2 MiB wide, only an operation past its first cycle stamps an item one epoch
ahead, and an old fill at the output is outside the range or older than the
operation.

Slice superpage array
~~~~~~~~~~~~~~~~~~~~~

``l2_super-clear`` shows that in the cycle after a flash clear no valid entry
of the superpage array is covered by the operation. Address fences are
matched at the leaf size, up to 512 GiB, a GVMA with an address takes the
entries of its VMID whose guest region hash it names, at 1 GiB or at the
512 GiB of the entry's G-stage leaf (and G-stage-only
entries of the page it names), and a tag-policy range takes every entry whose
pages it overlaps. The proof assumes that the slice installs no superpage in
the flash cycle that the operation covers. ``l2_way-receipt`` proves a
stronger rule on the slice: nothing is installed in the flash cycle at all,
because an operation does not start in an install's write slot.

Slice way array and receipt check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slice removes way entries in three ways. In the first cycle of an operation
it flash-clears every entry whose filter bits match (leaves larger than 4 KiB
by region hash, GVMA by VMID and guest region hash, full flushes). From the
next cycle it reads sets through S1, the one set of the page for an address
fence of a 4 KiB leaf and every set for the other operations that need
reads, and clears in S3 each live way whose read entry the operation covers.
Installs that start before the operation and land after it are stopped by
the fill unit's receipt check, which compares the held walk result with the
operation in progress and aborts the install.

The three proofs run on the whole slice (``alp_l2_way_fv``) with four sets,
two miss entries and two superpage entries, and follow the operation on the
channel. The property module records every way install (the entry, its
guest-physical page and whether it came during the operation from a result
at least as new as the operation), so the cover rule is checked against what
was installed and not against the stored encoding.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Proof
     - What it shows
     - Assumes, and where that is proved
   * - ``l2_way-receipt``
     - From the flash cycle until the operation leaves the channel, the slice
       installs no entry, in the way array or the superpage array, from a
       walk result older than the operation that the operation covers.
       Nothing is installed in the flash cycle.
     - The harness rules below
   * - ``l2_way-clear``
     - At the acknowledgment, and while the acknowledged operation stays on
       the channel, no valid way entry is covered by the operation unless it
       was installed during the operation from a result at least as new.
       This covers the flash clear by filter bits, the single-set read, the
       sweep of every set with its throttle, and fills that race the reads
       (review finding R6).
     - ``l2_way-receipt``, taken as an assumption
   * - ``l2_way-after``
     - An operation picked at its flash clear is followed through eight
       later acknowledgments. Until then the slice installs no entry that
       it covers from a walk result older than it, after it has left the
       channel too. A result taken in the meantime meets the operation in
       the receipt check's history, or is more than four epochs behind.
     - ``l2_way-receipt``, taken as an assumption

An entry is covered as follows. Address fences match at the entry's leaf size
(up to 512 GiB) with the ISA's ASID and VMID rules. A GVMA with an address
takes every entry of its VMIDs whose G-stage leaf lies in the same 1 GiB
guest-physical region as the address (512 GiB for a leaf of that size) and
every G-stage-only entry of the page it names. This is the exact region, so
it is stricter than the hash that the filter bits compare. A tag-policy range
takes every entry whose host pages it overlaps.

Together with ``l2_super-clear``, these give the slice's part of property 1:
at the acknowledgment nothing that the operation covers remains in either
array from before it, and no walk result older than the operation installs
afterwards. Past the eighth later acknowledgment a result older than the
operation is at least eight epochs behind, and the receipt check drops it as
too old. That last step is read from the RTL and is not part of a proof.

The slice harness follows these rules.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port or state
     - Assumption
   * - invalidation channel
     - one operation at a time, numbered one past the epoch counter, held
       through the acknowledgment and for any time after it, and the counter
       moves by one when it leaves. Operations are of any kind with any of the
       address, ASID and VMID operands, their pages are drawn like those of
       the request links, and tag-policy ranges include the full range.
   * - request links
     - one miss in each receive buffer, held until popped. Pages differ in
       bits 0, 1, 4, 9, 18 and 27, with Bare, single-stage, two-stage and
       G-stage-only regimes, one free ASID bit and one free VMID bit.
   * - walk results
     - a result is taken only for a miss entry that is valid, and carries the
       entry's page, ASID, VMID and regime, sizes no larger than the leaf, a
       free host page and, for two-stage entries, a free guest page and
       512 GiB flag. A G-stage-only result has the guest page of its own
       page. A result can be a fault. The proofs do not follow the miss
       entries, so they also assume that a key holds only page and VMID bits
       that the links can send (no page bit above 27, and VMID 0 for a regime
       without one), which the miss entries' copying of request keys gives.
   * - epochs of results
     - a result trails the next operation by at most 127 epochs or carries
       the epoch of the operation on the channel (a walker that finished the
       operation first). This holds for a result that waits at the port and
       for the one held in the fill unit.
   * - fill links and walk requests
     - ready at any time

The proofs were checked against single faults put into a copy of the RTL.
Each fault below makes its proof fail, either by a counterexample from reset
in a bounded run of the harness without its helper invariants, or in the
induction step at the helper named. The simulation column gives the
assertion that fails in ``formal_sva_l2_way_inv_race`` with the same fault.

.. list-table::
   :header-rows: 1
   :widths: 36 16 26 22

   * - Fault
     - Proof
     - Proof result
     - Simulation
   * - The fill unit ignores the operation in progress for a held result
       (``hit_now`` tied low)
     - ``l2_way-receipt``
     - counterexample at step 11
     - receipt and clear assertions
   * - The set-read clear in S3 is turned off
     - ``l2_way-clear``
     - counterexample at step 16
     - clear assertion
   * - The sweep stops one set short
     - ``l2_way-clear``
     - induction fails at ``l2_way_helper_sweep`` (no counterexample within
       18 cycles)
     - clear assertion
   * - 64 KiB leaves are left out of the flash clear by region
     - ``l2_way-clear``
     - induction fails at ``l2_way_helper_sweep``
     - clear assertion
   * - The receipt check skips the oldest history entry
     - ``l2_way-after``
     - induction fails at ``l2_receipt_after_helper_stale``
     - passes (not reached)

Shootdown controller
~~~~~~~~~~~~~~~~~~~~

The shootdown controller (``alp_shootdown``) and the invalidation network
(``alp_inv_net``) are proved together, with two cores, one slice and fence
queues of two entries, so with five targets: the core front end of each core, the slice, the walk scheduler
and the tag engine. The network registers each operation once and drives the
same ``inv_valid``, ``inv`` and ``epoch`` to every target, and it collects
one acknowledgment bit per target. A local operation is presented to every
core like a global one. Each L1 applies it only where it reaches that core
(a global or tag-policy operation, or a fence of its own core), as
``l1_front-glue`` proves, and the other cores acknowledge it without a
clear. The walk scheduler acknowledges for its three walk caches.

The harness leaves the fences, the commands, the starvation flag and all five
acknowledgments free. It assumes only that a target acknowledges at most
once per operation, in a cycle after the operation's first cycle and while
the operation is still presented.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Proof
     - What it shows
     - Depth
   * - ``shootdown-channel``
     - As every target sees the channel, one operation is presented at a
       time, stable until it leaves, and numbered one past the epoch
       counter. The counter moves by one, and only in the cycle the
       operation leaves. An operation leaves only after every target has
       acknowledged it. The controller completes an operation, pops a fence
       that is not a barrier and reports a command only after every target
       has acknowledged. No operation starts while the starving input is
       high, a published hold has an operation waiting, and a hold ends only
       with the start of its operation, in the first cycle in which the
       input is low.
     - unbounded
   * - ``shootdown-order``
     - Every fence accepted from a core is broadcast once, in the order the
       core sent it, as the operation it asks for (kind, global bit, issuing
       core, address, ASID and VMID, compared with a mapping written apart
       from the controller's). Each core's fences are acknowledged once each
       and in order, and a fence that is not a barrier only after every
       target has acknowledged its operation, so a barrier follows every
       older operation of its core. A tag-policy command is broadcast with
       its range and reported done only after every target has
       acknowledged it.
     - unbounded
   * - ``shootdown-l1_ack``, ``shootdown-slice_ack``,
       ``shootdown-walk_ack``
     - The L1 invalidation target (``alp_l1_epoch``), the slice invalidation
       control (``alp_l2_inv``) and the walk scheduler acknowledge once per
       operation, after its first cycle and while it is presented.
     - unbounded

The hold rules of ``shootdown-channel`` rest on three helper invariants of the
harness: a published hold has an operation waiting and none running, each
fence queue holds its count between its read and write pointers, and the
source of the running operation still requests it. A copy of the controller
that starts an operation while the starving input is high fails the task,
and a BMC run to 12 cycles finds the trace.

``shootdown-order`` keeps a shadow queue of the fences of each core. Its
induction ties every shadow entry to the place that holds the fence in the
design (the link buffer, the controller's fence queue, the acknowledgment
register or the network's acknowledgment register), the first entry of the
fence queue to the running operation, and the shadow command to the
controller's command register.

The proofs of the invalidation holders and of the controller lean on each
other as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Assumption
     - Made by
     - Proved by
   * - One operation at a time, stable until it leaves and held at least
       through the target's acknowledgment
     - ``l1_epoch-receipt``, ``l1_front-glue``, ``l1_front-merge``,
       ``walk_inv-closed``, ``tag_engine-clear``, ``tag_engine-stale``,
       ``shootdown-l1_ack``, ``shootdown-slice_ack``, ``shootdown-walk_ack``
     - ``shootdown-channel``
   * - An operation is numbered one past the epoch counter, and the counter
       moves by one in the cycle an operation leaves the channel
     - ``l1_epoch-receipt``, ``l1_front-glue``, ``l1_front-merge``,
       ``tag_engine-stale``
     - ``shootdown-channel``
   * - Every fence reaches the L1s with its own core, global bit, address
       and identifiers, and a local fence of another core is presented too
     - ``l1_front-glue`` (which operations reach a core)
     - ``shootdown-order``
   * - A target acknowledges once per operation, after the first cycle and
       while the operation is presented
     - ``shootdown-channel``, ``shootdown-order``
     - L1: ``shootdown-l1_ack``. Tag engine: ``tag_engine-clear``
       (acknowledgment in the cycle after the first). Slice:
       ``shootdown-slice_ack``. Walk scheduler: ``shootdown-walk_ack``
   * - The memory port answers a tag read only once, and only after taking it
     - ``tag_engine-stale``
     - ``mem_port-responses`` (its answer check for the tag requester,
       without bound)
   * - A fence address of a translated regime is sign-extended above bit 49
     - ``l1_front-glue``, ``l1_front-merge``
     - Not proved. The controller passes the address through unchanged
       (``shootdown-order``), and the core port must send a valid address
   * - Items trail the epoch counter by at most 126 or 127 epochs
     - ``l1_epoch-receipt``, ``tag_engine-stale``
     - Not proved. The design relies on no item being that old

Taken together, once an operation has been acknowledged to its requester
and the epoch counter has moved: every L1 that it reaches holds a covered
entry only if that entry was installed from a fill at least as new as the
operation, no walk cache holds a covered entry and no walk begun before the
operation installs one, the tag cache holds no summary of a region that the
operation touches, a fill with attributes read before a tag-policy operation
leaves the tag engine only as a stale item, the slice superpage and way
arrays hold no covered entry, and the slice installs no walk result older
than the operation that it covers (``l2_way-clear``, ``l2_way-receipt`` and
``l2_way-after``).

Environment
~~~~~~~~~~~

The harnesses reset the unit in the first cycle only. The L1 harnesses follow
these rules at the ports. The channel rules are the ones that
``shootdown-channel`` proves on the controller.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Assumption
   * - invalidation channel
     - one operation at a time, stable while valid and held at least through
       the unit's acknowledgment. An operation is numbered one past the
       epoch counter, and the counter moves by one in the cycle an operation
       leaves the channel. A fence address of a translated regime is
       sign-extended above bit 49, as the ISA's valid addresses are.
   * - arriving items (``l1_epoch-receipt``)
     - an item's epoch trails the counter by at most 127 or leads it by one.
       The 8-bit epochs compare modulo 256, so an item 128 or more behind
       would be misread, and the design relies on none being that old.
   * - core lookups
     - a refused lookup is held. Addresses and contexts are cut to the bits
       that steer the front end: Sv39 or Bare modes, one free ASID and VMID
       bit, zero table bases, and virtual pages that differ in bits 0, 1, 4,
       9 and 18 and the sign.
   * - fill receive buffer
     - a fill is held until popped and names only miss entries that were
       sent. Its waiters share one page and walk context, and its entry
       belongs to that page and context, with a size no larger than its leaf.

Merged misses
-------------

In the L1, requests that miss on a page with a miss in flight wait on that
miss entry. When its fill arrives, every waiter is moved on together and later
answered from one copy of the fill. ``l1_front-merge`` shows without bound:

* every waiter of an entry whose fill is popped moves to the filled state
  (state 6) in that cycle,
* a waiter takes a copy only by entering the filled state in the cycle in
  which the fill writes that copy, and takes the copy written then,
* a waiter leaves the filled state for the copy or replay state only if its
  fill passed the receipt check,
* no copy is written while a waiter still reads it (also proved without
  bound in ``l1_front-glue``).

So all waiters answered by one fill read the same unchanged copy.

The proof was checked against these faults, each put into a scratch copy of
the RTL:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault
     - Result
   * - a waiter of a fill leaves the filled state for the copy state even
       when the fill failed the receipt check
     - the induction fails at ``l1_stale_fill_answers_none``. BMC (ABC
       ``bmc3``) finds the same assertion failing at step 6
   * - an operation never marks a fill copy stale
     - the induction fails at ``l1_copy_marked``. BMC finds no
       counterexample within 13 cycles (smtbmc). In simulation the L1 unit
       test ``l1_copy_stale_refill`` fails with it (waiters answered from
       the stale copy), while ``formal_sva_inv_fence``, ``formal_sva_inv_r2``
       and ``formal_sva_inv_merges`` pass
   * - a copy write clears the stale mark of every copy
     - the induction fails at ``l1_copy_marked``. BMC to 8 cycles (ABC)
       finds no counterexample

The earlier proof was BMC to 8 cycles, which neither marking fault reaches.
No trace from reset to a marking failure has been found in this harness,
so whether the harness can hold a copy through an operation's sweep at all
is not shown (``doc/known_issues.rst``).

In the L2 slice, a miss that finds an open miss entry for its page and
context in S4 joins that entry as a waiter, from any core when IDs are
shared. A miss that finds neither a match nor a free entry is parked and
later retried through S1, where it can hit, join or allocate. When the
walk result of an entry has been installed, the walk fill sends the same
result to the fill link of every core with a waiter. ``slice-merge``
follows a watched pair of misses (see "Slice fills" below for the harness)
and proves without bound that:

* a miss that joined an entry, by allocating it, by merging into it or
  after parking, is filled with the last walk result that entry took,
  and that result covers the page and context of the miss,
* two misses that joined the same entry before it was reused receive the
  same fill.

The epoch of a fill is left out of the compare, because the slice refreshes
it while the fill waits for a link. A miss answered by a hit is not tied
to a walk by these properties.

Results
-------

The times below were measured with three proofs in parallel on a shared
machine under heavy load (a load average near 100 on eight cores), so they
are upper figures. The four L1 proofs were timed with up to three jobs in
parallel at a load average near 10. Most of the time of ``l1_front-glue``
goes into reading and flattening the front end.

.. list-table::
   :header-rows: 1
   :widths: 32 22 18 28

   * - Proof
     - Engine
     - Depth
     - Time
   * - ``l1_epoch-receipt``
     - k-induction (Yices)
     - unbounded
     - 48 s
   * - ``l1_cam-clear``
     - k-induction (Bitwuzla)
     - unbounded
     - 109 s
   * - ``l1_front-glue``
     - k-induction (Bitwuzla)
     - unbounded
     - 57 s
   * - ``l1_front-merge``
     - k-induction (Bitwuzla)
     - unbounded
     - 73 to 103 s of CPU, 175 to 185 s at a load average near 30
   * - ``walk_cache-vs_nonleaf``, ``-g_nonleaf``, ``-g_leaf``
     - k-induction (Bitwuzla)
     - unbounded
     - 10 to 15 s each
   * - ``walk_inv-closed``
     - k-induction (Bitwuzla)
     - unbounded
     - 57 s
   * - ``tag_cache-clear``
     - k-induction (Bitwuzla)
     - unbounded
     - 7 s
   * - ``tag_engine-clear``
     - k-induction (Bitwuzla)
     - unbounded
     - 7 s
   * - ``l2_super-clear``
     - k-induction (Bitwuzla)
     - unbounded
     - 133 s
   * - ``shootdown-channel``
     - k-induction (Bitwuzla)
     - unbounded
     - 4 s
   * - ``shootdown-order``
     - k-induction (Bitwuzla)
     - unbounded
     - 42 s
   * - ``shootdown-slice_ack``
     - k-induction (Bitwuzla)
     - unbounded
     - 1 s
   * - ``shootdown-walk_ack``
     - k-induction (Bitwuzla)
     - unbounded
     - 42 s
   * - ``shootdown-l1_ack``
     - k-induction (Bitwuzla)
     - unbounded
     - 2 s
   * - ``tag_engine-stale``
     - k-induction (Bitwuzla)
     - unbounded
     - 29 s
   * - ``slice-merge``
     - k-induction (Bitwuzla)
     - unbounded
     - 150 s
   * - ``l2_way-receipt``
     - k-induction (Bitwuzla)
     - unbounded
     - 90 s
   * - ``l2_way-clear``
     - k-induction (Bitwuzla)
     - unbounded
     - 292 s
   * - ``l2_way-after``
     - k-induction (Bitwuzla)
     - unbounded
     - 46 s

``l1_front-merge`` has a limit of 600 seconds, the other L1 proofs 300, and
the ``shootdown``, ``tag_engine`` and ``l2_way`` proofs 600. The ``l2_way``
times were measured one proof at a time at a load average of 20 to 50, and
``l2_way-clear`` has taken from 160 to 290 seconds.

Properties in simulation
------------------------

The file lists ``formal/sim/inv_sys_sva.f`` and ``formal/sim/inv_top_sva.f``
bind the same property modules into the full design, and
``formal/sim/tests.list`` runs them in system tests of fences, the stale-fill
race and tag policy, and in the top-level merge tests. In simulation the
receipt check is compared with a shadow of the last eight operations instead
of one followed operation, and the item compare uses the operation in
progress.

``formal/sim/shootdown_sva.f`` binds the controller's channel and fence
properties and the target acknowledgment property into the full design,
and ``formal/sim/tag_sva.f`` binds the stale attribute property into the tag
engine's unit testbench. There the property follows every tag-policy
operation in turn, and the shadow queue of fences holds sixteen entries.

``formal/sim/l2_way_slice_sva.f`` and ``formal/sim/l2_way_sys_sva.f`` bind the
slice way array and receipt properties into every slice of the slice
testbench and of the system testbench. ``formal/sim/tests.list`` runs them in
the slice's invalidation race tests at 128 and 4 sets and its random test,
and in the system fence, stale-fill and tag-policy tests. There the record of
way installs has the full set count, and the RAM behind it is the macro
model. Instead of one followed operation, every install is compared with the
last eight operations that started in the slice.

Not covered
-----------

* The slice merge proof with invalidations (``slice-merge_inv``) covers
  walk results dropped by the receipt check and walked again, with a walker
  that returns the epoch of the walk, the counter or the operation in
  progress. The slice invalidation proofs assume that miss entry keys hold
  only what the links send.
* The L1 receipt check and CAM clear are proved for the L1 of one core. That
  the same broadcast reaches every core is a matter of the top level's
  wiring, which no proof reads. The system tests of
  ``formal/sim/shootdown_sva.f`` check the channel as the targets see it.
* Fills that have left the tag engine, in the slice and on the fill links, are
  dropped by the slice and L1 receipt checks. The slice check is proved by
  ``l2_way-receipt`` and ``l2_way-after``.
* The walker's side of the fill rules above: that a walk result carries the
  translation of the page that was walked. The slice side is proved by
  ``slice-safety`` and ``slice-merge``.

Responses
---------

Every lookup accepted on a core port must be answered exactly once, on the
port that took it, with its own tag. The proof splits this into two parts.
At most one response per tag is proved at the fault and response unit
(``alp_resp``) alone. At least one response within a bound is proved at the
core front end (``alp_core_front``), which adds the L1 TLBs, the miss
entries, the fill copies and the request link.

Both harnesses follow one watched tag. The unit only carries tags, so the
harness gives the watched request tag 0 and every other request tag 1,
which stands for every pair of distinct tag values and keeps the proof
small. The core never offers the watched tag on two ports in one cycle and
offers it again only once its response has been seen.

At most one response
~~~~~~~~~~~~~~~~~~~~

``resp-safety`` proves, for any behaviour of the L1 TLBs, that a response
with the watched tag comes only while that tag is outstanding and that no
two ports answer it in the same cycle. Every TLB input of ``alp_resp`` is
left free in every cycle (translations, merge and park answers, fills and
fill copies), so the result holds whatever the L1 does. The unit has four
waiting entries. The proof is by
induction of depth 2 (smtbmc with bitwuzla, about 45 s of CPU time), so it
holds for every reachable state and not only to a depth. These invariants of
the unit are proved with it:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Statement
   * - ``watch_held_once``
     - the watched request is held in exactly one place while it is
       outstanding (a new lookup in stage 2, a waiting entry that is not
       free, or a response register) and in none otherwise
   * - ``room_for_fresh``
     - there are at least as many free waiting entries as new lookups in
       stage 2
   * - ``replay_owns_waiter``
     - a replay in stage 2 carries the request of its waiting entry, which
       is in the pipe state, belongs to that port and is replayed by no
       other port
   * - ``pipe_has_replay``
     - every waiting entry in the pipe state has its replay in stage 2
   * - ``candidate_waits``
     - a park candidate points at a waiting entry of its own TLB that is in
       the candidate state

Bound on the response
~~~~~~~~~~~~~~~~~~~~~

``core_front-bound`` and ``core_front-matched`` prove that the watched
lookup is answered within ``ResponseBound`` cycles of its acceptance. Both
are k-inductions (smtbmc with Bitwuzla) of depth 2, so the bound holds in
every reachable state and not only to a depth. Both TLBs have two entries,
and the unit has four waiting entries. A lookup meets full miss entries and
other waiters ahead of it in the park and replay arbiters.

The harness plays the slice. Two of its figures are parameters, so that
they can be set to whatever the slice proofs give.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Parameter
     - Rule of the harness
   * - ``LinkBound`` (``P``)
     - The request link ends in a receive buffer of two misses, as the
       crossbar builds it, and the miss at its head is popped within ``P``
       cycles of reaching the head. The link is ready while the buffer has
       room.
   * - ``FillLatency`` (``F``)
     - Every popped miss is owed exactly one fill, which names it by the
       ``F``-th cycle after the pop in which the fill buffer can take a
       fill. Cycles in which the front end holds a fill back do not count
       against the slice.

A fill names only owed misses, all of one page. A fill that names a store
miss is ready for the store in the form that ``slice-dirty`` proves: it
faults, carries a store fault, has a leaf that refuses the store, or has D
set in every stage that the miss's regime uses, checked with the privilege,
SUM and VS-stage SUM that the miss carries. A store that the leaf refuses
therefore gets a clean fill and is answered with a page fault, and its
answer is inside the bound. Other fills may have D clear. Invalidations are
off, because a refused fill repeats the miss. The tasks with invalidations
on are described under "Bound with invalidations on" below.

Every lookup has a free privilege, SUM and VS-stage SUM, stores included.
A store that waits on a miss entry of another store is answered from that
entry's fill only if the fill is ready for the waiting store too. The
harness states this as a helper assertion: the entry's walk serves the
waiting store, which holds when, for either value of the leaf's U bit, the
leaf allows the waiting store only where it allows the store that opened
the entry. The harness evaluates this from the U check alone and does not
use the design's package functions.

These two tasks replace the earlier ones of the same names, which assumed
a request link that is ready in every cycle and D set in both stages of
every store fill. Neither holds in the design. ``core_front-bound`` sets
``P`` = 1 and ``F`` = 8, a slice that pops a miss in the cycle it arrives.
``core_front-matched`` sets ``P`` = 16 and ``F`` = 44, the figures of
``slice-link`` and ``slice-bound``. The tasks below set ``P`` = 34, the pop
bound of ``slice-link_stall``, and take ``F`` from the slice tasks whose
fill links stall for up to ``S`` = 6 cycles and whose walk side presents a
result within the walk time plus two cycles and refuses a walk request for
up to the refusal time. Each task is named ``core_front-matched_`` or
``core_front-link_`` followed by the suffix. In the ``tag`` and
``park_tag`` tasks the walk time also contains the tag engine's time and
the wait of a walk result while the tag engine refuses it. All figures are
in cycles.

.. list-table::
   :header-rows: 1
   :widths: 14 10 10 12 30 24

   * - Suffix
     - Walk time
     - Refusal
     - ``F``
     - Slice tasks that prove ``F``
     - Misses that ``F`` covers
   * - ``walk2``
     - 2,279
     - 0
     - 2,363
     - ``slice-bound_walk2``
     - never parked
   * - ``walk15``
     - 3,813
     - 0
     - 3,897
     - ``slice-bound_walk15``
     - never parked
   * - ``refuse2``
     - 2,279
     - 1,139
     - 4,641
     - ``slice-bound_refuse2``
     - never parked
   * - ``refuse15``
     - 3,813
     - 1,906
     - 7,709
     - ``slice-bound_refuse15``
     - never parked
   * - ``park_refuse2``
     - 2,279
     - 1,139
     - 41,932
     - ``slice-retry_refuse2``, ``slice-park_refuse2``
     - every miss
   * - ``park_refuse15``
     - 3,813
     - 1,906
     - 69,544
     - ``slice-retry_refuse15``, ``slice-park_refuse15``
     - every miss
   * - ``tag2``
     - 89,664
     - 44,579
     - 178,906
     - ``slice-bound_tag2``
     - never parked
   * - ``tag15``
     - 116,288
     - 57,826
     - 232,024
     - ``slice-bound_tag15``
     - never parked
   * - ``park_tag2``
     - 89,664
     - 44,579
     - 1,610,317
     - ``slice-retry_tag2``, ``slice-park_tag2``
     - every miss
   * - ``park_tag15``
     - 116,288
     - 57,826
     - 2,088,379
     - ``slice-retry_tag15``, ``slice-park_tag15``
     - every miss

Note that the slice proves ``P`` = 34 only while no miss is parked or
retried, and only with a walk time of 2 cycles and no refusals. The
``park_refuse`` and ``park_tag`` tasks therefore pair an ``F`` that covers
parked misses with a ``P`` that does not. ``core_front-matched_any`` and
``core_front-link_any`` set ``P`` = 135, which ``slice-link_any`` proves in
every cycle, parked or not, and ``F`` = 463, which ``slice-park`` proves for
every miss. Both slice tasks hold at ``S`` = 0, a walk time of 2 cycles and
no refusals, that is with fill links that never stall and a walk side that
answers within four cycles (see "Chain from a lookup to its answer"
below).

The proof follows every lookup, not only the watched one, through the
phases below. A ghost counter measures the time spent in each phase, and an
assertion bounds it. The bound of a phase that waits for other requests is
proved from the bounds of the phases it waits for, so the assertions hold
together by induction. In the formulas, ``W`` is the number of waiting
entries, ``M`` = 8 the number of L1 miss entries of the core, ``B`` = ``W``
+ 1 the bound on a held fill and ``E`` the bound on a miss entry.

.. list-table::
   :header-rows: 1
   :widths: 26 24 9 9 32

   * - Phase
     - Bound
     - ``P`` = 1, ``F`` = 8
     - ``P`` = 16, ``F`` = 44
     - Why it ends
   * - miss entry waiting for the link (``SEND``)
     - (``M`` - 1) x (``P`` + 1) + ``P``
     - 15
     - 135
     - the link arbiter is round robin over the miss entries, and the link
       register waits at most ``P`` cycles for room
   * - miss on the link register
     - ``P`` + 1
     - 2
     - 17
     - the buffer is full only until its head is popped
   * - miss in the receive buffer
     - 2 x ``P``
     - 2
     - 32
     - at most one miss is ahead of it
   * - popped miss, until a fill naming it is loaded
     - ``F`` x (``B`` + 1)
     - 48
     - 264
     - the slice names it by the ``F``-th cycle in which the buffer is
       free, and the buffer holds a fill for at most ``B`` cycles
   * - fill held in the buffer, copies of a TLB all in use
     - ``B``
     - 5
     - 5
     - no waiter takes a copy while the fill is held, and every holder is
       replayed within the replay bound and leaves stage 2 two cycles later
   * - miss entry, allocation to fill (``E``)
     - the phases above, plus one cycle at each hand-over
     - 73
     - 454
     -
   * - park candidate
     - ``E``
     - 73
     - 454
     - a candidate waits only while every miss entry of its TLB is busy
       and none is filled, so each of them is older than the candidate
   * - waiting entry in ``WAIT_PARK``
     - (``E`` + 1) x (``W`` - 1) + ``E``
     - 295
     - 1,819
     - the park arbiter is round robin over the waiting entries and takes
       a new candidate as soon as the last one is placed
   * - waiting entry in ``WAIT_MISS``
     - ``E``
     - 73
     - 454
     - its miss entry stays busy until the fill that moves it on
   * - waiting entry in ``WAIT_FILL`` or ``WAIT_COPY``
     - ``W`` - 1
     - 3
     - 3
     - the replay arbiter of each port is round robin over the waiting
       entries, and a replay goes ahead of a new lookup
   * - one round, from a miss in stage 2 to its replay in stage 2
     - the park, candidate, ``WAIT_MISS`` and replay bounds, plus one
       cycle after each
     - 448
     - 2,734
     -
   * - ``ResponseBound``
     - two rounds plus six cycles
     - 902
     - 5,474
     -

In closed form, ``E`` = (``M`` - 1) x (``P`` + 1) + 4 x ``P`` + 2 +
``F`` x (``W`` + 2) + ``W`` + 1, one round is (``E`` + 2) x (``W`` - 1) + 3 x
``E`` + 4, and ``ResponseBound`` is twice the round plus 6. The harness
computes these from its parameters (``formal/alp_core_front_fv.sv``) and
sizes its ghost counters for the largest of them, so you can run it at
other figures by setting ``LinkBound`` and ``FillLatency`` alone. The
counters are 23 bits wide at ``P`` = 34 and ``F`` = 69,544, and 28 bits at
``F`` = 2,088,379.

With ``M`` = 8 and ``W`` = 4 the formulas reduce to ``E`` = 11 x ``P`` + 6 x
``F`` + 14 and ``ResponseBound`` = 132 x ``P`` + 72 x ``F`` + 194. Over the
two-place fill link (see "Chain from a lookup to its answer") they are
``E`` = 11 x ``P`` + 7 x ``F`` + 20 and ``ResponseBound`` = 132 x ``P`` + 84 x
``F`` + 266. ``P`` enters only the three link phases of a miss entry, so each
cycle of ``P`` adds 11 cycles to ``E`` and 132 to the bound, while each cycle
of ``F`` adds 6 or 7 to ``E``. A pop bound of thousands of cycles therefore
changes the bound far less than the fill bound does. At ``F`` = 69,544,
``P`` = 5,000 gives 5,667,362 cycles (6,501,962 over the two-place link)
against 5,011,850 (5,846,450) at ``P`` = 34, and at ``F`` = 2,088,379 the
``P`` term stays below one percent of the bound for any ``P`` under 10,000.
The bound at such a ``P`` is proved only once a task runs at it.

A k-induction proves the bound only at the figures it runs with. With
``FreeLinkBound`` and ``FreeFillLatency`` set, ``P`` and ``F`` are instead
inputs that the solver chooses once and holds (``P`` from 1 to 255, ``F``
from 1 to 65,535), and the harness checks the formula for every choice.
That task, ``core_front-figures``, was not decided. Bitwuzla stopped at the
task's limit of 600 s, and Yices, with ``P`` below 64 and ``F`` below 4,096,
stopped at 2,700 s, both in the last induction step. With ``P`` held at 34
and only ``F`` free, Bitwuzla had not decided it after 1,500 s either. These
runs had one other proof beside them at a load average of 16 to 43. The task
is not part of ``make formal``, and the bound is proved only at the points
below.

The run times below were measured with one other proof beside each, on a
shared machine at a load average near 34 on eight cores.

.. list-table::
   :header-rows: 1
   :widths: 26 26 12 18 18

   * - Task
     - Engine
     - Depth
     - CPU time
     - Wall time
   * - ``core_front-bound``
     - k-induction (Bitwuzla)
     - 2
     - 81 s
     - 190 s
   * - ``core_front-matched``
     - k-induction (Bitwuzla)
     - 2
     - 76 s
     - 127 s
   * - ``core_front-reach``
     - cover (Yices), ``P`` = 4
     - 14
     - 34 s
     - 61 s

The tasks at the slice figures are k-inductions of depth 2 (smtbmc with
Bitwuzla) as well. The two-place link forms are described under "Chain from
a lookup to its answer" below. The ``walk`` tasks were measured with one
other proof beside each, at a load average of 12 to 23 on eight cores, and
the others with at most one other proof beside each, at a load average of
1 to 40 on eight cores. Each took under 300 MB and less than about ten minutes
of wall time, and all of them are part of ``make formal``.
``core_front-matched_tag2`` took 790 s of wall time in a first run at a load
average of 18 to 36, and the 358 s of the table when run again at 7 to
10.

.. list-table::
   :header-rows: 1
   :widths: 26 6 10 10 12 14 10 12

   * - Task
     - ``P``
     - ``F``
     - ``E``
     - Round
     - ``ResponseBound``
     - CPU time
     - Wall time
   * - ``core_front-matched_walk2``
     - 34
     - 2,363
     - 14,566
     - 87,406
     - 174,818
     - 196 s
     - 258 s
   * - ``core_front-link_walk2``
     - 34
     - 2,363
     - 16,935
     - 101,620
     - 203,246
     - 189 s
     - 263 s
   * - ``core_front-matched_walk15``
     - 34
     - 3,897
     - 23,770
     - 142,630
     - 285,266
     - 239 s
     - 296 s
   * - ``core_front-link_walk15``
     - 34
     - 3,897
     - 27,673
     - 166,048
     - 332,102
     - 217 s
     - 241 s
   * - ``core_front-matched_refuse2``
     - 34
     - 4,641
     - 28,234
     - 169,414
     - 338,834
     - 210 s
     - 211 s
   * - ``core_front-link_refuse2``
     - 34
     - 4,641
     - 32,881
     - 197,296
     - 394,598
     - 225 s
     - 265 s
   * - ``core_front-matched_refuse15``
     - 34
     - 7,709
     - 46,642
     - 279,862
     - 559,730
     - 182 s
     - 217 s
   * - ``core_front-link_refuse15``
     - 34
     - 7,709
     - 54,357
     - 326,152
     - 652,310
     - 310 s
     - 366 s
   * - ``core_front-matched_park_refuse2``
     - 34
     - 41,932
     - 251,980
     - 1,511,890
     - 3,023,786
     - 295 s
     - 335 s
   * - ``core_front-link_park_refuse2``
     - 34
     - 41,932
     - 293,918
     - 1,763,518
     - 3,527,042
     - 333 s
     - 370 s
   * - ``core_front-matched_park_refuse15``
     - 34
     - 69,544
     - 417,652
     - 2,505,922
     - 5,011,850
     - 323 s
     - 336 s
   * - ``core_front-link_park_refuse15``
     - 34
     - 69,544
     - 487,202
     - 2,923,222
     - 5,846,450
     - 326 s
     - 355 s
   * - ``core_front-matched_tag2``
     - 34
     - 178,906
     - 1,073,824
     - 6,442,954
     - 12,885,914
     - 355 s
     - 357 s
   * - ``core_front-link_tag2``
     - 34
     - 178,906
     - 1,252,736
     - 7,516,426
     - 15,032,858
     - 386 s
     - 399 s
   * - ``core_front-matched_tag15``
     - 34
     - 232,024
     - 1,392,532
     - 8,355,202
     - 16,710,410
     - 344 s
     - 480 s
   * - ``core_front-link_tag15``
     - 34
     - 232,024
     - 1,624,562
     - 9,747,382
     - 19,494,770
     - 433 s
     - 585 s
   * - ``core_front-matched_park_tag2``
     - 34
     - 1,610,317
     - 9,662,290
     - 57,973,750
     - 115,947,506
     - 405 s
     - 428 s
   * - ``core_front-link_park_tag2``
     - 34
     - 1,610,317
     - 11,272,613
     - 67,635,688
     - 135,271,382
     - 455 s
     - 464 s
   * - ``core_front-matched_park_tag15``
     - 34
     - 2,088,379
     - 12,530,662
     - 75,183,982
     - 150,367,970
     - 441 s
     - 486 s
   * - ``core_front-link_park_tag15``
     - 34
     - 2,088,379
     - 14,619,047
     - 87,714,292
     - 175,428,590
     - 478 s
     - 496 s
   * - ``core_front-matched_any``
     - 135
     - 463
     - 4,277
     - 25,672
     - 51,350
     - 208 s
     - 215 s
   * - ``core_front-link_any``
     - 135
     - 463
     - 4,746
     - 28,486
     - 56,978
     - 186 s
     - 193 s

The forms with invalidations on were run at the largest figures without the
tag engine, ``P`` = 34 and ``F`` = 69,544, as
``core_front-matched_inv_park_refuse15`` and
``core_front-link_inv_park_refuse15``. They prove a ``QuietBound`` of
5,429,504 and 6,333,654 cycles (``E`` = 417,652 and 487,202) and took
381 s and 447 s of CPU time (399 s and 633 s of wall time) under the same
conditions. Note that no slice proof gives this ``F`` with invalidations on,
because a parked miss then has no proved bound, and that with invalidations
on the front end leaves a fill link without a credit for up to ``S`` = 8
cycles where the slice tasks allow 6. These two tasks therefore show only
that the front-end proof closes at that size.

Each proof was seen to fail on a fault put into a scratch copy of the RTL:

.. list-table::
   :header-rows: 1
   :widths: 50 16 34

   * - Fault
     - Task
     - Result
   * - the response check tests a store for D before it tests the leaf's
       permission, so a store that the leaf refuses and that has D clear
       misses again
     - ``core_front-bound``
     - the induction fails at ``helper_watch_left``
   * - the link register takes a new miss only in a cycle after it was
       empty, never in the cycle in which the slice takes the last one
     - ``core_front-matched``
     - the induction fails at ``helper_entry_send``
   * - a store merges into any store miss entry of its page, whatever the
       privilege and SUM of the two stores
     - ``core_front-bound``
     - the induction fails at ``helper_wait_miss``, and a BMC run of the
       same task to depth 12 reaches a waiting store whose entry's walk
       does not serve it at step 6

The tasks at the refusal, parked-miss, tag-engine and ``any`` figures were
each seen to fail on one of the faults of this section or of "Held fills",
put into a scratch copy of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 44 30 26

   * - Fault
     - Task
     - Result
   * - the link register takes a new miss only in a cycle after it was
       empty
     - ``core_front-link_any``,
       ``core_front-link_park_refuse2``,
       ``core_front-matched_park_tag15``,
       ``core_front-matched_refuse2``
     - the induction fails at ``helper_entry_send``
   * - a fill waits for a free copy in the DTLB even when it names only
       ITLB misses
     - ``core_front-link_refuse15``,
       ``core_front-matched_any``,
       ``core_front-matched_tag2``
     - the induction fails at ``fill_held_reason``
   * - a waiter in ``WAIT_PARK`` also keeps its copy in use
     - ``core_front-link_park_tag2``
     - the induction fails at ``phase_entry`` and ``phase_run``, among others
   * - a waiter in ``WAIT_PARK`` also keeps its copy in use
     - ``core_front-link_tag15``
     - the induction fails at ``phase_blocked`` and ``phase_run``, among others
   * - a waiter in ``WAIT_PARK`` also keeps its copy in use
     - ``core_front-matched_park_refuse15``
     - the induction fails at ``helper_run_holder`` and
       ``helper_unready_holder``
   * - a waiter of a refused fill goes to ``WAIT_MISS`` on its freed miss
       entry instead of back to ``WAIT_PARK``
     - ``core_front-matched_inv_park_refuse15``
     - the induction fails at ``helper_wait_miss``
   * - the L1 receipt check also refuses a fill as new as an overlapping
       operation in its history
     - ``core_front-link_inv_park_refuse15``
     - the induction fails at ``helper_fill_late``

A lookup can miss twice. A replay that is not answered from its copy needs
a walk for the guest-physical address, and its second miss is marked
walk-required, so the copy that answers it carries that address and the
next replay is answered. The helper assertions state this: a waiting entry
that needs a walk waits on a miss entry that needs one, and its copy holds
the guest-physical address, and a waiting store has a store miss entry of
its own regime whose walk serves it and a copy that is ready for it. The
watched lookup carries the time it has left as a sum over the phases still ahead of it, and the
induction checks that its age plus that remainder never exceeds
``ResponseBound`` - 1.

The remaining helper assertions tie the phases together. Each miss entry
is in exactly one place (waiting to be sent, on the link register, in the
receive buffer, owed by the slice or named by the fill in the buffer), the
buffer head has waited less than ``P`` cycles and a stalled link register
no longer than the head, a candidate is the only waiting entry in
``WAIT_CAND`` and carries its waiter's miss, regime, privilege and SUM, a
waiting entry in ``WAIT_COPY`` has a replay of its port in stage 2, a
waiting entry in ``WAIT_FILL`` follows a fill popped in the cycle before,
and the invalidation logic stays idle. The invariants of ``resp-safety``
are proved again here on the whole front end.

``core_front-wide`` runs the same harness with eight waiting entries, more
than the four fill copies of a TLB, so it also covers a fill held back
because every copy of its TLB is in use. At ``P`` = 1 and ``F`` = 8 it gives
``E`` = 109 and a ``ResponseBound`` of 2,222 cycles, by k-induction of depth 3
in 166 s of CPU time and 173 s of wall time at the same load. It is not part
of ``make formal`` because of that time.

The cover task ``core_front-reach`` shows that the cases the bound is about
occur: a watched lookup answered eight or more cycles after acceptance, a
fill that answers two misses, a watched replay that misses again, a fill
that names a miss after the buffer was free without it, a link register
held while the receive buffer is full, a store fill with D clear and no
fault, and two store miss entries of one page, one of which was opened by
a store that the other's walk does not serve (steps 6 to 11). With four waiting entries and four
copies per TLB a fill is not held back in practice, because a waiter alone
on its port is replayed at once.

Held fills
~~~~~~~~~~

The front end takes at most one fill a cycle. It holds the fill at the head
of its buffer back only while every copy of a TLB that the fill names is in
use, or in the first two cycles of an operation on the invalidation channel,
so that the fill is checked against a complete history. Every proof task of
``core_front.sby`` on the response harness (one slice) proves this, with these
properties, where ``W`` is again the number of waiting entries:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``fill_held_reason``
     - a fill that is held back names a TLB whose copies are all in use, or
       the operation on the channel is in its first two cycles
   * - ``fill_held_in_time``
     - a fill is held back for at most ``H`` cycles in a row, where ``H`` =
       ``W`` + 1 with invalidations off and ``W`` + 3 with them on
   * - ``fill_credit_in_time``
     - over the two-place fill link (the ``link`` tasks), the link lacks a
       credit for at most ``H`` + 1 cycles in a row

Unlike the phase counts of the response bound, these counts do not restart
when an operation arrives. A held cycle is charged to the copies when a TLB
that the fill names has none free, and to the operation otherwise. The
copies of a TLB are all in use for at most ``W`` + 1 cycles in a row
(``phase_run``), because every holder is replayed within ``W`` - 1 cycles
and leaves stage 2 two cycles later. Copies that were free become all in
use only in a cycle that takes a fill, so once the named copies are free
they stay free while the fill is held, and only the first two cycles of one
operation can follow. The next operation cannot start before this one has
been acknowledged. The helper assertions state these steps
(``helper_held_split``, ``helper_held_copy``, ``helper_held_start``,
``helper_held_op_ready``, ``helper_held_op``, ``helper_run_holder``,
``helper_wait_run`` and ``helper_credit_run``).

The slice sees only the credit of its fill link. A cycle without a credit
comes only while both places of the link are full, and that ends in the
cycle after the front end takes the head, so the stall allowance of the
slice is ``S`` = ``H`` + 1. With the four waiting entries of the proofs this
gives ``S`` = 6 with invalidations off, the figure that
``slice-bound_stall``, ``slice-bound_walk2``, ``slice-bound_walk15`` and
``slice-link_stall`` assume, and ``S`` = 8 with invalidations on. These are
upper bounds. No cover task shows a fill held for ``H`` cycles, and with four
waiting entries and four copies per TLB a fill is seldom held for its copies
at all (see the cover task above). The figures at sixteen waiting entries and
with several slices are proved on a harness of their own, described under
"Held fills with several slices" below.

With these properties added, ``core_front-bound``, ``core_front-matched``,
``core_front-bound_inv``, ``core_front-matched_inv``, ``core_front-link`` and
``core_front-link_inv`` took 121 s to 164 s of CPU time (141 s to 288 s of
wall time) beside one other proof at a load average of 16 to 43. The fill
intake now waits on the fill at the head of its round robin (see "Held fills
with several slices"), which at one slice takes the same fills in the same
cycles. After that change, all ten ``core_front`` tasks of ``make formal`` on
this harness were run again and pass, in 136 s to 280 s of wall time each
with one other proof beside them, at a load average of 7 to 18 on eight
cores.

Each new task and the held-fill properties were seen to fail on a fault put
into a scratch copy of the RTL:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Fault
     - Task
     - Result
   * - the link register takes a new miss only in a cycle after it was
       empty
     - ``core_front-matched_walk2``
     - the induction fails at ``helper_entry_send``
   * - a waiter in ``WAIT_PARK`` also keeps its copy in use
     - ``core_front-matched_walk15``, ``core_front-link_walk15``
     - the induction fails at ``phase_run``, and in the link form at
       ``fill_held_in_time`` too, among others
   * - a fill waits for a free copy in the DTLB even when it names only
       ITLB misses
     - ``core_front-link_walk2``
     - the induction fails at ``fill_held_reason``
   * - the L1 holds fills back through the sweep of an operation as well
     - ``core_front-bound_inv``
     - the induction fails at ``fill_held_reason``

The simulation forms are ``alp_core_front_fill_held_reason`` and
``alp_core_front_fill_held_in_time`` in ``formal/alp_core_front_props.sv``,
and ``alp_core_front_fill_credit_in_time`` in
``formal/alp_core_front_link_props.sv``, which is bound into the crossbar.
They are checked at every slice count, with the figures of "Held fills with
several slices" below (``H`` = ``W`` + ``N`` + 2 x ceil(``N`` / 3) and ``H`` +
1) unless ``ALP_CORE_HOLD_BOUND`` or ``ALP_CORE_CREDIT_STALL`` sets them.
With several slices, ``alp_core_front_fill_held_reason`` also lets a fill
wait while another fill on the links waits for its copies.
``formal/sim/tests.list`` runs them in the L1 unit tests at one slice with
four waiting entries (``formal_sva_l1_hold_small``,
``formal_sva_l1_hold_wide``), at one, two and four slices with sixteen
(``formal_sva_l1_hold_slices1``, ``formal_sva_l1_hold_slices2``,
``formal_sva_l1_seed1``) and at four slices with four
(``formal_sva_l1_hold_slices4_small``), in ``formal_sva_top_random`` at one
slice and ``formal_sva_top_random_s4`` at four, and in the system fence test
at one and four slices (``formal_sva_front_hold_fence``,
``formal_sva_front_hold_fence_c2s4``). The other front-end tests of that list
check them too.

With ``ALP_CORE_HOLD_BOUND`` set to 1, ``formal_sva_l1_hold_slices2`` and
``formal_sva_l1_seed1`` fail, so fills are held in those tests at two and
four slices. ``formal_sva_front_hold_fence_c2s4`` still passes with
``ALP_CORE_CREDIT_STALL`` set to 1, because no link in it lacks a credit for
two cycles in a row, so the credit form is exercised only at one slice. The
former intake was not run in simulation.

Before they covered several slices, the one-slice forms were seen to fail on
the faults above. With the sweep fault, ``formal_sva_front_hold_fence`` and
``formal_sva_l1_hold_small`` failed on ``alp_core_front_fill_held_reason``.
With the fault that keeps parked copies in use,
``formal_sva_l1_hold_slices1``, ``formal_sva_front_hold_fence`` and
``formal_sva_top_random`` failed on ``alp_core_front_fill_held_in_time``, and
the last two on ``alp_core_front_fill_credit_in_time`` as well. The DTLB copy
fault is not reached in simulation, because no test keeps every DTLB copy in
use while a fill names only ITLB misses. With the faults removed,
``formal_sva_l1_hold_small`` failed with ``ALP_CORE_HOLD_BOUND`` set to 1 and
``formal_sva_front_hold_fence`` with ``ALP_CORE_CREDIT_STALL`` set to 1.
``formal_sva_top_random`` met no fill held for more than two cycles and no
link without a credit.

Held fills with several slices
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With several slices the front end serves its fill links round robin. The fill
at the head of the round robin is taken as soon as every TLB that it names has
a free copy and no operation is in its first two cycles, and no other fill is
taken while it waits. If the front end took any other fill whose copies were
free instead, fills of other slices could take every copy that the waiting
fill needs as soon as it is released, and its wait would have no bound.

The bound follows from three facts:

* A fill copy stays in use for at most ``W`` + 1 cycles after the fill that
  took it (``copy_in_time``), because every waiter that holds it is replayed
  within ``W`` - 1 cycles of its first cycle in use and leaves stage 2 in the
  next one.
* While a fill waits at the head of its link, at most ``N`` - 1 fills of other
  slices are taken before it (``helper_taken_turn``), and each of them takes at
  most one copy of each TLB. With ``N`` slices, at most ``N`` - 1 copies of a
  TLB in use are younger than the wait (``helper_young``), and a TLB has four
  copies, so the argument needs ``N`` to be at most 4.
* After ``W`` + 1 cycles every TLB therefore has a free copy whenever a fill
  needs one, and each further cycle takes a fill or falls in the first two
  cycles of an operation. An operation stays on the channel until the L1 has
  acknowledged it, so a new one starts at least five cycles after the last
  (``helper_op_gap``), and at most two of every five cycles are held.

With ``W`` waiting entries and ``N`` slices, a fill is held for at most
``H`` = ``W`` + ``N`` cycles in a row with invalidations off, and
``H`` = ``W`` + ``N`` + 2 x ceil(``N`` / 3) with them on. A fill link lacks a
credit for at most ``S`` = ``H`` + 1 cycles in a row. At one slice these are
the figures of "Held fills". At the default configuration of sixteen waiting
entries and four slices ``S`` is 21 with invalidations off and 25 with them on,
so the slice tasks with stalled fill links must assume 21 (or 25), where they
now assume 6.

The harness is ``formal/alp_core_front_hold_fv.sv``. It drives the front end
with free lookups on its three ports and plays ``N`` slices. A slice takes any
miss from its request link in any cycle and then owes it one fill. Its fill
link has two places and a credit while one of them is free, and a fill names
owed misses of one page of that slice, with free contents otherwise. No
bound is assumed of the slice side, so the result holds however the slices
behave. With invalidations on, operations follow the channel rules of "Bound
with invalidations on" and a fill carries any epoch, so the receipt check may
refuse it. The TLBs have two entries. A larger TLB sweeps longer, which only
keeps operations further apart.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``fill_held_in_time``
     - the head of every fill link is held for at most ``H`` cycles in a row
   * - ``fill_credit_in_time``
     - every fill link lacks a credit for at most ``S`` cycles in a row
   * - ``copy_in_time``
     - a fill copy is in use for at most ``W`` + 1 cycles in a row

.. list-table::
   :header-rows: 1
   :widths: 14 10 12 12 12 12 28

   * - Waiting entries
     - Slices
     - ``H`` off
     - ``S`` off
     - ``H`` on
     - ``S`` on
     - Tasks
   * - 4
     - 1
     - 5
     - 6
     - 7
     - 8
     - ``core_front-hold_s1``, ``core_front-hold_inv_s1``, and
       ``core_front-link`` and ``core_front-link_inv`` on the response
       harness
   * - 4
     - 2
     - 6
     - 7
     -
     -
     - ``core_front-hold_s2``
   * - 4
     - 4
     - 8
     - 9
     - 12
     - 13
     - ``core_front-hold_s4``, ``core_front-hold_inv_s4``
   * - 16
     - 1
     - 17
     - 18
     -
     -
     - ``core_front-hold_s1_w16``
   * - 16
     - 4
     - 20
     - 21
     - 24
     - 25
     - ``core_front-hold_s4_w16``, ``core_front-hold_inv_s4_w16``

Every task is a k-induction of depth 2 (smtbmc with Bitwuzla), so the figures
hold in every reachable state. An empty cell was not run. The run times
below were measured with up to one other proof or simulation beside each, at
a load average of 13 to 28 on eight cores.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Task
     - CPU time
     - Wall time
   * - ``core_front-hold_s1``
     - 60 s
     - 79 s
   * - ``core_front-hold_s2``
     - 66 s
     - 78 s
   * - ``core_front-hold_s4``
     - 66 s
     - 85 s
   * - ``core_front-hold_s1_w16``
     - 363 s
     - 393 s
   * - ``core_front-hold_s4_w16``
     - 471 s
     - 528 s
   * - ``core_front-hold_inv_s1``
     - 69 s
     - 82 s
   * - ``core_front-hold_inv_s4``
     - 90 s
     - 93 s
   * - ``core_front-hold_inv_s4_w16``
     - 453 s
     - 499 s

The helper assertions state the steps above. ``helper_copy_age`` and
``helper_pipe_age`` tie the wait of every holder of a copy to the age of the
copy, ``helper_held_late`` counts a held cycle against the copies, a fill
taken ahead or an operation, and ``helper_late_left`` limits the cycles that
operations can still hold once the copies are free. ``helper_entry_place``
keeps every sent miss entry in exactly one place (its request link, owed by
its slice, or in one place of its fill link), as the front-end assertions
require. The invariants of ``resp-safety`` are proved again.

Each task was seen to fail on a fault put into a scratch copy of the RTL:

.. list-table::
   :header-rows: 1
   :widths: 50 22 28

   * - Fault
     - Task
     - Result
   * - the former intake, which takes the next fill of the round robin
       whose copies are free and passes a held one
     - ``core_front-hold_s2``, ``core_front-hold_s4``,
       ``core_front-hold_inv_s4_w16``
     - the induction fails at ``helper_taken_turn``
   * - a waiter in ``WAIT_PARK`` also keeps its copy in use
     - ``core_front-hold_s1``, ``core_front-hold_s1_w16``,
       ``core_front-hold_s4_w16``
     - the induction fails at ``copy_in_time``
   * - the L1 holds fills back through the sweep of an operation as well
     - ``core_front-hold_inv_s1``, ``core_front-hold_inv_s4``
     - the induction fails at ``helper_late_left`` and ``helper_late_ops``

Note that these are failures of the induction, not traces from reset. The
cover task ``core_front-hold_reach`` (Yices, eight waiting entries, two
slices, depth 16) looks for a fill that waits behind another slice's fill
that is held for its copies. It found no trace up to step 10, and step 11 was
not decided within its limit of 600 s, so no run shows that wait. It is not
part of ``make formal``. In simulation, fills are held at two and four slices
(see above), but the tests do not tell which reason held them.

Bound with invalidations on
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With invalidations on, an operation can refuse the fill of a miss at the
receipt check, which sends its waiters back to park and their miss out again,
and it can mark a fill copy stale, so that the replay misses again. Because an
operation may do this in every round, ``core_front-bound_inv`` and
``core_front-matched_inv`` count from the later of the acceptance and the
last cycle in which an operation was on the channel. Every operation resets
the count, whether it overlaps the lookup or not. The property is
``rsp_after_inv`` in ``formal/alp_core_front_inv_props.sv``: the watched
lookup is answered within ``QuietBound`` cycles of that cycle.

The harness is the one of the bound above with the parameter
``Invalidations`` set. Operations arrive on the channel under its rules:
one at a time, held until the L1 has acknowledged it, numbered one past the
epoch counter, which steps in the cycle the operation leaves. Their kind,
address, ASID, VMID and host-physical range are free, so an operation may
cover any CAM entry, fill or fill copy. Every ghost count of the phases
(link, owed fill, miss entry, held fill, park and candidate) starts again
while an operation is on the channel, so the slice's ``P`` and ``F`` are
also counted from the later of the pop and that cycle, in the way that
``slice-link_inv`` and ``slice-bound_inv`` count them. The slice side adds
one rule:

* A fill loaded while no operation is on the channel that names a miss
  entry allocated since the last operation left the channel carries the
  epoch counter. Any other fill carries any epoch, so the receipt check may
  refuse it.

``slice_epoch-fill`` proves this rule on the slice (see "Fill epoch on the
slice" below).

The proof rests on two facts. Every miss entry that was allocated before the
channel went quiet is filled within ``E`` cycles of that cycle, whether its
fill is refused or not, and a refused fill names only such entries. A copy
is marked stale only while an operation is applied, and a waiter that holds
a stale copy is replayed within ``W`` - 1 cycles. From ``E`` + 2 cycles after
the last operation on, every fill is therefore accepted and no waiter holds
a stale copy, and every lookup then in flight is answered within the
``ResponseBound`` of the proof without invalidations. Hence

``QuietBound`` = ``E`` + 2 + ``ResponseBound``

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 12 38

   * - Task
     - ``P``
     - ``F``
     - ``E``
     - ``QuietBound``
   * - ``core_front-bound_inv``
     - 1
     - 8
     - 73
     - 977 cycles
   * - ``core_front-matched_inv``
     - 16
     - 84
     - 694
     - 9,050 cycles

``core_front-matched_inv`` takes ``F`` = 84, the fill bound of
``slice-bound_inv`` counted from the later of the pop and the completion of
the last operation (derived, see "Bounds under invalidations").

Both are k-inductions of depth 2 (smtbmc with Bitwuzla).
``core_front-bound_inv`` took 84 s of CPU time and 113 s of wall time, and
``core_front-matched_inv`` 101 s of CPU time and 145 s of wall time, each
with one other proof beside it on a shared machine at a load average of 15
to 30. The bound of the
proof above (``rsp_in_time``) is removed from these tasks, because it does
not hold while operations keep arriving. The other invariants are proved
again, with these changes and additions:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``helper_inv_timing``
     - the L1's record of the operation on the channel (first cycle, second
       cycle, sweep group, acknowledgment) follows the cycles since the
       operation started, and no operation leaves before it is acknowledged
   * - ``helper_inv_history``
     - the valid history entries are contiguous from the newest, one epoch
       apart, and the newest is numbered by the epoch counter once its
       operation has left the channel, so a fill that carries the counter
       passes the receipt check while the channel is quiet
   * - ``helper_old_entry``
     - a busy miss entry allocated before the channel went quiet has counted
       exactly the quiet cycles
   * - ``helper_fresh_fill``
     - while the channel is quiet, a fill in the buffer that names an entry
       allocated since it went quiet carries the epoch counter
   * - ``helper_fill_late``
     - a waiter of a refused fill (``WAIT_FILL`` without the registered
       acceptance) occurs only up to ``E`` + 1 quiet cycles
   * - ``helper_stale_copy``, ``helper_stale_pipe``
     - a waiter that holds a stale copy has waited in ``WAIT_COPY`` or
       ``WAIT_FILL`` since before the channel went quiet, or replays within
       ``W`` cycles of that
   * - ``helper_unready_holder``, ``helper_unready_start``
     - while the fill copies of a TLB have been all in use, a waiter of that
       TLB holds one in ``WAIT_COPY`` or ``WAIT_PIPE``, except in the cycle
       after the waiters of a refused fill released them, and copies that
       were free in the cycle before become all in use only when that cycle
       took a fill
   * - ``helper_quiet_age``, ``helper_quiet_left``
     - the watched count never exceeds the quiet cycles, and the count plus
       the time left is below ``QuietBound``. Up to ``E`` + 2 quiet cycles
       the time left is the rest of that time plus ``ResponseBound`` - 1, and
       after it the sum over the phases of the proof above.

``helper_epoch_idle`` is left out, a waiter in ``WAIT_FILL`` no longer needs
an accepted fill, and the fill in the buffer may carry any epoch.

The cover task ``core_front-reach_inv`` (Yices, 12 steps, ``P`` = 4) reaches a
watched lookup answered after an operation (step 6) and a refused fill
(step 8), besides the cases of ``core_front-reach``. A replay that reads a
stale copy needs three waiters of one port on one fill and an operation
applied while the last of them waits. A cover of it found no trace up to
step 14, and step 15 was not decided within 20 minutes, so it is not part
of the task. That case is exercised only in simulation, where
``formal_sva_front_inv_fence`` meets one stale replay and 14 refused fills
over its eight cores (seed 1).

Each task was seen to fail on a fault put into a scratch copy of the RTL:

.. list-table::
   :header-rows: 1
   :widths: 50 18 32

   * - Fault
     - Task
     - Result
   * - the L1 receipt check also refuses a fill as new as an overlapping
       operation in its history, so a fill that carries the epoch counter is
       refused again after the last operation
     - ``core_front-bound_inv``
     - the induction fails at ``helper_fill_late``
   * - a waiter of a refused fill goes to ``WAIT_MISS`` on its freed miss
       entry instead of back to ``WAIT_PARK``
     - ``core_front-matched_inv``
     - the induction fails at ``helper_wait_miss``
   * - a fill waits for a free copy in the DTLB even when it names only
       ITLB misses
     - ``core_front-link``
     - the induction fails at ``helper_blocked``
   * - the receipt check fault of the first row
     - ``core_front-link_inv``
     - the induction fails at ``helper_fill_late``

With the first fault the simulation form also fails, in
``formal_sva_front_inv_r2``, where lookups after a local fence are never
answered. ``formal_sva_front_inv_fence`` stops on the testbench's own
watchdog first, because its fences keep restarting the count.

Fill epoch on the slice
~~~~~~~~~~~~~~~~~~~~~~~

``slice_epoch-fill`` proves on the slice, without depth limit, the fill
epoch rule that the front-end bound with invalidations on assumes. The slice
does not see when an L1 allocates a miss entry, so the property names a miss
by its pop (``fill_epoch`` in ``formal/alp_l2_slice_epoch_props.sv``):

* A fill that the slice pushes onto a fill link while no operation is on
  the channel, and that names a miss popped after the channel had been idle
  for a whole cycle, carries the epoch counter.

A miss reaches the slice through the receive buffer of its link, so the
slice pops it at least one cycle after the L1 allocated its miss entry. A
miss entry allocated since the last operation left the channel is therefore
popped after a whole idle cycle. The front-end harness loads a fill in the
cycle in which the slice pushes it onto the link, so this form gives the
front end's rule. That the crossbar's fill link passes fills in order and
unchanged is read from the RTL and not part of either proof.

The slice stamps a hit with its applied epoch, which is the counter while
the channel is idle. It stamps a walk result with the applied epoch at its
check and refreshes the stamp at every acknowledgment of an operation that
does not cover the result. A result that is checked in the cycle of an
acknowledgment keeps the epoch from before that operation until the next
acknowledgment. Such a result is installed and closed to new misses in the
fourth cycle after the acknowledgment, and a miss popped after a whole idle
cycle reaches S3, where misses are compared with the entries, no earlier
than that. Only misses popped earlier wait on such a result, and the front
end lets their fills carry any epoch.

The slice harness holds an operation on the channel for at least one cycle
after the slice's acknowledgment. ``shootdown-channel`` also allows the
channel to go idle in the cycle right after the last acknowledgment. A miss
popped in that first idle cycle could then join a result checked in the
acknowledgment cycle, which is why the rule leaves out misses popped in the
first idle cycle. The controller and the invalidation network register the
acknowledgments and the broadcast, so the targets see an operation for two
cycles after the last acknowledgment (read from the RTL).

The proof runs the harness of ``slice-bound_inv`` with the same
environment, so the fill links are always ready and the walk side answers
within four cycles. ``slice_epoch-fill_stall`` proves the same with fill
links that hold an offered fill for up to 6 cycles, as in
``slice-bound_stall``, so that a fill may wait in its queue. Both add one
assumption, that a walk result at the
slice's port trails the epoch counter by at most 126 epochs or carries the
operation in progress, because the 8-bit epochs compare modulo 256. The way
array proofs of the slice make the same assumption, and no proof discharges
it. The helper invariants of ``slice-bound_inv`` are proved again, and the
file ``formal/alp_l2_slice_epoch_fv_bind.sv`` adds these:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``helper_epoch_check``
     - a result under check is ahead of the counter only when it carries
       the operation in progress
   * - ``helper_epoch_held``
     - a checked result that is not stale carries the counter while the
       channel is idle, the counter or the operation in progress before the
       slice acknowledges it, and the operation after. A result checked in
       the cycle of an acknowledgment carries the counter from before that
       operation until the next acknowledgment, waits for its install only
       in the cycle after the acknowledgment, and has its install in S2 or
       S3 no later than the first or second idle cycle
   * - ``helper_epoch_late``
     - a result checked in the cycle of an acknowledgment has left the
       check
   * - ``helper_epoch_stage``
     - the watched miss, popped after a whole idle cycle, is in S2, S3 or
       S4 no earlier than the second, third or fourth idle cycle
   * - ``helper_epoch_joined``
     - such a watched miss waits only on a result that was not checked in
       the cycle of an acknowledgment, and that is not stale unless it has
       yet to be installed
   * - ``helper_epoch_queue``
     - the fills queued for such a watched miss carry the counter

Both are k-inductions of depth 4 (smtbmc with Bitwuzla). Run together at a
load average near 30, ``slice_epoch-fill`` took 110 s of CPU time and 258 s
of wall time, and ``slice_epoch-fill_stall`` 108 s and 257 s.

The cover task ``slice_epoch-fill_reach`` (Yices, 24 steps, 42 s, not part
of ``make formal``) reaches a walk fill about to be sent to the watched
miss, popped after a whole idle cycle, after an operation has moved the
counter, at step 12.

The proof was seen to fail on a scratch copy of the RTL whose walk fill
keeps the walk's own epoch at its check instead of stamping the applied
epoch. The induction of both tasks fails at ``helper_epoch_held``, and a
BMC run of the
same harness without the helper invariants and time bounds finds
``fill_epoch`` failing 13 cycles after reset: a walk is requested while an
operation is on the channel, its result is checked after the operation has
left, a miss popped after a whole idle cycle joins the entry, and the fill
carries epoch 0 while the counter is 1. In simulation the same copy
fails ``alp_l2_slice_fill_epoch`` in ``formal_sva_slice_epoch_random`` and
``formal_sva_slice_epoch_random_2cores``, while the testbench's own checks
pass.

The simulation form ``alp_l2_slice_fill_epoch`` follows every miss of every
core (``formal/sim/slice_epoch_sva.f``). ``formal/sim/tests.list`` runs it in
the slice random and invalidation race tests, at one and two cores. The
slice testbench takes an operation off the channel in the cycle after the
slice's acknowledgment, the quickest timing that ``shootdown-channel``
allows, so these tests also check the rule where the harness does not
reach.

Memory port responses
~~~~~~~~~~~~~~~~~~~~~

The memory port answers every request it takes exactly once, to the
requester that sent it and with the request's source. ``mem_port-responses``
proves that a response on either requester port names a source of that
requester with an accepted request still unanswered, and that a requester
never gets more responses than it has requests outstanding. The proof is a
k-induction of depth 4 (smtbmc with Bitwuzla), so it holds in every
reachable state. It runs at the proof configuration of ``mem_port-ids``
(four sources per requester, four AXI IDs, a check queue of four and two
atomic slots) with the harness rules of the test plan: stalls on every
ready, check answers in order, R and B in any order, B only after the W of
its AW, and error responses. The stale tag attribute proof
``tag_engine-stale`` rests on its tag requester half.

The induction needs these invariants of the harness
(``formal/alp_mem_port_fv.sv``), proved with the property:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``helper_requests_held``
     - a request that is outstanding for a requester and source is held in
       exactly one place (a check queue slot between head and tail, a busy
       AXI ID, the held response or the response register of that
       requester), and a source with nothing outstanding is held nowhere.
       The outstanding counts and the harness's record of busy sources
       agree with the property module
   * - ``helper_ids``
     - an address waiting in the AR or AW register names a busy ID of its
       kind, the two never share an ID, and a W waiting to go belongs to the
       busy atomic of the last AW. The subordinate owes R for exactly the
       busy IDs whose address has gone out and whose R has not come, and B
       for the same atomics whose B has not come, and no B is allowed for
       the atomic whose W is still waiting. A busy read has seen neither R nor B, a busy
       atomic not both, each busy atomic owns one atomic slot and a busy
       slot has exactly one owner. A held response sits behind a valid
       response register
   * - ``helper_ports``
     - the check queue pointers stay in order (head, checked, sent, tail)
       within its depth, the checks owed by the check port are the sent
       and unanswered ones, the W count leads or trails the AW count only
       by the write in flight, and a stalled request's source is free

Note that the proof tools read the RTL with ``SYNTHESIS`` defined, so the
port's own assertions on its queue and ID table are not available to the
induction, and the helpers restate what they need.

The proof was checked against two faults, each put into a scratch copy of
the RTL:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault
     - Result
   * - a B completes an atomic without waiting for its R, so the atomic
       is answered twice
     - the induction fails at ``helper_ids``. Without the helpers, BMC
       (ABC ``bmc3``) finds ``walk_rsp_expected`` and ``walk_rsp_counted``
       failing at step 9. ``formal_sva_mem_port`` fails on
       ``alp_mem_port_rsp_expected`` and ``alp_mem_port_rsp_counted``
   * - a denied request is answered on both requester ports
     - the induction fails at ``helper_requests_held``. Without the
       helpers, BMC finds ``tag_rsp_expected`` and ``tag_rsp_counted``
       failing at step 6

The concurrent forms run in ``formal_sva_mem_port`` (``make test``), where
the file list ``formal/sim/mem_port_sva.f`` binds the property module into
the memory port testbench at its full size.

Walk request refusal
~~~~~~~~~~~~~~~~~~~~

The walk bounds with stalled ports assume that the memory port refuses an
offered walk request for at most ``M`` = 6 cycles in a row (see "Walk
bounds with stalled ports"). The port refuses a walk request while its check
queue is full, and for one cycle when the tag-attribute engine asks too and
has the preference, since the two requesters alternate under contention.
``walk_req_taken`` counts the refused cycles in a row as the walk harness
counts them and states that a request refused in ``M`` cycles is taken in
the next. The property module checks it only when ``CheckWalkRefusal`` is
set, with ``M`` given by ``WalkRefusal``.

.. list-table::
   :header-rows: 1
   :widths: 22 30 30 8 10

   * - Task
     - Port
     - Environment
     - ``M``
     - Time
   * - ``mem_port-refusal``
     - the reduced port of ``mem_port-bound``: two sources per requester,
       two AXI IDs, a check queue of two and one atomic slot
     - that of ``mem_port-bound``: every ready low for at most one cycle in
       a row, checks answered in order one or two cycles after they are
       sent, R within two cycles of its address, and B by the later of two
       cycles after its AW and one cycle after its W
     - 6
     - 9 to 16 s
   * - ``mem_port-refusal_room``
     - two sources per requester, four AXI IDs, a check queue of four and
       two atomic slots
     - that of ``mem_port-ids`` (readies low for up to two cycles, checks
       answered within four cycles, R and B within five)
     - 1
     - 15 to 19 s
   * - ``mem_port-refusal_full``
     - the shipped sizes of 32 AXI IDs, a check queue of eight and four
       atomic slots, with two sources per requester
     - that of ``mem_port-ids``
     - 1
     - 194 to 233 s
   * - ``mem_port-refusal_ids``
     - the port of ``mem_port-ids``: four sources per requester, four AXI
       IDs, a check queue of four and two atomic slots
     - that of ``mem_port-ids``
     - 9
     - 402 to 614 s

All four are k-inductions (smtbmc with Bitwuzla), of depth 10, 4, 4 and
14, timed one or two at a time at load averages of 15 to 40 on eight
cores. ``mem_port-refusal_full`` and ``mem_port-refusal_ids`` have a limit
of 1,500 s, the others 300 s.

The figures of ``mem_port-refusal`` and ``mem_port-refusal_ids`` are tight,
because one cycle less fails from reset at step 9 and at step 14. In the
first trace a tag read and a walk read fill the queue, the check port
stalls once and takes two cycles for each answer, and a waiting tag request
takes the first place that frees. In
``mem_port-refusal_room`` the queue has a place for every source of both
requesters, so it never fills while the walk scheduler has a source free,
and only the alternation refuses a walk request. ``mem_port-refusal_full``
shows the same of the port as the top level builds it, with the two walk
contexts and two tag contexts of the walk proofs, so at that size the walk
bounds' ``M`` = 6 holds with room to spare. That argument does not depend on
the check and memory latencies, but the tasks were run only with the rules
of ``mem_port-ids``.

The induction uses the helpers of ``mem_port-responses`` and two more, which
the refusal tasks prove with the property:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``helper_kinds``
     - a queued request of the tag requester is a tag read and one of the
       walk requester is a PTE read or an atomic, and no busy ID of the tag
       requester holds an atomic
   * - ``helper_b_allowed``
     - a B that the subordinate owes for an atomic whose W has gone is
       allowed, so its latency rule applies. It is left out of
       ``mem_port-refusal_room`` and ``mem_port-refusal_full``, where with
       two or more atomic slots it is not inductive at depth 4

Without ``helper_kinds`` the induction starts from a queue of tag atomics
that wait for the one atomic slot, and without ``helper_b_allowed`` from an
atomic whose B is never due.

``mem_port-refusal`` was checked against a fault in a scratch copy of the
RTL that gives the tag requester the preference after every accepted request.
The base case fails at step 9, ``mem_port-refusal_room`` and
``mem_port-refusal_full`` run as BMC fail at step 4, and
``mem_port-refusal_ids`` at step 12. ``formal_sva_mem_port_refusal`` fails on
``alp_mem_port_walk_req_taken`` with refusals of up to 10 cycles.

With more sources than queue places the figure grows with the check and
memory latencies, as ``mem_port-refusal_ids`` shows. In the walk unit test
at sixteen contexts (``walk_random``, seed 1), whose memory answers after up
to 40 cycles, one refusal of 37 cycles was seen. The walk bounds are proved
at two contexts only.

The concurrent form ``alp_mem_port_walk_req_taken`` runs in
``formal_sva_mem_port_refusal`` and ``formal_sva_mem_port_refusal_seed2``.
Their testbench (``formal/sim/tb_mem_port_refusal.sv``) drives the reduced
port with the rules of ``mem_port-bound``, at random within them, for 40,000
cycles. Each run answered about 7,660 requests of each requester and saw
about 5,100 refused walk requests, the longest refused for 6 cycles. In the
walk unit test at two contexts (``walk_random``, seed 1) the memory port
refused no walk request, so the check is not run there.

Walk bound
----------

A walk must finish within a bound that depends on its regime, once the
memory port answers every access within ``N`` cycles. The bound counts from
the cycle a walk context takes the walk to the cycle it pushes the result.
It is built from three pieces, each proved without a depth limit by
``walk_bound-progress`` and ``walk_bound-latency``:

* a walk of a regime makes at most ``A`` memory accesses, counting the
  G-stage lookups of every first-stage PTE address and of the final guest
  page, the AtomicCompare A/D updates and the re-read after a refused
  compare,
* the next access is taken by the memory port, or the result is pushed, at
  most ``C`` cycles after the answer to the last access (or after the
  allocation), whatever the other context does meanwhile,
* the result is pushed at most ``D`` = ``C`` - 2 cycles after the last
  answer.

Each access then costs at most ``N`` + ``C`` cycles, so a walk ends within
``A`` x (``N`` + ``C``) + ``D`` cycles. This whole-walk bound is asserted
and proved in the same run, not only derived.

.. list-table::
   :header-rows: 1
   :widths: 24 14 10 10 20 22

   * - Regime
     - ``A``
     - ``C``
     - ``D``
     - Bound at ``N`` = 2
     - Bound at ``N`` = 15
   * - Bare
     - 0
     - 7
     - 5
     - 5
     - 5
   * - Sv39, or Sv39x4 alone
     - 6
     - 7
     - 5
     - 59
     - 137
   * - Sv48, or Sv48x4 alone
     - 7
     - 7
     - 5
     - 68
     - 159
   * - Sv39 over Sv39x4
     - 34
     - 12
     - 10
     - 486
     - 928
   * - Sv48 over Sv48x4
     - 47
     - 12
     - 10
     - 668
     - 1,279

The access count of a two-stage walk follows from the table depths. With
``V`` first-stage levels and a G-stage translation of ``g`` accesses (one
read a G-stage level and one A/D update, so 4 for Sv39x4 and 5 for
Sv48x4), a walk without a refused compare makes ``V`` x (``g`` + 1)
accesses down to its leaf, then ``g`` + 1 for the first-stage A/D update
(one AtomicCompare that sets A and D together) and ``g`` for the final
guest page. Nothing follows the final G-stage leaf, because the first-stage
D bit is set before the final translation. A refused compare is followed
by a re-read of the PTE and the rest of the walk from that level, which
adds at most 2 x ``g`` + 2 accesses, whatever level it happens at. A
single-stage or G-stage-only walk makes one read a level and one update,
and a refused compare adds two accesses. The proof also covers the mixed
regimes (Sv39 over Sv48x4 gives ``A`` = 41, Sv48 over Sv39x4 gives 39).

``C`` is five cycles for every step between an answer and the next access
(at most two steps in a two-stage walk, one otherwise), plus two cycles
in the memory queue. A two-stage walk takes two steps where a first-stage
decode or update leads to a G-stage lookup, and where a failed G-stage
translation of the first-stage D update goes on to the lookup of the final
guest page. A step takes four cycles in the step pipeline, and a
context that is ready to step waits at most one cycle, while the other
context takes the grant. This grant bound is proved as its own property,
and it replaces for this setting the bounded grant proof of
``walk_sched-safety``.

How the induction works
~~~~~~~~~~~~~~~~~~~~~~~

The property module ``formal/alp_walk_bound_props.sv`` is bound into the
walk scheduler. For each context it counts the accesses, answers and
refused compares of the walk and the cycles of the current segment and of
the whole walk. From the context state it computes the most accesses still
to come (with and without a refused compare) and the most steps before the
next access. The proof shows that every access lowers the first figure by
at least one and every cycle lowers the remaining segment time by one.
These helper invariants are proved with it:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``helper_pipeline``
     - each step pipeline stage holds an exact copy of its context, in a
       phase that steps, no context is in two stages, the in-pipeline flags
       match the stages, the compare results of P2 and P3 match their
       copies, and the age matrix orders every pair one way
   * - ``helper_memory_queue``
     - a context in a wait phase has exactly one access, queued or owed,
       and no other context has one
   * - ``helper_result_holders``
     - every walk that was taken and has no result is held in exactly one
       place (intake register, context or result queue), and no other is.
       A walk in the intake register has waited no longer than any busy
       context has held its walk
   * - ``helper_contexts``
     - phases and purposes are legal encodings, single-stage walks never
       enter the G stage, G-stage-only walks stay in it, and no context is
       marked while invalidations are off
   * - ``helper_cache_levels``
     - the non-leaf walk caches hold, compare and answer no level-0 entry
   * - ``helper_access_budget``
     - accesses made plus accesses still to come fit in ``A``
   * - ``helper_segment_budget``
     - cycles of the segment plus cycles still to come fit in ``C``, a
       waiting context was passed over for the other context in the cycle
       before, and memory answers within ``N``
   * - ``helper_walk_budget``
     - cycles since allocation are at most ``N`` + ``C`` for every answered
       access plus the current segment or memory wait, and at most
       ``A`` x (``N`` + ``C``) + ``C``
   * - ``helper_calm``
     - a marked walk has not restarted since the last invalidation, and it
       restarts within ``C`` + ``N`` cycles of it. The walk count of any
       other busy context lags the count since the last invalidation by at
       most ``C`` + ``N``, and by nothing while invalidations are off
   * - ``helper_refusal``
     - a request is refused only while every busy context took its walk
       before the refusal began, and never in the cycle after reset. With
       two slices, a request that the round robin passed over is next, the
       intake is full, and every busy context took its walk before the pass
   * - ``helper_grant_split``
     - (``walk_bound-grant_inv`` only) the wait of a ready context is its
       lost grants plus its cycles without credits plus its operation
       cycles, the operation cycles are at most four for each of the
       others plus the current operation's run, which matches the drain
       registers, and the scheduler's lost-grant count matches
   * - ``helper_grant_stall``
     - (stall tasks only) the wait of a ready context is its lost grants
       plus its cycles without credits, it has lost at most one grant, no
       two contexts have both lost one, and the scheduler's lost-grant
       count matches. The result pops since its wait began, the results
       queued and the steps in flight add up to at most four plus its lost
       grants. Its cycles without credits are at most ``S`` + 1 for each
       of those pops plus the cycles the head result has been refused, and
       at most ``S`` + 1 for each lost grant plus ``S`` + 1. The refused
       cycles of the result and memory-request heads are within ``S`` and
       ``M`` and are counted only while the queue offers

One result per walk
~~~~~~~~~~~~~~~~~~~

``result_once`` in the same proof shows that the scheduler pushes a result
only for a walk that it took and has not yet answered, so no request gets
two results or a result meant for another. ``result_in_bound`` shows that
every request taken gets its result. A request waits in the intake register
only while both contexts are busy, and both took their walks before it, so
it waits no longer than the longest walk (Sv48 over Sv48x4). The result
therefore comes within twice that bound plus three cycles of acceptance
(1,343 cycles at ``N`` = 2 and 2,565 at ``N`` = 15). Together the two
properties give exactly one result per walk request. Every request key
(slice and miss entry) is followed, not one watched key. The proof relies
on the slice rule that a miss entry sends no second walk before its
result. The older ``result_for_walk`` of ``walk_sched-safety`` states the
same at most one result, to a depth of 20 cycles.

A request that the scheduler refuses (``walk_ready_o`` low) is held by the
slice. ``refusal_in_bound`` shows that it is taken within the longest walk
plus one cycle (671 cycles at ``N`` = 2 and 1,282 at ``N`` = 15). A
request is refused only while the intake register is full and every
context is busy, so it waits for the first context to free, and age
priority among the contexts does not enter the figure. One slice and two
contexts are the formal size of the chain in "Chain from a lookup to its
answer", so this is the bound that the chain needs.

The slice, miss-entry and front-end proofs take the walk time and the
refusal bound as given figures (2,279 and 3,813 cycles of walk time, 1,139
and 1,906 cycles of refusal, and the larger figures of the stalled and tag
settings). Those figures come from the walk bounds of the earlier order, in
which the first-stage D update followed the final G-stage translation. Each
is larger than the bound that the walk scheduler now meets in the same
setting, so those proofs still hold for it and were not run again for the
change of order.

With several slices the intake round robin can also pass a refused request
over for another slice. ``walk_bound-progress_slices`` runs the proof of
``walk_bound-progress`` with two slices and two contexts, and proves that a
refused request is taken within 2 x (``B`` + 1) cycles (1,342 at ``N`` =
2), where ``B`` + 1 = 671 is the bound above. Until the round robin
passes it over, the request waits as with one slice, for a context that was
busy before the refusal began. Once passed over it is next in the round
robin, and no context can take a walk before it is taken, because a context
takes the intake's walk only in a cycle in which the intake is open. Its
wait from the pass is therefore bounded by the hold of a context that was
busy at the pass. ``helper_refusal`` states both phases, with the refused
count at the pass. The task is a k-induction of depth 3 and took 67 s of
CPU time and 66 s of wall time beside three other proofs at a load average
of 5 to 7.

With ``W`` contexts and ``S`` slices the same argument gives at most ``S`` x
(``B`` + 1) cycles, where ``B`` is the longest context hold, because a
refused request can be passed over at most ``S`` - 1 times. That general
figure is reasoning only. ``B`` is proved for two contexts, with ready
ports and with ports that stall (see "Walk bounds with stalled ports"), and
not for more.

Walks under invalidations
~~~~~~~~~~~~~~~~~~~~~~~~~

An invalidation marks every busy walk that it may touch. A marked walk
restarts from the root when its step leaves P3 or its outstanding access
returns, and the data of that access is dropped. While the operation is
applied, from its first cycle to its acknowledgment, the scheduler grants
no step and takes no walk into a context. Each operation that marks a walk
costs it the whole walk, so a stream of such operations could delay it
without limit if nothing held them back. The shootdown controller holds them
once the walk starves, which gives a bound from acceptance (see "Walks held
off by operations"). A walk that the operations do not mark loses only step
grants, whose wait is bounded (see "Grant wait under operations").

The tasks ``walk_bound-progress_inv`` and ``walk_bound-latency_inv`` run
the same property module with the invalidation channel free under the
channel rules (one operation at a time, its payload stable, held at least
through the acknowledgment). Every count of the module starts again in each
cycle in which an operation is applied, and the walk count also at a
restart. So every bound above holds unchanged, counted from the later of
the walk's allocation, its last restart and the acknowledgment of the last
operation. The proofs choose this reading, and not a bound as a function
of the operations in the window. ``calm_in_bound`` then bounds the whole
walk from the later of its allocation and the last acknowledgment, which
covers the restart as well. A marked walk restarts within ``R`` = ``C`` +
``N`` cycles of the acknowledgment, so the result is pushed within the
walk bound plus ``R``.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 21 21

   * - Regime
     - ``R`` at ``N`` = 2
     - ``R`` at ``N`` = 15
     - From the last acknowledgment at ``N`` = 2
     - From the last acknowledgment at ``N`` = 15
   * - Bare
     - 9
     - 22
     - 14
     - 27
   * - Sv39, or Sv39x4 alone
     - 9
     - 22
     - 68
     - 159
   * - Sv48, or Sv48x4 alone
     - 9
     - 22
     - 77
     - 181
   * - Sv39 over Sv39x4
     - 14
     - 27
     - 500
     - 955
   * - Sv48 over Sv48x4
     - 14
     - 27
     - 682
     - 1,306

The refused request is bounded in the same way. It is taken within the
longest walk plus ``R`` plus one cycle of the last acknowledgment or of its
first refusal, whichever is later (685 cycles at ``N`` = 2 and 1,309 at
``N`` = 15). The bound from a request to its result (``result_in_bound``)
is left out of these two tasks, because an operation also holds a walk in
the intake register.

If the bound is wanted as a function of the operations instead, note that
an operation that does not mark a walk costs it only the cycles in which
the operation is applied, while one that marks it costs up to the whole
walk done so far plus ``R``. Neither form is proved in that shape.

Grant wait with stalled ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``walk_bound-stall_inv`` lets the result and memory-request ports stall for
up to two cycles at a time, with invalidations on. It proves that a context
that is ready to step waits at most one cycle for its grant, counted from
the later of the cycle it became ready and the last acknowledgment
(``grant_in_bound``),
together with ``result_once`` and ``accesses_in_bound``. The time budgets
of the other walk bounds are written for ports that are always ready, so
they are left out of this task (``ALP_WALK_PROOF_STALLS``). The induction has depth 12 and needs
one invariant more, that the result queue and the step pipeline together
never hold more than the result queue's four entries. The result queue may
then hold up to four results, and every held one is still counted as a
holder of its walk.

So with two contexts the stalls never hold a ready context back beyond the
one cycle in which the other context takes the grant. The memory queue
cannot, because a context that is ready to step has no access queued. For
the result queue the proof shows it, but the reason was not worked out by
hand. With the bound set to 0 the base case fails, so the task can fail.

Walk bounds with stalled ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``walk_bound-progress_stall`` (``N`` = 2) and ``walk_bound-latency_stall``
(``N`` = 15) prove every property of ``walk_bound-progress`` with both
ports stalling and invalidations off. The result port may refuse an offered
result for up to ``S`` cycles and the memory-request port an offered access
for up to ``M`` cycles, as often as it likes. Both figures are parameters of
the harness (``ReadyStall``, ``MemReadyStall``) and of the property module
(``ALP_WALK_RESULT_STALL``, ``ALP_WALK_MEM_STALL``), and the tasks run at
``S`` = ``M`` = 6. Both are k-inductions of depth 3 (smtbmc with
Bitwuzla).

The stalls reach the walk bound in two ways. A step is granted only while
the result queue has room for the outcome of every step in the pipeline, so
a stalled result port that fills the queue holds the grant back. A ready
context then waits at most ``G`` = 2 x ``S`` + 3 cycles. It loses at most
one grant to the other context, after which it is overdue. Each other cycle
of its wait lacks credits, which needs three or more results queued, so the
head leaves within ``S`` + 1 cycles. Every pop since the wait began was
paid for by a result of a step of the other context that was in flight when
the wait began or was granted since, so such cycles number at most
(``L`` + 1) x (``S`` + 1), where ``L`` is the lost grants.

The memory queue never lacks a credit with two contexts, because a context
has at most one access queued or owed and a context in the pipeline has
none. An access queued behind the other context's access is taken within
2 x ``M`` + 1 cycles instead of one.

Each step then costs 4 + ``G`` cycles, and the memory queue adds 2 x ``M``
cycles to a segment. With ``s`` steps between an answer and the next
access (one, or two in a two-stage walk):

* ``C`` = (4 + ``G``) x ``s`` + 1 + ``G`` + 2 x ``M``
* ``D`` = ``C`` - (4 + ``G``) + 3 - 2 x ``M``
* a walk ends within ``A`` x (``N`` + ``C``) + ``D`` cycles of its
  allocation, as with ready ports.

With ready ports ``G`` = 1 and ``M`` = 0, which gives the ``C`` and ``D``
of the table in "Walk bound". A result waits in the result queue behind at
most three others, so it leaves within 4 x (``S`` + 1) cycles of its push.
With ``B`` = ``A`` x (``N`` + ``C``) + ``C`` for Sv48 over Sv48x4, the
longest hold of a context, a request gets its result within 2 x (``B`` + 1)
+ 1 + 4 x (``S`` + 1) cycles of acceptance (``result_in_bound``), and a
refused request is taken within ``B`` + 1 cycles (``refusal_in_bound``).
The figures at ``S`` = ``M`` = 6 (``G`` = 15) are these:

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 25 25

   * - Regime
     - ``C``
     - ``D``
     - Bound at ``N`` = 2
     - Bound at ``N`` = 15
   * - Bare
     - 47
     - 19
     - 19
     - 19
   * - Sv39, or Sv39x4 alone
     - 47
     - 19
     - 313
     - 391
   * - Sv48, or Sv48x4 alone
     - 47
     - 19
     - 362
     - 453
   * - Sv39 over Sv39x4
     - 66
     - 38
     - 2,350
     - 2,792
   * - Sv48 over Sv48x4
     - 66
     - 38
     - 3,234
     - 3,845
   * - request to result
     -
     -
     - 6,555
     - 7,777
   * - refused request taken
     -
     -
     - 3,263
     - 3,874

The result port of the walk scheduler is the intake of the tag engine,
which ``tag_engine-time`` and ``tag_engine-time_mem15`` show takes an
offered result within 88 cycles at ``N`` = 2 and 114 cycles at ``N`` = 15
while the slice holds its fills for up to 30 cycles (see "Tag engine time
and pass-through"). ``walk_bound-progress_stall_tag``
and ``walk_bound-latency_stall_tag`` run the same proofs at those figures,
with ``M`` = 6. Then ``G`` is 179 and 231 cycles, ``C`` is 375 and 479 cycles
for one step (558 and 714 for two), and the bounds are these:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Regime
     - ``N`` = 2, ``S`` = 88
     - ``N`` = 15, ``S`` = 114
   * - Bare
     - 183
     - 235
   * - Sv39, or Sv39x4 alone
     - 2,445
     - 3,199
   * - Sv48, or Sv48x4 alone
     - 2,822
     - 3,693
   * - Sv39 over Sv39x4
     - 19,406
     - 25,256
   * - Sv48 over Sv48x4
     - 26,686
     - 34,733
   * - request to result
     - 54,115
     - 70,417
   * - refused request taken
     - 26,879
     - 34,978

The stall tasks widen the time counters of the property module to 18 bits,
because the request bound at these figures no longer fits in 16.

The induction adds ``helper_grant_stall`` to the invariants above, and
``helper_result_holders`` then covers every queued result: its wait so far
plus the refused cycles still possible ahead of it fits in the request
bound. The helper forms are written for two contexts, and the grant wait
figure depends on the context count.

``walk_bound-progress_stall_inv`` (``N`` = 2) and
``walk_bound-latency_stall_inv`` (``N`` = 15) run the same proofs at ``S`` =
``M`` = 6 with invalidations on, under the channel rules of "Walks under
invalidations". As in ``walk_bound-progress_inv``, every count starts again
in each cycle in which an operation is applied, so the grant wait, the
segment, the last segment and the walk bound of the table above hold
counted from the later of the walk's allocation, its last restart and the
last acknowledgment. ``calm_in_bound`` bounds the whole walk from the later
of its allocation and the last acknowledgment by the walk bound plus ``R`` =
``C`` + ``N``, and a refused request is taken within ``B`` + 1 + ``R``
cycles of the later of its first refusal and the last acknowledgment, with
``B`` and ``R`` of Sv48 over Sv48x4. The bound from a request to its result
is left out, because operations hold a walk in the intake register.

.. list-table::
   :header-rows: 1
   :widths: 32 10 19 10 19

   * - Regime
     - ``R`` at ``N`` = 2
     - From the last acknowledgment at ``N`` = 2
     - ``R`` at ``N`` = 15
     - From the last acknowledgment at ``N`` = 15
   * - Bare
     - 49
     - 68
     - 62
     - 81
   * - Sv39, or Sv39x4 alone
     - 49
     - 362
     - 62
     - 453
   * - Sv48, or Sv48x4 alone
     - 49
     - 411
     - 62
     - 515
   * - Sv39 over Sv39x4
     - 68
     - 2,418
     - 81
     - 2,873
   * - Sv48 over Sv48x4
     - 68
     - 3,302
     - 81
     - 3,926
   * - refused request taken
     -
     - 3,331
     -
     - 3,955

An operation clears the property module's count of lost grants but not the
scheduler's pass count, so a context can stay overdue across an operation
without a lost grant of its own. ``helper_grant_stall`` therefore asks in
these tasks only that a context with a lost grant is overdue and that at
most one context is overdue, and the split of the grant wait starts again
with every operation, as the wait does. Both tasks are k-inductions of
depth 3.

``walk_bound-progress_stall_inv_tag`` (``N`` = 2, ``S`` = 88) and
``walk_bound-latency_stall_inv_tag`` (``N`` = 15, ``S`` = 114) run the same
proofs at the tag engine's refusal bounds, with ``M`` = 6. ``R`` is then 377
and 494 cycles for one step between accesses, and 560 and 729 for two:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Regime, from the last acknowledgment
     - ``N`` = 2, ``S`` = 88
     - ``N`` = 15, ``S`` = 114
   * - Bare
     - 560
     - 729
   * - Sv39, or Sv39x4 alone
     - 2,822
     - 3,693
   * - Sv48, or Sv48x4 alone
     - 3,199
     - 4,187
   * - Sv39 over Sv39x4
     - 19,966
     - 25,985
   * - Sv48 over Sv48x4
     - 27,246
     - 35,462
   * - refused request taken
     - 27,439
     - 35,707

With invalidations on, the simulation forms below run in
``formal_sva_walk_stall_inv`` (the ``walk_inv`` test) and
``formal_sva_walk_stall_inv_ops`` (the ``walk_held_ops`` test of "Walks held
off by operations"), with ``N`` = 64. There an operation does not break the
rules, the counts start again as in the proofs, the result check is left
out, and ``alp_walk_bound_stall_calm`` checks ``calm_in_bound``. In the
first 13 of 25 walks were checked, and in the second all 12. On a scratch
copy of the property module with a calm bound of 30 cycles,
``alp_walk_bound_stall_calm`` fails in ``formal_sva_walk_stall_inv``.

The simulation forms run in the walk unit testbench at two contexts and one
slice with ``S`` = ``M`` = 6 and ``N`` = 64 (``formal_sva_walk_stall_random``,
``formal_sva_walk_stall_two_stage`` and ``formal_sva_walk_stall_ad`` in
``formal/sim/tests.list``), and at two slices in
``formal_sva_walk_stall_slices``:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Check
   * - ``alp_walk_bound_stall_grant``
     - a ready context has waited at most ``G`` cycles for its grant
   * - ``alp_walk_bound_stall_segment``
     - a segment stays within ``C`` and the last one within ``D``
   * - ``alp_walk_bound_stall_walk``
     - a result is pushed within ``A`` x (``N`` + ``C``) + ``D`` cycles of
       the allocation
   * - ``alp_walk_bound_stall_result``
     - a request gets its result within the request bound
   * - ``alp_walk_bound_stall_refusal``
     - a refused request has waited at most the number of slices times
       ``B`` + 1 cycles

The testbench does not keep the rules of the proof in every cycle. Its
result port is ready at random (80% or 40% of cycles), and memory answers
after up to 90 cycles. Each check therefore counts only while every rule
has held since the scheduler last held nothing (no stall beyond ``S`` or
``M``, no answer later than ``N``, at most one refused compare a walk, no
operation), and the run prints how many walks and results were checked and
skipped. In ``formal_sva_walk_stall_random`` 578 of 789 walks and results
were checked, in ``formal_sva_walk_stall_slices`` 600 of 827, and all of
them in the other two tests. The longest checked refusal was 170 cycles at
one slice and 165 at two. A run of the present RTL, with the ``A``, ``C``
and ``D`` of the first-stage A/D update made before the final translation,
gave the same counts and passed every check. The memory port never
refused an access at two contexts, the result queue held at most two
results, and the longest checked grant wait was one cycle. A full result
queue and a stalled memory-request port are therefore checked only by the
proofs. The cover task ``walk_bound-cover_stall`` (BMC from reset with the
stall settings and the narrowed requests of ``walk_bound-cover``) shows that
the proofs do not rule out the first: the result queue is full at step 15,
and a ready context has waited three cycles for its grant at step 19. No
cover shows the memory-request port stalling. It took
1,303 s of wall time and 726 s of CPU time, most of it in writing the two
traces, and is not part of ``make formal``. Each check was seen to fail in ``formal_sva_walk_stall_random`` on a
scratch copy of the property module with a tighter figure: the grant check
with ``G`` = 0, the segment check with a segment limit of 4 cycles, the walk
check without the access term of the bound, and the result check with
4 x (``S`` + 1) alone as the bound. The refusal check failed in
``formal_sva_walk_stall_slices`` with a bound of 100 cycles. Two slices with
stalled ports are checked only in simulation, against the figure of "One
result per walk".

Grant wait under operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An operation holds the step grant for four cycles, from its first cycle to
its acknowledgment, and under the channel rules the next one may start after
a single free cycle. Age order alone then let an older context that was
ready again by every free cycle take all of them, so a younger context could
wait without limit. The walk's starving flag does not end this, because
operations that mark no walk never raise it. On a scratch copy of the
scheduler with age order alone, ``walk_grant_ops`` left a context waiting
309 cycles (61 lost grants) under 100 fences that marked no walk, with the
flag low throughout. Fences that restarted the oldest walk raised the flag
after four restarts. With the hold of the shootdown controller modelled in
a variant of the test, the younger walks then went through (longest wait 20
cycles), and without it they were not granted at all. The scheduler now
makes a context overdue once it has lost ``NumWalkers`` - 1 grants, and only
overdue contexts compete while one is (see the microarchitecture document,
"Step pipeline").

``walk_bound-grant_inv`` counts the grant wait in every cycle, operation
cycles included (``ALP_WALK_PROOF_EVERY_CYCLE``), with the invalidation
channel free under the channel rules, so operations arrive at the highest
rate and may mark either context or none. It proves two properties without
depth limit:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``grant_in_bound``
     - a context that is ready to step waits at most 9 cycles for its grant,
       counted in every cycle
   * - ``lost_in_bound``
     - while it waits, a context loses at most 2 x (``NumWalkers`` - 1)
       grants to other contexts (2 at the proof size)

The result and memory-request ports are always ready in this task. The
time budgets of the other walk bounds are left out as in
``walk_bound-stall_inv``, and ``result_once`` and ``accesses_in_bound``
are proved with it. The induction has depth 12 and one more invariant,
``helper_grant_split``. It splits the wait of every ready context into the
grants it lost, the cycles without step credits outside an operation and the
operation cycles, and it ties the operation cycles to the drain registers of
the invalidation logic. Each lost or blocked cycle then follows at most four
operation cycles, and the wait of a ready context is at most five cycles for
each one plus four. The same invariant ties the scheduler's own count of
lost grants (``passes_q``) to the count of the property module. With two
contexts a context loses at most one grant (by reasoning, because the other
context can only become overdue by losing a grant to it), and with the ports
ready a
ready context always has its step credits, so the wait is 4 + 1 + 4 cycles.
The same induction with ports that stall for up to two cycles, with the
further invariant that a ready context then never lacks step credits, fails
on ``helper_grant_split`` (base case passed), so with stalled ports the
9-cycle bound is proved by BMC to 20 cycles only (``walk_sched-safety``).
The same task with its depth raised to 28 found no failure up to step 23
and then reached its 3,000-second limit in step 24, so it did not pass.

The figure for ``W`` contexts follows by reasoning and is checked in
simulation. A context that has lost ``W`` - 1 grants is overdue, and while
it is, no other context can be granted twice, because that one would have
to lose ``W`` - 1 grants in between to other overdue contexts, one of which
would then win twice within a shorter span. A context therefore loses at
most 2 x (``W`` - 1) grants, and with the step credits available it waits
at most 5 x 2 x (``W`` - 1) + 4 cycles, which is 154 cycles at the default
sixteen contexts. The walk unit testbench checks both figures for every
wait in every walk test, counting the cycles without credits as a further
five cycles each.

Walks held off by operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler raises ``walk_starving_o`` one cycle after a busy walk has been
restarted for the fourth time (``StarvingRestarts``), and keeps it up until
that walk's result is pushed. The shootdown controller starts no operation
while its starving input is high. ``shootdown-channel`` proves this as
``shootdown_start_not_starving``: an operation appears at the controller's
output only if the input was low in the cycle before. The input is the OR of
this output and the cores' flags, and the network registers the operation once
more, so at the walk scheduler an operation starts only if
``walk_starving_o`` was low two cycles before. The tasks
``walk_bound-progress_hold`` (``N`` = 2) and ``walk_bound-latency_hold``
(``N`` = 15) assume exactly this (``assume_starving_hold``) and otherwise
leave the channel free under the channel rules, so operations arrive at the
highest rate and may mark either walk or none. The network register is read
from the RTL and is not proved.

An operation can still start in the cycle of the fourth restart or in the two
cycles after it, before the raised output has reached the controller and come
back. That operation is applied for four cycles, until the hold has arrived,
so a walk is restarted at most five times (``restarts_in_bound``). After the
last restart no operation starts until the walk has its result.

In these tasks the budgets of "Walk bound" count only the cycles outside
operations, in which grants and the intake are open. An operation that marks
no walk then costs nothing in that count. Each life of a walk, from its
allocation or restart to its next restart or its result, stays within the
busy limit ``B`` = ``A`` x (``N`` + ``C``) + ``C`` of those cycles, and the
last one within the walk bound ``W`` of "Walk bound", with the ``A``, ``C``
and ``D`` of the table there. An operation is applied for exactly four cycles
and the next one starts only after a cycle outside operations, so a count of
every cycle is at most five times the count outside operations. The proofs
assert this for every pending request and every busy context, and state
their bounds in every cycle:

* a context holds a walk for at most 5 x (5 x ``B`` + ``W``) cycles from
  its allocation (``held_in_bound``),
* a request gets its result within 5 x (2 x (6 x ``B`` + 1) + 1) cycles of
  acceptance, with the ``B`` of Sv48 over Sv48x4 (``result_in_bound``),
  because it waits in the intake register for at most one hold of a busy
  context, which is 6 x ``B`` + 1 cycles outside operations, and then for
  its own,
* a refused request is taken within 6 x ``B`` + 1 cycles outside operations
  (``refusal_in_bound``).

The grant wait, the segment, the last segment and the walk bound of each
life hold as with ready ports, counted outside operations
(``grant_in_bound``, ``segment_in_bound``, ``last_answer_in_bound``,
``walk_in_bound``). ``calm_in_bound`` is left out, because its count starts
again at every operation.

.. list-table::
   :header-rows: 1
   :widths: 32 14 20 14 20

   * - Regime
     - ``B`` at ``N`` = 2
     - Hold at ``N`` = 2
     - ``B`` at ``N`` = 15
     - Hold at ``N`` = 15
   * - Bare
     - 7
     - 200
     - 7
     - 200
   * - Sv39, or Sv39x4 alone
     - 61
     - 1,820
     - 139
     - 4,160
   * - Sv48, or Sv48x4 alone
     - 70
     - 2,090
     - 161
     - 4,820
   * - Sv39 over Sv39x4
     - 488
     - 14,630
     - 930
     - 27,890
   * - Sv48 over Sv48x4
     - 670
     - 20,090
     - 1,281
     - 38,420
   * - request to result
     -
     - 40,215
     -
     - 76,875
   * - refused request taken, outside operations
     -
     - 4,021
     -
     - 7,687

The figures are loose. The factor of five charges operations at the highest
rate throughout, and each restart is charged a whole busy limit, although a
walk that is restarted late in its life was marked by an operation that came
late too.

The induction has depth 3 and these invariants besides those of "How the
induction works":

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``helper_operation_run``
     - the current run of operation cycles matches the drain registers of the
       invalidation logic and is at most four cycles
   * - ``helper_lives``
     - below the starving mark the scheduler's restart count equals the
       walk's restarts. Past it the walk has met at most one operation that
       started at the mark or in the cycle of the restart that reached it,
       its restarts plus its mark are at most four plus that operation, and
       until the raised output has been seen two cycles later that operation
       is still being applied
   * - ``helper_span``
     - for every pending request and busy context, the count of every cycle
       is at most five times the count outside operations, less four, plus
       the current operation run
   * - ``helper_segment_budget``
     - as in "How the induction works", except that a waiting context has
       lost exactly as many grants as the scheduler's pass count says, has
       its step credits, and is not overdue together with the other context.
       The older form (the other context's step in P1) does not survive an
       operation between the lost grant and the next free cycle
   * - ``helper_calm``
     - the cycles outside operations since allocation are at most the
       restarts times ``B`` plus the cycles of the current life
   * - ``helper_channel_link``
     - (harness) the registers of the channel rule match the scheduler's
       own

A scratch copy of the scheduler that drops the starving output while the
starving walk is marked fails ``walk_bound-progress_hold`` in the induction
on ``helper_lives`` (its base case passes). Such a copy lets an operation
start while the walk waits to restart, so the walk can be restarted again.

The simulation forms run in the walk unit testbench at two contexts and one
slice with ``N`` = 32 (``formal_sva_walk_held_ops`` in
``formal/sim/tests.list``), where twelve Sv48 walks run under back-to-back
fences of their own ASID, each held while the starving flag is up:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Check
   * - ``alp_walk_bound_hold_restarts``
     - a busy walk has been restarted at most five times
   * - ``alp_walk_bound_hold_walk``
     - a result is pushed within 5 x (5 x ``B`` + ``W``) cycles of the
       allocation
   * - ``alp_walk_bound_hold_result``
     - a request gets its result within the request bound

Each check counts only while the rules of the proof have held since the
scheduler last held nothing (ports ready, memory within ``N``, at most one
refused compare a walk, and no operation started while the starving output
was up two cycles before), and the run prints how many walks and results were
checked and skipped. In the last run all 12 walks and results were checked
over 44 fences. One walk was restarted five times, the longest walk took 150
cycles and the longest request 252. Six fences started while
``walk_starving_o`` was up, in the two cycles that the rule allows. Each
check was seen to fail there on a scratch copy of the property module with a
tighter figure: the restart check at four restarts, the walk check at 100
cycles and the result check at 200 cycles. The test runs at the default
size as ``walk_held_ops`` in the walk unit tests, without the properties.

``walk_bound-progress_hold_stall`` (``N`` = 2) and
``walk_bound-latency_hold_stall`` (``N`` = 15) run the hold proof with the
result and memory-request ports stalling for up to ``S`` = ``M`` = 6 cycles,
with the ``C`` and ``D`` of "Walk bounds with stalled ports" and the
grant wait ``G`` = 15. A queued result then waits up to 4 x (``S`` + 1) =
28 cycles more, so a request gets its result within 5 x (2 x (6 x ``B`` +
1) + 1 + 28) cycles of acceptance. The induction adds ``helper_grant_stall``,
with the wait split counted outside operations, and bounds the wait of a
queued result on its own, because the sum that bounds it otherwise can wrap.
The counters are 20 bits wide.

.. list-table::
   :header-rows: 1
   :widths: 32 14 20 14 20

   * - Regime, ``S`` = ``M`` = 6
     - ``B`` at ``N`` = 2
     - Hold at ``N`` = 2
     - ``B`` at ``N`` = 15
     - Hold at ``N`` = 15
   * - Bare
     - 47
     - 1,270
     - 47
     - 1,270
   * - Sv39, or Sv39x4 alone
     - 341
     - 10,090
     - 419
     - 12,430
   * - Sv48, or Sv48x4 alone
     - 390
     - 11,560
     - 481
     - 14,290
   * - Sv39 over Sv39x4
     - 2,378
     - 71,200
     - 2,820
     - 84,460
   * - Sv48 over Sv48x4
     - 3,262
     - 97,720
     - 3,873
     - 116,050
   * - request to result
     -
     - 195,875
     -
     - 232,535
   * - refused request taken, outside operations
     -
     - 19,573
     -
     - 23,239

On the present RTL they took 473 s and 478 s of CPU time (688 s and 692 s of
wall time, beside up to four other proofs at a load average of 40 to 75), and
818 s and 915 s of CPU time before the change of order, so they are not part
of ``make formal``. ``formal_sva_walk_held_ops_stall``
runs its simulation forms in the same test, whose ports are always ready, so
the stalls are not reached there. The hold bounds are written for two
contexts and one slice.

Environment
~~~~~~~~~~~

The harness ``formal/alp_walk_sched_fv.sv`` runs two contexts with two
entries in each walk cache, and one slice (two in
``walk_bound-progress_slices``). Any regime, any table root and any PTE can
come (valid or not, leaf or pointer, A and D set or clear, with or without
an access fault), so every path of a walk is taken, including the
AtomicCompare updates with Svadu on and the faults with it off. Both
contexts walk at once. The property module adds these rules of the
environment:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Rule
     - Statement
   * - memory
     - an access is answered once, one to ``N`` cycles after the port takes
       it
   * - refused compares
     - memory refuses at most one compare a walk, by returning a PTE that
       differs from the compared value
   * - walk requests
     - a slice sends a miss entry again only after its result
   * - ports
     - the result and memory-request ports are always ready, except in
       ``walk_bound-stall_inv``, where each may stall for up to two cycles
       at a time, and in the stall tasks, where the result port may stall
       for up to ``S`` cycles and the memory-request port for up to ``M``
   * - invalidations
     - off, except in the ``_inv`` and ``_hold`` tasks, where the channel
       presents one operation at a time with a stable payload and holds it
       at least through the acknowledgment. In the ``_hold`` tasks no
       operation starts while the starving output was up two cycles before

The task ``walk_bound-cover`` shows that both contexts can walk at once,
that a ready context waits for the other, that a segment can take eight
cycles or more, that a walk issues an access after a refused compare and
that a two-stage walk with an access reaches its result. In the last run
it reached the last of these at step 21 after about twenty minutes on a
shared machine, but then stopped at its 30-minute limit while writing that
trace, so the task did not end in a pass. It is not part of
``make formal``.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 30 14 14 14

   * - Proof
     - Engine
     - Depth
     - CPU time
     - Wall time
   * - ``walk_bound-progress`` (``N`` = 2)
     - k-induction (Bitwuzla)
     - unbounded
     - 61 s
     - 58 s
   * - ``walk_bound-latency`` (``N`` = 15)
     - k-induction (Bitwuzla)
     - unbounded
     - 60 s
     - 57 s
   * - ``walk_bound-progress_inv`` (``N`` = 2, invalidations)
     - k-induction (Bitwuzla)
     - unbounded
     - 40 s
     - 39 s
   * - ``walk_bound-latency_inv`` (``N`` = 15, invalidations)
     - k-induction (Bitwuzla)
     - unbounded
     - 32 s
     - 31 s
   * - ``walk_bound-stall_inv`` (``N`` = 2, invalidations, stalls, k = 12)
     - k-induction (Bitwuzla)
     - unbounded
     - 100 s
     - 80 s
   * - ``walk_bound-grant_inv`` (``N`` = 2, operations at the highest
       rate, wait counted in every cycle, k = 12)
     - k-induction (Bitwuzla)
     - unbounded
     - 139 s
     - 118 s
   * - ``walk_bound-progress_stall`` (``N`` = 2, ``S`` = ``M`` = 6)
     - k-induction (Bitwuzla)
     - unbounded
     - 63 s
     - 62 s
   * - ``walk_bound-latency_stall`` (``N`` = 15, ``S`` = ``M`` = 6)
     - k-induction (Bitwuzla)
     - unbounded
     - 85 s
     - 83 s
   * - ``walk_bound-progress_stall_tag`` (``N`` = 2, ``S`` = 88, ``M`` = 6)
     - k-induction (Bitwuzla)
     - unbounded
     - 89 s
     - 87 s
   * - ``walk_bound-latency_stall_tag`` (``N`` = 15, ``S`` = 114, ``M`` = 6)
     - k-induction (Bitwuzla)
     - unbounded
     - 102 s
     - 100 s
   * - ``walk_bound-progress_slices`` (``N`` = 2, two slices)
     - k-induction (Bitwuzla)
     - unbounded
     - 67 s
     - 66 s
   * - ``walk_bound-progress_stall_inv`` (``N`` = 2, ``S`` = ``M`` = 6,
       invalidations)
     - k-induction (Bitwuzla)
     - unbounded
     - 54 s
     - 53 s
   * - ``walk_bound-latency_stall_inv`` (``N`` = 15, ``S`` = ``M`` = 6,
       invalidations)
     - k-induction (Bitwuzla)
     - unbounded
     - 51 s
     - 50 s
   * - ``walk_bound-progress_stall_inv_tag`` (``N`` = 2, ``S`` = 88,
       ``M`` = 6, invalidations)
     - k-induction (Bitwuzla)
     - unbounded
     - 56 s
     - 54 s
   * - ``walk_bound-latency_stall_inv_tag`` (``N`` = 15, ``S`` = 114,
       ``M`` = 6, invalidations)
     - k-induction (Bitwuzla)
     - unbounded
     - 59 s
     - 57 s
   * - ``walk_bound-progress_hold_stall`` (``N`` = 2, ``S`` = ``M`` = 6,
       invalidations under the starving hold)
     - k-induction (Bitwuzla)
     - unbounded
     - 473 s
     - 688 s
   * - ``walk_bound-latency_hold_stall`` (``N`` = 15, ``S`` = ``M`` = 6,
       invalidations under the starving hold)
     - k-induction (Bitwuzla)
     - unbounded
     - 478 s
     - 692 s
   * - ``walk_bound-progress_hold`` (``N`` = 2, invalidations under the
       starving hold)
     - k-induction (Bitwuzla)
     - unbounded
     - 249 s
     - 250 s
   * - ``walk_bound-latency_hold`` (``N`` = 15, invalidations under the
       starving hold)
     - k-induction (Bitwuzla)
     - unbounded
     - 250 s
     - 251 s

The times were measured after the first-stage A/D update was moved ahead
of the final G-stage translation, with four proofs running at once on a
shared machine at a load average of 1 to 7. The two ``_hold_stall`` tasks
ran beside up to four other proofs at a load average of 40 to 75. The BMC
task ``walk_bound-reach`` (16 cycles from reset, outside ``make formal``)
passes on the present RTL in 113 s of CPU time. The cover tasks were not
run again. With the same property module
the RTL of the earlier order (A update, final translation, then the
first-stage D update) fails ``walk_bound-progress`` in the induction on
``helper_access_budget`` and ``helper_segment_budget``, so the smaller
``A`` and ``C`` are not met by a walk that still has a D update after its
final G-stage leaf. Before that change, the module was checked against these
faults, each put into a scratch copy of the RTL:

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Fault
     - Result
   * - a result pushed with every A/D update as well
     - ``walk_bound-reach`` (BMC, 16 cycles) fails at step 15, and the
       induction fails
   * - the result of a Bare walk dropped
     - ``walk_bound-reach`` fails at step 9 (``helper_result_holders``)
   * - step credits cut to one
     - ``walk_bound-reach`` fails at step 7 (the grant wait of
       ``helper_segment_budget``)
   * - a re-read after every matching compare
     - the induction fails on ``accesses_in_bound``
   * - a G-stage pointer that keeps its level
     - the induction fails on ``helper_access_budget``
   * - a marked walk that restarts in P3 stays marked
     - ``walk_bound-progress_inv`` and ``walk_bound-latency_inv`` fail in
       the induction on ``helper_calm``, and a BMC run of the same setting with the
       induction helpers reaches a failure of ``helper_calm`` at step 13.
       ``walk_bound-progress_stall_inv`` fails in the induction on
       ``helper_calm`` (its base case passes)
   * - a first-stage re-read after every compare, matching or not
     - ``walk_sched-sv39`` fails in the induction on ``accesses_in_bound``
       and ``helper_access_budget``, and ``walk_sched-sv48`` on
       ``helper_access_budget``
   * - a G-stage re-read after every compare that does not fault
     - ``walk_sched-sv39x4`` and ``walk_sched-sv48x4`` fail in the induction
       on ``accesses_in_bound`` and ``helper_access_budget``. The former
       BMC setting of ``walk_sched-sv39x4`` (abc ``bmc3``, narrowed
       requests, no helpers) fails ``context_in_time`` itself at step 61
   * - age order alone for the step grant (overdue contexts not preferred)
     - ``walk_bound-grant_inv`` fails in the induction on
       ``grant_in_bound`` and ``helper_segment_budget`` (its base case, 12
       cycles from reset, passes), and ``walk_sched-safety`` fails
       ``step_in_time`` at step 16
   * - the result-queue credit check counts the queue as two entries deep
     - ``walk_bound-stall_inv`` fails in the induction on
       ``grant_in_bound`` and ``helper_segment_budget`` (its base case, 12
       cycles from reset, passes)
   * - the intake register refuses a request in the cycle in which it
       hands its walk to a freed context
     - ``walk_bound-progress`` fails in the induction on
       ``helper_refusal``. The fault adds only a cycle to the wait, so the
       invariant fails and not ``refusal_in_bound``. No single-line fault
       was found that lengthens the wait without first breaking the walk
       holders or the walk bounds
   * - age order alone for the step grant, with stalled ports
     - ``walk_bound-progress_stall`` and ``walk_bound-latency_stall_tag``
       fail in the induction on ``helper_grant_stall`` (their base case, 3
       cycles from reset, passes)
   * - the intake round robin always starts at the first slice
     - ``walk_bound-progress_slices`` fails in the induction on
       ``helper_refusal`` (its base case passes)
   * - the memory queue drops its head when it is offered and refused
     - ``walk_bound-progress_stall``, ``walk_bound-latency_stall`` and
       ``walk_bound-progress_stall_tag`` fail in the induction on
       ``helper_memory_queue``, ``helper_access_budget`` and
       ``helper_grant_stall``, and BMC from reset with the same settings
       finds ``helper_memory_queue`` and ``helper_access_budget`` failing
       at step 10
   * - the starving output dropped while the starving walk is marked
     - ``walk_bound-progress_hold`` and ``walk_bound-progress_hold_stall``
       fail in the induction on ``helper_lives`` (their base case, 3 cycles
       from reset, passes)

Single walks
~~~~~~~~~~~~

``walk_sched-sv39``, ``-sv48``, ``-sv39x4`` and ``-sv48x4`` show that a
context that takes a walk is idle again within 56 cycles (Sv39, or Sv39x4
alone) or 64 cycles (Sv48, or Sv48x4 alone) at ``N`` = 2, while the slice
sends a walk only when no other walk is in flight. The property is
``context_in_time`` of the scheduler property module, the same that the
walk unit and top-level tests run. Each task pins the regime of every walk
and proves the property by k-induction of depth 3 over the invariants of
the walk progress module, bound beside it. Two invariants of the harness
tie the two modules together: the context hold count of the scheduler
module runs one behind the walk count of the progress module
(``helper_hold_link``), and every held walk keeps the pinned regime
(``helper_regime_kept``).

With one walk in flight no context waits for a grant, so the progress
module takes four cycles a step instead of five (``ALP_WALK_PROOF_SINGLE``).
Then ``C`` = 5 and ``D`` = 4, and the same run proves that the result is
pushed within 46 cycles of the allocation (Sv39, Sv39x4) or 53 cycles
(Sv48, Sv48x4), which is what makes 56 and 64 hold, and that a ready
context is granted in the cycle in which it becomes ready.

These tasks replace the bounded runs that checked the same property by BMC
(abc ``bmc3``) to depths of 64 and 72 cycles from reset. Those runs passed
only the bits of a request and of a PTE that steer a walk and allowed one
refused compare in the whole run. The induction takes every bit of a
request and of a PTE, allows one refused compare in every walk, and holds
in every reachable state.

.. list-table::
   :header-rows: 1
   :widths: 22 12 20 14 16 16

   * - Proof
     - Bound
     - Engine
     - Depth
     - Before (BMC, CPU)
     - After (CPU, wall)
   * - ``walk_sched-sv39``
     - 56 cycles
     - k-induction (Bitwuzla)
     - unbounded
     - 333 s
     - 28 s, 26 s
   * - ``walk_sched-sv48``
     - 64 cycles
     - k-induction (Bitwuzla)
     - unbounded
     - 489 s
     - 42 s, 42 s
   * - ``walk_sched-sv39x4``
     - 56 cycles
     - k-induction (Bitwuzla)
     - unbounded
     - 188 s
     - 45 s, 46 s
   * - ``walk_sched-sv48x4``
     - 64 cycles
     - k-induction (Bitwuzla)
     - unbounded
     - 448 s
     - 42 s, 39 s

The earlier CPU times were measured with three proofs in parallel, where
wall times were three to four times longer. The new times were measured
with four proofs running at once, on a shared machine at a load average of
5 to 7, after the first-stage A/D update was moved ahead of the final
G-stage translation. That change does not touch these walks, which have a
single stage.

Store walk results
~~~~~~~~~~~~~~~~~~

``walk_store-dirty`` proves on the walk scheduler the rule that
``slice-dirty`` assumes of the walk side: every result of a walk started for
a store or AMO faults, carries a store fault, has a leaf that refuses the
store, or has D set in every stage that its regime uses (a Bare regime needs
none). The refusal is the front end's check with the privilege, SUM and
VS-stage SUM of the walk request. The property module
``formal/alp_walk_store_props.sv`` records these rights for every request
key (slice and miss entry) when the scheduler takes the request, and
checks every result that leaves on the result port (``store_result_ready``).

The same run proves the order of the two D updates of a two-stage walk
(``final_dirty_after_first``). In the privileged specification's
translation process the first-stage leaf's A/D update comes before the
final guest-physical address is translated by the G stage. So the final
G-stage leaf may get D only after the first-stage leaf has it in memory,
either as read or through the walk's own AtomicCompare that set it. The
property module follows every memory answer of each context. The D bit of
the last first-stage PTE read, or the outcome of the last first-stage
AtomicCompare (answered without an error, matching the compared value, with
D in the swap value), is what the walk has seen of the first-stage leaf.
Every G-stage AtomicCompare of a two-stage walk's final page that sets D
must then find that the leaf has D. A failed D-only update of the
first-stage leaf (refused by the check port, an error response or a G-stage
fault of its store) therefore leaves the final page without D, while the
loads that share the walk still get its translation.

The proof runs in the harness of the walk bound proofs, with the same
environment (memory answers within two cycles, at most one refused compare
a walk, ports always ready, invalidations off), and binds the walk bound
property module as well, so that its helper invariants (pipeline copies,
result holders, legal contexts and the memory queue) are proved again in the
same run. It is a k-induction of depth 3 (smtbmc with Bitwuzla).

These helper invariants hold for every busy context of a store walk:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Statement
   * - first-stage Svade
     - a first-stage leaf that allows the store and has D clear comes with
       Svadu on or with a store fault
   * - Svadu only
     - a first-stage A or D update, and a G-stage translation for one, are
       made only with Svadu on for the first stage
   * - final translation
     - a two-stage walk translates its final page (G-stage lookup or walk
       with that purpose) only once its first-stage leaf has D set, refuses
       the store, or the walk carries a store fault, and it never reads or
       updates a first-stage PTE with that purpose
   * - pending first-stage update
     - an update in flight, or its G-stage translation, sets D, or the leaf
       has D set or refuses the store. A refused compare clears the store
       fault, so this holds without it.
   * - G-stage update
     - an update of the final page's G-stage leaf sets D unless the leaf
       has it, refuses the store, or Svadu is off for the G stage
   * - rights
     - each busy context, the intake register and the step in P3 carry
       the store flag, privilege, SUM and regime of the request recorded
       for their key, and a result at the port or being pushed is ready
       for a store of that key
   * - ``helper_first_dirty``
     - (every two-stage walk, load or store) from the first-stage leaf's
       read on, the recorded D state equals the D bit of the PTE that the
       walk holds. A first-stage update in flight sets A or D, sets D only
       on a leaf without it, and was sent with the held PTE as compare
       value and D in the swap value exactly when the leaf has D or the
       update sets it. Once it is answered, the recorded state is that of
       a matching answer without error.

``walk_store-dirty`` took 94 s of CPU time and 272 s of wall time, beside
four other proofs on a shared machine at a load average of 40 to 75.
``walk_store-reach`` runs the same harness by BMC to 16 cycles. It passes on
the present RTL in 188 s of CPU time (184 s of wall time at a load average
near 5) and took 414 s on the RTL of the earlier order. It is not part of
``make formal``.

``walk_store-dirty_inv`` runs the same proof with invalidations on, in the
environment of ``walk_bound-progress_inv`` (see "Walks under
invalidations"): operations on the channel mark the walks that they may
touch, and a marked walk restarts from the root with its request. The walk
bound ``result_in_bound`` is removed from this task, as in
``walk_bound-progress_inv``, because it does not hold while operations keep
arriving, and the other helper invariants are proved again. It is a
k-induction of depth 3 (smtbmc with Bitwuzla) and took 50 s of CPU time and
165 s of wall time under the same load. With a scratch copy of the RTL
in which a walk marked as its step leaves P3 restarts with its store flag
cleared, ``walk_store-dirty_inv`` fails in the induction at
``helper_store_contexts``, while ``walk_store-dirty`` still passes on that
copy, because without invalidations no walk restarts.

``walk_store-dirty_stall`` runs the same proof in the environment of
``walk_bound-progress_stall``, with the result port stalling for up to six
cycles and the memory-request port for up to six. The result queue can then
hold four results, so ``helper_store_queue`` checks every queued result and
not only the head. It is a k-induction of depth 3 and took 99 s of CPU
time and 277 s of wall time under the same load.

The proof was checked against a scratch copy of the RTL in which a
single-stage store walk never asks for a D update (``need_d`` tied low
after the leaf decode). ``walk_store-dirty`` then fails in the induction at
``helper_store_push``, and ``walk_store-reach`` finds a counterexample from
reset at step 14 (the same check, made as the result is pushed). The
simulation form ``alp_walk_store_result_ready`` fails with the same copy in
``formal_sva_walk_store_ad``, ``formal_sva_walk_store_random`` and
``formal_sva_top_store_random``. The top-level A/D race test does not reach
the fault. ``walk_store-dirty_stall`` fails on that copy in the induction
at ``helper_store_facts``. That check was made on the RTL before the
first-stage A/D update was moved ahead of the final translation.

On a scratch copy of the present RTL in which the final page's G-stage leaf
gets D even when the walk carries a store fault (the store-fault term taken
out of its ``need_d``), ``walk_store-dirty`` fails in the induction at
``final_dirty_after_first``. The RTL of the earlier order fails
``walk_store-dirty`` in the induction at ``helper_store_push``, with the
property module of the new order. The times and results in this section
are those of the present RTL, run with the walk bound tasks.

Tag engine time and pass-through
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A walk result that the tag engine takes from the walk scheduler either needs
a table read and goes to a context, or needs none (a fault, tagging off or a
page outside the table) and goes to the two-place bypass queue. A context
makes at most four passes through the cache pipeline and two table reads (a
summary and a descriptor), and then waits for the output register, which
takes from the bypass queue and the finished contexts in turn. The engine
refuses a result (``walk_ready_o`` low) while every context is busy, or the
bypass queue is full, whichever the result needs. Five tasks prove, without a
depth limit, that every result on offer is taken within a bound and every
result taken is offered at the result port (``fill_valid_o``) within a
bound, and ``tag_engine-passthrough`` proves what the offered fill carries.

The time tasks run in the tag engine harness with two contexts and four cache
entries, with any walk result, control register and table data. Memory takes
every read at once and answers it one to ``N`` cycles later, with data or an
error, which is the memory rule of the walk proofs. The result port may hold
an offered fill back for up to ``H`` cycles. The slice's result port is its
walk fill, which takes a result only when it is idle, and
``slice-bound_stall`` proves that it holds a result for at most
``hold_in_time`` = 12 + 3 x ``S`` cycles, so the fill-link stall ``S`` = 6 of
the slice proofs gives ``H`` = 30, and fill links that never stall give
``H`` = 12. The tasks run at these values, not at 6.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Result
     - Offered within
     - Where the terms come from
   * - needs a table read
     - ``T`` = 2 x ``N`` + 4 x ``H`` + 27 cycles of acceptance
     - The context is done by cycle 2 x ``N`` + 23: four passes of up to
       four cycles (one lost to the other context, three in the pipeline),
       two reads of up to ``N`` + 3 cycles (one lost to the other context,
       one in the request register, ``N`` for the answer, one to take it)
       and the cycle of acceptance. It then leaves within 4 x ``H`` + 3
       cycles: up to ``H`` for the fill in the register, then at most three
       fills ahead of it (bypass, the other context, bypass) of up to
       ``H`` + 1 cycles each. It is offered in the next cycle.
   * - needs no table read
     - 4 x ``H`` + 5 cycles of acceptance
     - up to ``H`` for the fill in the register and three fills ahead (the
       other bypass result and two contexts)
   * - needs a table read, tag-policy operations on
     - 3 x ``N`` + 4 x ``H`` + 26 cycles of the acknowledgment of the last
       tag-policy operation, or of acceptance if later
     - The operation restarts the context in its first cycle, one cycle
       before the acknowledgment, and a read already sent must return
       (up to ``N`` cycles) before the context starts again.
   * - on offer and refused
     - taken within ``R`` = 2 x ``N`` + 2 x ``H`` + 24 cycles of the offer,
       or 3 x ``N`` + 2 x ``H`` + 24 cycles of the acknowledgment of the last
       tag-policy operation if later
     - While a result is refused, nothing else is taken, so every held
       result that blocks it was taken before the offer and leaves within
       its own bound. The least figure that the induction proves was found
       by lowering it until the induction failed, and the formula fits it at
       all five points below.

Other operations on the channel do not hold the engine up, so the
bound with operations on counts only from tag-policy operations, and the
bound of a bypassed result holds whatever the channel does. Note that the
slice proves ``H`` = 30 with invalidations off only. With invalidations on,
``slice-bound_inv`` runs with fill links that never stall and counts its
bounds from the last cycle in which an operation was on the channel. The
figures are:

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 18 14 24

   * - Task
     - ``N``
     - ``H``
     - Table read, bypass, refusal
     - Depth
     - Wall time
   * - ``tag_engine-time``
     - 2
     - 30
     - 151, 125, 88
     - k = 4
     - 17 s
   * - ``tag_engine-time_mem15``
     - 15
     - 30
     - 177, 125, 114
     - k = 4
     - 10 s
   * - ``tag_engine-time_inv``
     - 2
     - 30
     - 152, 125, 90
     - k = 4
     - 8 s
   * - ``tag_engine-time_inv15``
     - 15
     - 30
     - 191, 125, 129
     - k = 4
     - 9 s
   * - ``tag_engine-time_hold12``
     - 2
     - 12
     - 79, 53, 52
     - k = 4
     - 9 s

The tasks ran one at a time, with at most one other proof beside them, at a
load average of 38 to 40 on eight cores (smtbmc with Bitwuzla).

The property module ``formal/alp_tag_time_props.sv`` keeps an age for every
context and bypass slot and asserts that a held result is taken for the
output register before its bound runs out (``context_in_time`` and
``bypass_in_time``), and that a result on offer is not refused for longer
than ``R`` cycles (``refusal_in_time``). The age of a context and the count
of refused cycles start again in the first cycle of every tag-policy
operation. The induction rests on
``helper_time_budget``, which states for every held result that its age
plus the cycles it can still take stays within the bound, and that every
held result is older than the refusal of the result on offer. The cycles left
are read off the context's step, its descriptor flag, its place in the
pipeline, its read and whether it lost an arbitration in the cycle before,
and for the output register off the stall so far, the turn flag of the
register and the priority mark of the context arbiter. The flow invariants of
``formal/alp_tag_flow_props.sv`` are proved with it: passes in flight belong
to a context that waits for them, a read in flight belongs to exactly one
waiting context, the bypass queue keeps its shape, and every arbiter has one
priority mark. A k-induction proves a bound only at the parameters it runs
with, so the formulas are proved at the five points above.

With the bound of a held result one cycle lower (tried at ``N`` = 2 and
``H`` = 30), or the refusal bound one cycle lower (at all five points), the
induction fails on that bound, so the helper admits no slack. That is not a proof that the figures are reached. The proofs were
checked against these faults in scratch copies of the RTL:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault
     - Result
   * - the output register always prefers the bypass queue
       (``prefer_bypass_q`` held at 1)
     - ``tag_engine-time`` and ``tag_engine-time_inv`` fail in the induction
       on ``helper_time_budget``. BMC of the same copy at ``H`` = 0 without
       the helper finds ``context_in_time`` failing at step 33,
       where results that need no read keep a context from the output
   * - the intake takes a result that needs a read only when every
       context is free
     - ``tag_engine-time`` fails in the induction on ``refusal_in_time``
   * - a context whose discarded read returns stays waiting instead of
       starting again
     - ``tag_engine-time_inv`` fails in the induction, and BMC finds a
       context waiting with no read in flight (``helper_flow_reads``) at
       step 9, after which it would never finish. ``tag_engine-time``
       passes on the same copy, because without operations no read is
       discarded

``tag_engine-passthrough`` shows that every offered fill carries every
field of the walk result it came from unchanged (permissions with their D
bits, store fault, page, leaf size, PBMT, guest page, address space, slice,
miss entry, core and address) with four exceptions. Its size may be smaller,
its tag attributes are joined, a result without a fault may get an access
fault after the leaf, and its epoch is not compared, because the stale
attribute proof covers it. The property module
``formal/alp_tag_pass_props.sv`` keeps a copy of every result taken beside
the context or bypass slot that holds it and moves it with the result to the
output register. Its invariant ``helper_pass_copies`` states that every held
result still matches its copy. The harness leaves memory, the result port and
the invalidation channel free under the channel rules. It is a k-induction of
depth 3 (smtbmc with Bitwuzla) that took 10 s of wall time in the same run.
The proof was checked against two faults in scratch copies of the RTL:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault
     - Result
   * - a bypassed result leaves with its first-stage D bit set
     - the induction fails on ``helper_pass_copies``, and BMC without the
       helper finds ``pass_unchanged`` failing at step 4
   * - the output register takes the bypass slot at the tail instead of
       the head
     - the induction fails on ``pass_unchanged``, and BMC finds it failing
       at step 4

Both properties run in the tag engine testbench through
``formal/sim/tag_engine_sva.f``, where ``formal/sim/tests.list`` runs the
random test with eight and with two contexts, the epoch test and the bypass
test. The testbench's memory and result port stall at random, so the time
bounds there are 65,535 cycles unless ``ALP_TAG_CONTEXT_BOUND``,
``ALP_TAG_BYPASS_BOUND`` or ``ALP_TAG_REFUSAL_BOUND`` sets them. The small
random test fails on ``alp_tag_context_in_time`` with a bound of 5 and on
``alp_tag_refusal_in_time`` with a bound of 2, and both faults above make the random
test fail on ``alp_tag_pass_unchanged`` once the testbench's own check is
kept from stopping the run first.

Slice fills
-----------

Every miss that a slice pops from a request link must be answered by
exactly one fill on the fill link of that core that names its miss entry.
A miss passes the pipeline stages S2 and S3, where it is answered if it
hits, and S4, where it joins a miss entry or is parked. A joined miss is
answered when the walk of its entry has been checked, installed and sent,
and a parked miss is tried again from S1.

The harness ``alp_l2_slice_fv`` runs one slice with four sets, two miss
entries and two superpage entries. It follows a watched pair of misses (any
cores, any L1 miss entries, different from each other). Each request-link
buffer holds one miss, and an L1 sends a miss entry again only after its
fill. The walk side refuses a walk request in a cycle only if it has
refused it in at most ``R`` cycles before (``WalkRefusal``), which is how
``refusal_in_bound`` counts a refusal. ``R`` is 0 unless a task sets it, so
that every request is taken within two cycles. It answers each request
once, with a result for the page and context that was walked, with D set in
both stages and with any size, permissions, fault and low physical page
bits. It presents the result within ``W`` + 2 cycles of taking the request,
or later only while its result port holds another result that the slice has
not taken (``WalkLatency``, ``W`` = 2 unless a task sets it). The fill links
are always ready unless a task sets ``FillStall`` (``S``), and then each
link takes an offered fill within ``S`` cycles. Shared IDs are on or off for
the whole run, and invalidations are off. In ``slice-dirty`` the D
bits and the store fault of a result are free as well, and so are the
privilege, SUM and VS-stage SUM of every miss, so that stores of different
rights meet on one page. A result of a store walk must fault, carry a store
fault, refuse the store, or have D set in every stage that its regime uses,
checked with the privilege and SUM of the walk request. This is the rule
that ``walk_store-dirty`` proves on the walk scheduler. The cover task
``slice_epoch-rights_reach`` (Yices, 20 steps, 57 s, not part of ``make
formal``) runs the harness of ``slice-dirty`` and reaches a watched store
that waits on the walk of a store with another privilege or SUM at step 8.
In simulation ``alp_l2_slice_store_dirty`` checks every store miss with its
own privilege and SUM, and ``formal_sva_slice_store_priv`` runs it in the
slice test in which stores of different privilege and SUM meet on one page.
With a scratch copy of the RTL that merges a store into any store walk of
its page, it fails there, and so do the test's own checks.

The tasks whose names end in ``_inv`` turn invalidations on. The harness
then drives the channel by the rules that ``shootdown-channel`` proves: one
operation at a time, numbered one past the epoch counter, held through the
acknowledgment and for any time after it, and the counter moves when the
operation leaves. Operations are of every kind, with the page and ASID bits
that the links use, one free VMID bit, and tag-policy ranges over the two
low host page bits or the full range. A walk result carries the epoch of its
walk request, the epoch counter, or the number of the operation in progress,
so the receipt check can drop it and a held result can be marked stale. The
channel rules are proved on the shootdown controller
(``shootdown-channel``). The rule on result epochs is not proved on the walk
scheduler, and epochs between that of the walk request and the counter are
not drawn.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Proof
     - What it shows
     - Engine, depth and time
   * - ``slice-safety``
     - A fill names a watched miss only while the slice owes it one, so no
       miss gets two fills.
     - k-induction (Bitwuzla), unbounded, 90 to 130 s
   * - ``slice-merge``
     - A watched miss that joined a miss entry is filled with that entry's
       walk result for its own page, and two watched misses that joined one
       entry get the same fill (see "Merged misses").
     - k-induction (Bitwuzla), unbounded, 90 to 150 s
   * - ``slice-bound``
     - The walk fill finishes every result within 12 cycles, every miss
       entry is freed within 40 cycles of its allocation, and a watched
       miss that is not parked is filled within 44 cycles of its pop.
     - k-induction (Bitwuzla), unbounded, 90 to 190 s
   * - ``slice-dirty``
     - A fill that names a watched store miss faults, carries a store
       fault, refuses the store, or has D set in every stage that its
       regime uses, checked with the privilege and SUM of that miss.
     - k-induction (Bitwuzla), unbounded, 225 s (110 s of CPU time) beside
       one other proof at a load average near 40
   * - ``slice-link``
     - A miss that waits in a request-link buffer is popped within 16
       cycles, counted while no miss is parked or being retried.
     - k-induction (Bitwuzla), k = 17, unbounded, 95 s
   * - ``slice-park``
     - The invariants and order of the parked queue below. The head is
       popped within 52 cycles, a parked miss is never passed by a miss
       popped later, and every watched miss, parked or not, is filled within
       463 cycles of its pop.
     - k-induction (Bitwuzla), k = 9, unbounded, 86 to 220 s
   * - ``slice-merge_inv``
     - ``slice-merge`` with invalidations on, so with walk results that the
       receipt check drops, or that an operation marks stale during their
       install, and that are walked again.
     - k-induction (Bitwuzla), unbounded, 238 s
   * - ``slice-bound_inv``
     - The three bounds of ``slice-bound`` with invalidations on, each
       counted from the later of its own start and the last cycle in which
       an operation was on the channel, and for a miss entry and the misses
       that joined it also from the entry's last re-walk. A walk that was
       loaded while no operation was on the channel is never walked again.
     - k-induction (Bitwuzla), unbounded, 275 s
   * - ``slice-link_inv``
     - ``slice-link`` with invalidations on, counted while no miss is parked
       or being retried and no operation is on the channel.
     - k-induction (Bitwuzla), k = 17, unbounded, 118 s
   * - ``slice-bound_stall``
     - The three bounds of ``slice-bound`` with fill links that hold an
       offered fill for up to 6 cycles (see "Stalled fill links and walk
       time").
     - k-induction (Bitwuzla), unbounded, 113 s
   * - ``slice-bound_walk2``, ``slice-bound_walk15``
     - The same with a walk side that presents its result within the walk
       bound of 2,279 or 3,813 cycles plus two.
     - k-induction (Bitwuzla), unbounded, 168 s and 148 s
   * - ``slice-link_stall``
     - ``slice-link`` with fill links that hold an offered fill for up to 6
       cycles. The miss is popped within 34 cycles.
     - k-induction (Bitwuzla), k = 35, unbounded, 442 to 810 s
   * - ``slice-bound_refuse2``, ``slice-bound_refuse15``
     - The bounds of ``slice-bound_walk2`` and ``slice-bound_walk15`` with a
       walk side that also refuses a request for up to ``R`` = 1,139 or
       1,906 cycles (see "Stalled fill links and walk time").
     - k-induction (Bitwuzla), unbounded, 75 s and 68 s
   * - ``slice-retry_walk2``, ``slice-retry_walk15``, ``slice-retry_refuse2``,
       ``slice-retry_refuse15``
     - ``retry_pop_in_time`` with fill links that hold an offered fill for up
       to 6 cycles, a walk time of 2,279 or 3,813 cycles, and no refusals
       or refusals of up to 1,139 or 1,906 cycles. The head is popped within
       26 cycles of its offer.
     - k-induction (Bitwuzla), k = 27, unbounded, 375 to 419 s
   * - ``slice-park_walk2``, ``slice-park_walk15``, ``slice-park_refuse2``,
       ``slice-park_refuse15``
     - ``slice-park`` in the same four settings, with ``retry_pop_in_time``
       taken from the matching ``slice-retry`` task (see "Parked misses").
     - k-induction (Bitwuzla), k = 9, unbounded, 123 to 174 s

All slice tasks of ``make formal`` were run again on the present design
and harness, two at a time at a load average of 20 to 40 on eight cores.
Their wall times were 55 s (``slice-safety``), 57 s (``slice-merge``), 89 s
(``slice-bound``), 81 s (``slice-dirty``, before its privilege and SUM
were freed), 62 s (``slice-link``), 109 s
(``slice-park``), 78 s (``slice-merge_inv``), 120 s (``slice-bound_inv``),
115 s (``slice-link_inv``), 82 s (``slice-bound_stall``), 77 s
(``slice-bound_walk2``), 69 s (``slice-bound_walk15``) and 469 s
(``slice-link_stall``). The times of the refusal, retry and parked-queue
tasks are those of the table above. ``slice-whole`` and the cover tasks were
not run again.

The proofs use k-induction with k = 4, except ``slice-link`` and
``slice-link_inv``, which need k = 17, the ``slice-park`` tasks, which need
k = 9, and the ``slice-retry`` tasks, which need k = 27, because their wait
counters have no helper invariant. The ``slice-park`` tasks that take the
retry wait as an assumption still fail at k = 4, in the induction at
``order_helper_ahead``, and pass at k = 9. The two link
tasks leave out the invariants of the watched misses and the unparked-miss
bounds, which the pop bound does not need. With them the base case of
``slice-link_inv`` did not reach 17 cycles within 900 s, neither with
Bitwuzla (step 14, while the inductive step passed in 532 s) nor with Yices
(step 15, with the inductive step unfinished), and ABC ``pdr`` did not
finish either. Without them the model is smaller, and both link tasks end
within about two minutes. The induction rests
on helper invariants that place each watched miss in exactly one of the
stages, the parked queue, the waiter masks of the valid entries (less the
cores that the walk fill has already answered) and the fill queues while it
is owed a fill, and in none otherwise. For ``slice-dirty`` a watched store
miss waits only on store entries of its regime whose walk serves it: for
either value of the leaf's U bit, the leaf allows the watched store only
where it allows the store that opened the entry. The harness evaluates this
from the U check alone, apart from the design's store classes. The result
and the walk fill of a store entry are ready for the store that opened the
entry, the queued fills that name the watched store are ready for the
watched store, and every copy of the watched miss in S2 to S4 and in the
parked queue carries its context. Each valid miss entry
is in exactly one step of its walk (pending, walk register, walk taken,
result register, walk fill), and each step has a time bound in cycles since
the entry was allocated.

The bound of 44 cycles is the sum of its parts. A miss is in S2, S3 and S4
in its first three cycles after the pop. A miss that hits in S3 is filled
by its fifth cycle, because the fill queue holds at most three fills and
drains one a cycle. A miss that joins an entry in S4 is sent before the
entry is freed, which is within 40 cycles of the allocation and so within
40 cycles of the join, and a walk fill is only placed in an empty queue,
so it leaves in the next cycle.

The cover task ``slice-reach`` (20 cycles, 145 s) reaches a watched miss
filled after a walk at step 13, a merge of misses of both cores with both
fills at step 14, and a parked miss that joins an entry later at step 17.

Changes to scratch copies of the RTL and the harness show that the proofs
can fail:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Change
     - Result
   * - a merge sets the waiter bit in the other miss entry
     - ``merge_same_walk`` fails at step 13 (BMC)
   * - the walk fill sends the result on its input instead of the one it
       holds
     - ``merge_same_walk`` fails at step 13, and with it removed
       ``merge_same_fill`` fails at step 14 (BMC)
   * - the walk fill never marks a core as sent
     - ``fill_expected`` fails at step 14 (BMC)
   * - the walk fill waits in the install read while the low page bit
       of the result is set
     - ``hold_steps_in_time`` fails at step 12 (BMC)
   * - the harness bound of an unparked miss is cut to 10 cycles
     - ``unparked_fill_in_time`` fails at step 14 (BMC)
   * - a store hit is used even when the entry needs D set
     - ``store_fill_dirty`` fails (induction)
   * - the harness drops the assumption on store walk results
     - ``helper_store_result`` fails (induction)
   * - a store merges into any store miss entry of its page, whatever the
       privilege and SUM of the two stores
     - ``slice-dirty`` fails in the induction at ``helper_store_match``,
       and a BMC run of its harness without the helper invariants fails
       ``store_fill_dirty`` at step 16
   * - lookups of core 1 wait while miss entry 0 is valid, with the link
       bound cut to 6 cycles
     - ``link_pop_in_time`` fails at step 12 (BMC), while the design
       passes the same check to 13 cycles. With the bound of 16 cycles,
       ``slice-link`` fails in the induction at ``link_pop_in_time``.
   * - a parked miss is retried only when no link offers a lookup
     - ``slice-park`` fails in the induction at ``retry_pop_in_time``
   * - a new miss allocates while more entries are free than misses are
       parked or retried, with ``park_reserved`` taken out
     - ``slice-park`` fails in the induction at ``order_not_passed``
   * - a parked miss is offered for a retry while as many entries are free
       as retries are in flight
     - ``slice-park`` fails in the induction at ``retry_reserved``
   * - a parked miss is retried only when no link offers a lookup, with
       ``retry_pop_in_time`` taken out
     - ``slice-park`` fails in the induction at ``order_head_in_time``
   * - the harness bound of every miss is cut by one head wait, to 411
       cycles
     - ``slice-park`` fails in the induction at ``order_fill_in_time``
   * - the receipt check also drops a result as new as the newest history
       entry
     - ``slice-bound_inv`` fails in the induction at
       ``fresh_not_rewalked``
   * - the walk fill sends a result that an operation marked stale during
       its install, and the entry also walks again
     - ``slice-merge_inv`` fails in the induction at ``helper_entry_step``
       and ``helper_entry_open``
   * - lookups of core 1 wait while the slice history holds an operation
     - ``slice-link_inv`` fails in the induction at ``link_pop_in_time``
   * - the walk fill places its answer in the fill queue only in a cycle in
       which the fill link is ready
     - ``slice-bound_stall``, ``slice-bound_walk2``,
       ``slice-bound_walk15`` and ``slice-link_stall`` fail in the
       induction at ``hold_steps_in_time`` (the base cases of the first
       three, 4 cycles deep, pass). With links that are always ready the
       fault has no effect.
   * - a pending walk is loaded only into an empty walk register, one cycle
       after the request ahead of it was taken
     - ``slice-bound_refuse2`` fails in the induction at
       ``entry_steps_in_time`` (its base case, 4 cycles deep, passes)
   * - a parked miss is offered for a retry only while the fill queue of
       its core is empty
     - ``slice-retry_walk2`` fails in the induction at
       ``retry_pop_in_time`` (its base case, 27 cycles deep, passes)
   * - the harness bound of every miss is cut by one head wait, to 37,271
       cycles at ``R`` = 1,139
     - ``slice-park_refuse2`` fails in the induction at
       ``order_fill_in_time``

Parked misses
~~~~~~~~~~~~~

A miss that can neither merge nor allocate in S4 is parked in a ring of
eight slots, in the order in which misses reach S4, which is the order of
their pops. A new miss takes an entry only while no miss is parked or
retried. The head of the ring is retried, ahead of new lookups, only while
more entries are free than retries are in S2 to S4, so every retry finds an
entry held for it, merges, allocates or hits, and never parks again.
``slice-park`` proves these invariants of the ring, with the helpers of
``slice-bound``:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``helper_park_count``
     - The parked misses and the lookups in S2 to S4 number at most eight,
       and the tail is the head plus the count. New lookups wait while eight
       are held.
   * - ``retry_reserved``
     - At least as many entries are free as retries are in S2 to S4, so a
       retry always merges, allocates or hits.
   * - ``park_reserved``
     - A miss that is not a retry allocates only while no miss is parked or
       retried.
   * - ``retry_pop_in_time``
     - Once the ring offers its head for a retry, the head is popped within
       8 cycles. Only an install request, its write slot, a full fill queue
       of the head's core or a walk fill waiting to send to that core holds
       it back.
   * - ``order_head_in_time``
     - The head is popped within 52 cycles of becoming the head. The helper
       ``order_helper_head`` states why: every valid entry was allocated at
       most three cycles after the head became the head (by a retry that
       was then in S2 to S4), so an entry frees within 43 cycles, and from
       then on the head is offered and popped within 8.
   * - ``order_not_passed``
     - While the watched miss is parked or retried, no miss popped after it
       allocates. The helpers ``order_helper_ahead`` and
       ``order_helper_self`` state that the misses ahead of it in the ring,
       and the retries in S2 to S4 while it waits, were popped before it.
   * - ``order_fill_in_time``
     - The watched miss, parked or not, is filled within 463 cycles of its
       pop. The helper ``order_helper_wait`` bounds its age in the ring by
       3 + (7 - p) x 52 cycles plus the wait of the current head, with p
       misses ahead of it, and ``order_helper_steps`` lets it move after
       each pop or retry as an unparked miss does.

The bound of 463 cycles is 3 + 8 x 52 + 44: three cycles to reach the ring,
at most one head wait of 52 cycles for each of the seven misses ahead of it
and for itself, and the 44 cycles of an unparked miss, counted from its
retry. A head wait is the entry bound E of ``slice-bound`` (40 cycles),
three cycles for a retry that was in S2 to S4 when the head became the
head, and the retry wait of 8 cycles plus one. The harness writes these
bounds as functions of the fill-link stall ``S``, the walk time ``W`` and the
walk refusal ``R`` of "Slice fills". A stalled link holds a retry back while
the fill queue of its core drains, so the retry wait becomes 8 + 3 x ``S``
cycles and a head wait E + 12 + 3 x ``S``. Every miss, parked or not, is
then filled within 3 + 8 x (E + 12 + 3 x ``S``) + E + 4 + ``S`` cycles of
its pop, which is 445 + 9 x ``W`` + 79 x ``S`` + 18 x ``R`` with the entry bound
E = 38 + ``W`` + 6 x ``S`` + 2 x ``R``. The points at which this is proved are
listed in "Stalled fill links and walk time".

The retry wait counter has no helper invariant, so an induction that
contains it must run past its bound. With stalled links that is k = 27,
and the base case of the whole parked-queue proof at that depth was still
at step 15 after 14 minutes, at a load average near 30. The tasks with
stalled links therefore split the proof. The ``slice-retry`` tasks prove
``retry_pop_in_time`` alone at k = 27, leaving out the watched-miss
invariants as the link tasks do, and the ``slice-park`` task of the same
setting takes it as an assumption and proves the rest at k = 9. Both tasks
read the same harness with the same parameters, so the assumption is an
invariant of the same model, proved in the other task.

While a miss is parked, a new miss on a request link waits for a place in
the ring, and retries go ahead of it. The slice's round-robin pointer rests
on the first waiting link and moves past it only when that link is popped.
While a miss is parked or retried, only the link at the pointer can be
popped, even in cycles in which its own core cannot take a lookup (its fill
queue is full or the walk fill is sending to it), and the other links wait
behind it. Without this rule the link behind it would take the place that
frees while it is held back, and that could happen at every freed place.
While no miss is parked or retried, the pick skips a held-back link as
before, so that a stalled fill link slows only its own core
(``slice_link_space``).

A park place can be missing only while misses are parked, so while the link
at the pointer waits for one no other lookup enters S1, and the number of
held places only falls. If none is
free, one frees within a head wait and the three stages of the retry that the
head starts. From then on the link waits only for its fill space and an S1
slot. The other link can be popped meanwhile only in cycles without parked
misses, and the pointer stays. A link that is not at the pointer waits for
at most the whole pick of the other link. With the head wait H (``order_head_in_time``) and a wait of
at most D cycles for fill space and a slot, the pop bound of a request link
in every cycle, parked or not, is

   P = 2 x (H + 3 + D) + 1

cycles. With N links the same argument gives N x (H + 4 + D) - 1 cycles,
because each other link is popped at most once before the waiting one, but
the proofs run with two links only. ``slice-link_any`` proves P = 135 at
``S`` = 0, ``W`` = 2 and ``R`` = 0, with H = 52 and D = 12, by k-induction
(Yices, depth 15, 33 s of wall time at a load average near 15) over these
helper invariants:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``link_helper_place``
     - While no park place is free, the link at the pointer has waited no
       longer than the head (``head_age_q``), or than H to H + 2 cycles while
       the retry that the head started is in S2 to S4. Once a place is free,
       it stays free until the link is popped, and the wait is at most
       H + 3 cycles plus the cycles since then.
   * - ``link_ready_in_time``
     - The link at the pointer is popped within D cycles of the first cycle
       with a free place. This part has no helper, so the task runs past
       the bound.
   * - ``link_pick_in_time``
     - The link at the pointer is popped within H + 3 + D cycles.
   * - ``link_helper_order``
     - A waiting link that is not at the pointer started waiting no earlier
       than the link at the pointer, and a link at the pointer waited at most
       one whole pick before it got there.
   * - ``link_passed_once``
     - While a link waits, the other link is popped at most once in a cycle
       with a miss parked or retried, and after that pop the waiting link
       holds the pointer.
   * - ``link_any_pop_in_time``
     - A waiting link is popped within P cycles.

The task takes as assumptions the properties that ``slice-bound`` and
``slice-park`` prove at the same parameters, the head wait
``order_head_in_time`` among them, and leaves out the watched-miss
invariants as the link tasks do. Invalidations are off.

With stalled fill links the link at the pointer also waits for the fills of
its own core. Its parked misses are retried ahead of its new lookup, hit one
after another and keep its fill queue full, each for up to ``S`` + 1 cycles.
Because the link is held, its core sends nothing new while it waits, and it
can only wait for the fills that the slice already owes it: those in its fill
queue, its lookups in S2 to S4, its parked misses and the miss entries that
have not yet sent to it. These number at most 3 + 8 + 2 = 13. The harness
splits the ready wait (the cycles with a free place) into quiet cycles, in
which no fill is offered to the core, and cycles in which a fill is offered
and either stalls or is taken. A run of quiet cycles ends when a fill is
offered, and a new run can start only after a taken fill empties the queue,
so there is at most one run before each taken fill and one after the last.
With runs shorter than Q = 12 + 3 x ``S`` cycles the wait for fill space and
an S1 slot is

   D = (Q - 1) x 14 + 13 x (``S`` + 1) + ``S`` + 1

cycles, 504 at ``S`` = 6. Without stalls D stays at 12 and the helpers below
are not generated. The target bounds at ``S`` = 6 are then P = 1,227 at
``W`` = 2 and ``R`` = 0 (``slice-link_any_stall``), 5,781 for ``_walk2``, 8,849
for ``_walk15``, 10,337 for ``_refuse2`` and 16,473 for ``_refuse15``, with the
walk and refusal figures of the other slice tasks. The tasks add these helper
invariants:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``link_helper_owed``
     - The fills taken by the core at the pointer during its ready wait and
       the fills still owed to it number at most 13.
   * - ``link_helper_drain``
     - The quiet and taken cycles of the ready wait are no more than its
       length, and its length is at most the quiet cycles plus ``S`` + 1 for
       each taken fill plus the stall of the offered fill.
   * - ``link_helper_runs``
     - The runs of quiet cycles number at most one more than the taken
       fills, and every finished run was shorter than Q.
   * - ``link_quiet_in_time``
     - The current run of quiet cycles is shorter than Q. This part has no
       helper, so the task runs past the bound (depth 33).

``link_ready_in_time`` follows from these. The tasks run by k-induction at
depth 33 (Yices), with these results:

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Task
     - P (cycles)
     - Result
   * - ``slice-link_any_stall``
     - 1,227
     - Proved in 661 s of wall time, at a load average falling from 30
       to 1.
   * - ``slice-link_any_walk2``
     - 5,781
     - Proved in 658 s of wall time, at a load average falling from 30
       to 3.
   * - ``slice-link_any_walk15``, ``_refuse2``, ``_refuse15``
     - 8,849, 10,337, 16,473
     - Not run with these helpers.

Neither task is part of ``make formal``, because each takes more than ten
minutes under load. Run them with ``sby -f slice.sby link_any_stall`` (or
``link_any_walk2``) in the formal directory after you change the slice or its
harness.

A scratch copy of the RTL with the pick of the design before this rule (the
first link at or above the pointer that can take a lookup, in every cycle)
fails
``slice-link_any`` in the base case at ``link_helper_order`` at step 12, and
with the other helper invariants removed at ``link_passed_once`` at step 13.
A copy in which only the pick is changed to the first ready link in every
cycle, with the pointer rule kept, fails ``slice-link_any_stall`` (without
the tie of runs to quiet cycles) in the base case at ``link_helper_place``
at step 13.
With the harness bound P cut to 12 cycles, ``slice-link_any`` fails in the
induction at ``link_any_pop_in_time`` (its base case, 15 cycles deep,
passes).

In simulation ``alp_l2_slice_link_any_pop_in_time`` and
``alp_l2_slice_link_passed_once`` are bound into the slice with the other
link properties. ``formal_sva_slice_link_starve`` runs them at P = 135 in the
unit test ``slice_link_starve`` with fill links that never stall, and the
other tests that bind the slice link properties check the pick order. The scratch copy
with the old pick fails ``alp_l2_slice_link_passed_once`` in
``formal_sva_slice_link_random`` and ``formal_sva_slice_link_starve``, and
``slice_link_starve`` fails its own check that no link is popped twice while
another waits. The target miss of that test waited at most 7 cycles with the
old pick and 8 with the new one, so the test does not show the long wait of
the old pick, which needs a lost place at each of several freed places.

The cover task ``slice-overtake`` asks for a parked miss that is parked
again after a miss popped later than it has taken an entry. It is not
reached within 22 cycles, and ``order_not_passed`` proves that it is never
reached. A parked miss that could merge into an entry opened after it
parked waits for its turn like any other, which costs some walk throughput
(see Known issues).

The task ``slice-whole`` checks the watched miss, parked or not, against a
bound of 36 cycles by BMC to 46 cycles. It does not get past frame 42
within ten minutes, so it is not part of ``make formal``.

Pending pick
~~~~~~~~~~~~

A miss entry whose walk request cannot go straight to the walk register is
marked pending, as is an entry that must walk again. The walk register takes
pending entries round robin, starting after the entry it loaded last.
``l2_miss-fair`` proves on the miss entry unit (``alp_l2_miss``) at its eight
entries that a pending entry is loaded before an eighth load of another
entry, so it waits for at most seven. The ``l2_miss-time`` tasks add the
walk side's refusal rule of "Slice fills" (a walk request refused for at
most ``R`` + 1 cycles in a row) and prove that an entry stays pending for at
most 8 x (``R`` + 2) - 1 cycles. The worst case has the register holding
the entry's own last request, refused once already, while the seven others
are pending ahead of it. The load figure is tight, and so is the cycle
figure at ``R`` = 1, the only value at which that was checked.

.. list-table::
   :header-rows: 1
   :widths: 28 14 30 14 14

   * - Task
     - ``R``
     - Bound
     - Engine
     - Time
   * - ``l2_miss-fair``
     - free
     - 7 loads of other entries
     - k-induction, depth 2
     - 2 to 5 s
   * - ``l2_miss-fair_pdr``
     - free
     - 7 loads of other entries
     - PDR
     - 5 to 9 s
   * - ``l2_miss-time``
     - 0
     - 15 cycles pending
     - k-induction, depth 2
     - 3 to 5 s
   * - ``l2_miss-time_refuse2``
     - 1,139
     - 9,127 cycles pending
     - k-induction, depth 2
     - 16 to 21 s
   * - ``l2_miss-time_refuse15``
     - 1,906
     - 15,263 cycles pending
     - k-induction, depth 2
     - 11 to 30 s

The k-inductions use Bitwuzla. The times are wall times of two runs, one
task at a time at load averages near 28 and 21 on eight cores. ``R`` =
1,139 and 1,906 are the walk scheduler's refusal bounds at ``N`` = 2 and
``N`` = 15.
``l2_miss-fair_pdr`` runs ABC ``pdr`` without the helpers, as a check on
them.

The harness (``formal/alp_l2_miss_fv.sv``) drives the unit's inputs freely
under the rules that the unit asserts of the slice: a merge names a valid
open entry and never the entry freed in the same cycle, a close names an
open entry, a free names a closed entry that is not pending, a re-walk
names an open entry that is not pending, a retry always finds an entry held
for it, and the parked ring stays within its eight slots. Only the fields
of a miss that steer the entries are driven (core, miss ID and access), and
the S3 compare inputs are tied off. The induction needs these invariants:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``helper_pointer``
     - a pending entry has seen no more loads of other entries than seven
       less the entries between the last loaded entry and it, and an entry
       that is not pending has no count
   * - ``helper_wait``
     - a pending entry's wait so far, plus the refusals still allowed to the
       walk register, plus ``R`` + 2 for each entry between the last loaded
       entry and it, is at most 8 x (``R`` + 2) - 2. The walk register holds
       a refused request whenever refusals are counted, and holds the
       entry's own request only after refusing it at least once

Tightness was shown by ABC ``pdr`` without the helpers on scratch copies of
the property module: a bound of six loads fails at step 23, and at ``R`` =
1 a wait one cycle shorter than the bound fails at step 41.

The proofs were checked against the lowest-first pick that the unit used
before, put into a scratch copy of the RTL. ``l2_miss-fair`` and
``l2_miss-time`` fail at ``helper_pointer`` in the induction,
``l2_miss-fair_pdr`` finds ``pending_fair`` failing at step 25, and PDR at
``R`` = 1 finds ``pending_in_time`` failing at step 53.

The file list ``formal/sim/l2_miss_sva.f`` binds the property module into
the slice testbench. With ``ALP_L2_MISS_WALK_REFUSAL`` defined it also
checks the cycle bound, and the slice link properties then check that the
testbench keeps the refusal rule at the same ``R``. The results were these:

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16 16

   * - Test
     - ``R``
     - Pending loads
     - Most other loads
     - Longest wait
   * - ``formal_sva_l2_miss_pending_fair``
     - not checked
     - 2,110
     - 6
     -
   * - ``formal_sva_l2_miss_pending_fair_2cores``
     - not checked
     - 1,915
     - 6
     -
   * - ``formal_sva_l2_miss_refuse_pending_fair``
     - 1,139
     - 2,110
     - 6
     - 341 cycles
   * - ``formal_sva_l2_miss_refuse_random``
     - 1,139
     - 285
     - 3
     - 5 cycles

With the lowest-first pick, ``formal_sva_l2_miss_refuse_pending_fair`` fails
on ``alp_l2_miss_pending_fair_bound`` (a pending entry passed by up to eight
loads), but the wait of 5,995 cycles stays within the bound of 9,127, so the
simulation form of the cycle bound was not seen to fail.

Bounds under invalidations
~~~~~~~~~~~~~~~~~~~~~~~~~~

With invalidations on, the receipt check can drop a walk result, an
operation can mark a held result stale during its install, and the entry
then walks again. Sweep reads also take S1 slots ahead of lookups. No bound
holds while overlapping operations keep arriving, so ``slice-bound_inv`` and
``slice-link_inv`` count from the last cycle in which an operation was on
the channel. An operation leaves the channel when every target has
acknowledged it, so this is the cycle in which the last operation completed.
The counts restart while an operation is on the channel, and a miss entry's
count and the count of every miss that joined it also restart when the entry
walks again.

A walk that is loaded into the walk register while no operation is on the
channel carries the epoch counter, and no history entry is newer, so
``fresh_not_rewalked`` shows that it is never walked again. After the last
operation each entry therefore walks again at most once. Its first walk
ends within 40 cycles of that operation, and the second within 40 cycles
of the re-walk, so a miss that is never parked is filled within
40 + 44 = 84 cycles of the later of its pop and the completion of the last
operation. This sum is derived from the proved bounds and is not asserted.
The helper invariants add that acknowledged operations sit in the history
newest first, one epoch apart, that a walk loaded since the last operation
carries the epoch counter in the walk register, at the walk side, in the
result register and in the walk fill, and that a dropped result recorded
for an entry still covers the entry's page.

Stalled fill links and walk time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bounds of ``slice-bound`` grow with the time that the walk side takes to
answer, with the time for which it refuses a request, and with stalls on
the fill links. The harness takes all three as parameters (``W``, ``R`` and
``S`` in "Slice fills"), and the bounds and the helper invariants that carry
them are written as functions of them:

.. list-table::
   :header-rows: 1
   :widths: 36 22 42

   * - Bound
     - Cycles
     - Where the terms come from
   * - walk fill holds a result (``hold_in_time``)
     - 12 + 3 x ``S``
     - the walk fill places its answer only in an empty fill queue, and a
       queue of three fills drains in 3 x (``S`` + 1) cycles
   * - miss entry, allocation to free (``entry_in_time``)
     - 38 + ``W`` + 6 x ``S`` + 2 x ``R``
     - the walk, the wait for the walk fill while it holds the other
       entry's result, and the entry's own hold. A request can wait in
       the walk register behind the other entry's refused request and then
       be refused itself.
   * - miss that is never parked, pop to fill (``unparked_fill_in_time``)
     - 42 + ``W`` + 7 x ``S`` + 2 x ``R``
     - three cycles to S4, the entry bound, and up to ``S`` cycles for the
       link to take the fill
   * - offered head of the parked queue, offer to retry
       (``retry_pop_in_time``)
     - 8 + 3 x ``S``
     - the walk fill's install slots, and the drain of the fill queue of
       the head's core
   * - every miss, pop to fill (``order_fill_in_time``)
     - 445 + 9 x ``W`` + 79 x ``S`` + 18 x ``R``
     - see "Parked misses"

At ``W`` = 2, ``S`` = 0 and ``R`` = 0 these are the 12, 40, 44, 8 and 463
cycles of ``slice-bound`` and ``slice-park``. The helper invariants that
change count the cycles left before a queued fill leaves as ``S`` + 1 for
each fill ahead of it and its own, less the cycles for which the link has
already held the head back. This applies to the drain of a core's queue
while the walk fill waits to send to it, and to the place of a watched hit
in its queue, first sent or retried. The step bounds of a miss entry grow by
``W`` and 2 x ``R``. With ``R`` above 0 the age of a pending entry is less
than the refusal count of the request ahead of it in the walk register, and
the age of a request in the walk register is at most 6 + ``R`` plus its own
refusal count. A k-induction proves a bound only at the
parameters it runs with, so the formulas are proved at the points below and
not for other values.

.. list-table::
   :header-rows: 1
   :widths: 22 7 9 9 25 10 18

   * - Task
     - ``S``
     - ``W``
     - ``R``
     - Hold, entry and fill bounds
     - Depth
     - Time
   * - ``slice-bound``
     - 0
     - 2
     - 0
     - 12, 40, 44
     - k = 4
     - see "Slice fills"
   * - ``slice-bound_stall``
     - 6
     - 2
     - 0
     - 30, 76, 86
     - k = 4
     - 113 s
   * - ``slice-bound_walk2``
     - 6
     - 2,279
     - 0
     - 30, 2,353, 2,363
     - k = 4
     - 168 s
   * - ``slice-bound_walk15``
     - 6
     - 3,813
     - 0
     - 30, 3,887, 3,897
     - k = 4
     - 148 s
   * - ``slice-bound_refuse2``
     - 6
     - 2,279
     - 1,139
     - 30, 4,631, 4,641
     - k = 4
     - 75 s
   * - ``slice-bound_refuse15``
     - 6
     - 3,813
     - 1,906
     - 30, 7,699, 7,709
     - k = 4
     - 68 s
   * - ``slice-bound_tag2``
     - 6
     - 89,664
     - 44,579
     - 30, 178,896, 178,906
     - k = 4
     - 69 s
   * - ``slice-bound_tag15``
     - 6
     - 116,288
     - 57,826
     - 30, 232,014, 232,024
     - k = 4
     - 93 s

The parked-queue bounds are proved at these points, each by a
``slice-retry`` task and a ``slice-park`` task of the same suffix:

.. list-table::
   :header-rows: 1
   :widths: 22 7 9 9 25 28

   * - Tasks
     - ``S``
     - ``W``
     - ``R``
     - Retry, head and every-miss bounds
     - Time (retry, park)
   * - ``slice-park``
     - 0
     - 2
     - 0
     - 8, 52, 463
     - see "Slice fills"
   * - ``_walk2``
     - 6
     - 2,279
     - 0
     - 26, 2,383, 21,430
     - 419 s, 174 s
   * - ``_walk15``
     - 6
     - 3,813
     - 0
     - 26, 3,917, 35,236
     - 401 s, 140 s
   * - ``_refuse2``
     - 6
     - 2,279
     - 1,139
     - 26, 4,661, 41,932
     - 383 s, 129 s
   * - ``_refuse15``
     - 6
     - 3,813
     - 1,906
     - 26, 7,729, 69,544
     - 375 s, 123 s
   * - ``_tag2``
     - 6
     - 89,664
     - 44,579
     - 26, 178,926, 1,610,317
     - 367 s, 214 s
   * - ``_tag15``
     - 6
     - 116,288
     - 57,826
     - 26, 232,044, 2,088,379
     - 482 s, 152 s

The times are wall times with one other proof beside each, at a load
average of 35 to 43 on eight cores for the tasks without refusals or a
parked queue and of 6 to 40 for the others. The ``_tag`` tasks ran one at a
time at a load average of 3 to 38. ``slice-retry_tag15`` took 1.7 GB
while its base case and induction ran together, one process of
``slice-retry_tag2`` took 1.1 GB, and the other four tasks stayed under
0.6 GB. The cover task
``slice-stall_reach`` (``S`` = 6, Yices, 24 cycles, 53 s, not part of
``make formal``) reaches a
watched miss whose fill the link took after holding it back for all six
cycles, at step 19, so the stall rule leaves such runs in the proofs.

The slice bound counts every cycle from the pop, and the front-end harness
counts only the cycles in which its fill buffer can take a fill. The
``F``-th of those cycles is never earlier than the ``F``-th cycle after the
pop, so the figures above can serve as the front end's ``F`` as they are.
The slice's fill-link ready is the credit of the link buffer at the
core, which comes back in the cycle after the front end takes a fill. The
front-end proofs hold a fill in the buffer for at most 5 cycles with four
waiting entries, and their link tasks prove that the link then lacks a
credit for at most ``S`` = 6 cycles in a row (see "Held fills"), so the two
harnesses meet at the credit. With invalidations on the front end proves
``S`` = 8. At the default sixteen waiting entries and four slices it proves
``S`` = 21, or 25 with invalidations on (see "Held fills with several
slices"), and no slice task has been run at those figures.

The slice's walk side is the walk scheduler followed by the tag engine. The
slice's walk request port is the request port of the scheduler, and its
result port is the result port of the engine, so ``W`` + 2 runs from the
cycle in which the scheduler takes a request to the first cycle in which the
engine offers its result, and ``R`` counts the cycles in which the scheduler
refuses the request. The slice takes one result at a time. The pieces come
from these proofs, all with invalidations off:

.. list-table::
   :header-rows: 1
   :widths: 36 11 11 42

   * - Piece
     - ``N`` = 2
     - ``N`` = 15
     - Proved by
   * - request taken by the scheduler to its result taken by the engine
     - 89,515
     - 116,113
     - ``result_in_bound`` of ``walk_bound-progress_stall_tag`` and
       ``walk_bound-latency_stall_tag``, with a result port that refuses an
       offered result for up to the engine's refusal bound
   * - result taken by the engine to its first offer to the slice
     - 151
     - 177
     - ``context_in_time`` of ``tag_engine-time`` and
       ``tag_engine-time_mem15``. A result that needs no table read is
       offered within 125 cycles (``bypass_in_time``).
   * - refusal of an offered result by the engine
     - 88
     - 114
     - ``refusal_in_time`` of the same two tag engine tasks
   * - refused cycles of a walk request before it is taken
     - 44,579
     - 57,826
     - ``refusal_in_bound`` of the two walk tasks, with the result port
       stalled as in the first row

The first two pieces meet at the engine's intake, which is one handshake at
the top level, so they add. ``W`` + 2 is 89,515 + 151 cycles at ``N`` = 2
and 116,113 + 177 at ``N`` = 15, which gives ``W`` = 89,664 and 116,288.
``R`` is the last row, ``B`` + 1 for Sv48 over Sv48x4 at one slice, which
the walk tasks count as the slice harness counts a refusal. The tasks
``slice-bound_tag2`` and ``slice-bound_tag15`` and the ``slice-retry`` and
``slice-park`` tasks with the suffixes ``_tag2`` and ``_tag15`` run the slice
at these figures with ``S`` = 6. The ``_walk`` and ``_refuse`` tasks take
``W`` and ``R`` from the scheduler with a result port that is always ready
(2,279 and 3,813 cycles, 1,139 and 1,906 cycles, from ``walk_bound-progress``
and ``walk_bound-latency``), so they leave out the tag engine.

These figures rest on a loop of assumptions. The tag engine tasks assume
that the slice holds an offered fill for at most ``H`` = 30 cycles, which
``hold_in_time`` proves in the slice tasks at ``S`` = 6. The walk tasks
assume the engine's refusal bound, and the slice tasks assume the walk
side's ``W`` and ``R``. Because each assumption bounds a wait that has
already begun, the loop can be closed by induction over cycles, but that
step is reasoning and is not proved. Every piece is proved at two walk
contexts, two tag contexts and one slice. With more slices the refusal
bound grows with the slice count (see "Walk bounds with stalled ports"),
and the memory-request stall of 6 cycles that the walk tasks assume is not
proved on the memory port (step 7 of "Chain from a lookup to its answer").

The ``_tag`` tasks prove the properties of the ``_refuse`` tasks at other
values, and they were checked against two changes in scratch copies. With
the RTL fault in which a pending walk is loaded only into an empty walk
register, ``slice-bound_tag2`` fails in the induction at
``entry_steps_in_time`` and ``helper_entry_step`` (its base case, 4 cycles
deep, passes). With the harness bound of every miss cut by one head wait,
to 1,856,335 cycles, ``slice-park_tag15`` fails in the induction at
``order_fill_in_time`` (its base case, 9 cycles deep, passes). Cut by one
cycle, to 2,088,378, it still passes, so the figure of 2,088,379 cycles is
not the least bound.

A stalled link keeps its fill queue full, and a full queue holds the
lookups of its core in S1, so the pop bound of a request link grows by the
drain of a full queue to 16 + 3 x ``S`` cycles. ``slice-link_stall`` proves
it at ``S`` = 6 (34 cycles), which is not shown to be the least bound. The
link wait counter has no helper invariant, so the task runs to a depth
above the bound (k = 35). Its base case takes most of its 442 to 810 s, so
``make formal`` starts it first. At ``S`` = 6 the inductive step fails with
a bound of 16 cycles at k = 17 and with 34 cycles at k = 20.

Chain from a lookup to its answer
---------------------------------

A lookup that a core port accepts is answered exactly once, within a bound,
only if every unit on its path keeps its part. The chain below follows a
lookup that misses in the L1 through the link, the slice, the walk
scheduler and back. Each step names the proof that shows it and the
assumptions that proof makes, and each assumption names the proof that
discharges it, or says that none does.

.. list-table::
   :header-rows: 1
   :widths: 6 40 22 32

   * - Step
     - What holds
     - Proved by
     - Its assumptions, and what discharges them
   * - 1
     - A response for the watched tag comes only while it is outstanding,
       and never on two ports in one cycle.
     - ``resp-safety``, without bound
     - none on other units
   * - 2
     - Every accepted lookup is answered within ``ResponseBound`` = 132 x
       ``P`` + 72 x ``F`` + 194 cycles, or 132 x ``P`` + 84 x ``F`` + 266
       over the two-place fill link. This is 902 cycles at ``P`` = 1 and
       ``F`` = 8, 5,474 at ``P`` = 16 and ``F`` = 44, and 51,350 (56,978
       over the link) at ``P`` = 135 and ``F`` = 463. At ``P`` = 34 it is
       proved at each ``F`` of "Bound on the response", up to 150,367,970
       cycles (175,428,590 over the link) at ``F`` = 2,088,379. A fill link
       lacks a credit for at most ``S`` = 6 cycles in a row.
     - ``core_front-bound``, ``core_front-matched``, ``core_front-link``,
       and the ``walk``, ``refuse``, ``park_refuse``, ``tag``,
       ``park_tag`` and ``any`` tasks of "Bound on the response", without
       bound
     - steps 3 to 6, invalidations off
   * - 2a
     - With invalidations on, every accepted lookup is answered within
       ``QuietBound`` = ``E`` + 2 + ``ResponseBound`` cycles of the later of
       its acceptance and the last cycle in which an operation was on the
       channel (977 cycles at ``P`` = 1 and ``F`` = 8, 9,050 at ``P`` = 16 and
       ``F`` = 84). A fill link then lacks a credit for at most ``S`` = 8
       cycles in a row.
     - ``core_front-bound_inv``, ``core_front-matched_inv``, without bound
     - as step 2, with ``P`` and ``F`` counted from that cycle as well
       (``slice-link_inv`` and ``slice-bound_inv``), and the fill epoch rule
       of "Bound with invalidations on". ``slice_epoch-fill`` and
       ``slice_epoch-fill_stall`` prove it on the slice, without bound, for
       every miss popped after the channel had been idle for a whole cycle,
       with fill links that are always ready or stall for up to 6 cycles,
       and walk results that trail the epoch counter by at most 126
       epochs. That a miss entry allocated while the channel is idle is
       popped only after such a cycle, and that the fill link passes fills
       unchanged, is read from the RTL.
   * - 3
     - The head of the request link is popped within ``P`` cycles.
     - ``slice-link_any`` gives ``P`` = 135 in every cycle, parked or not,
       at ``S`` = 0, ``W`` = 2 and ``R`` = 0 (see "Parked misses"). While no
       miss is parked or retried, ``slice-link`` gives ``P`` = 16 and
       ``slice-link_stall`` 34 at ``S`` = 6.
     - the slice harness rules ("Slice fills") with two links and
       invalidations off, and the head wait and retry wait that ``slice-park``
       proves at the same parameters. With fill links that stall for up to
       6 cycles, ``slice-link_any_stall`` and ``slice-link_any_walk2`` give
       ``P`` = 1,227 at ``W`` = 2 and 5,781 at ``W`` = 2,279, both with ``R``
       = 0, parked or not (see "Parked misses"). No pop bound is proved while
       a miss is parked at ``N`` = 15, with refused walk requests or at the
       tag engine's figures. With
       invalidations on, ``slice-link_inv`` proves ``P`` = 16 counted only
       while no miss is parked or retried and no operation is on the channel.
   * - 4
     - A popped miss is named by a fill within ``F`` cycles in which the
       core's fill buffer is free.
     - For every miss, parked or not, ``F`` = 445 + 9 x ``W`` + 79 x ``S`` +
       18 x ``R`` cycles from the pop, with fill links that hold an offered
       fill for up to ``S`` cycles and a walk side that presents its result
       within ``W`` + 2 cycles and refuses a request for up to ``R`` cycles
       (see "Parked misses"). ``slice-park`` gives 463 at ``S`` = 0,
       ``W`` = 2 and ``R`` = 0. At ``S`` = 6 and the walk side's figures,
       the ``slice-retry`` and ``slice-park`` tasks ending in ``_tag2`` and
       ``_tag15`` give 1,610,317 cycles at ``N`` = 2 and 2,088,379 at ``N``
       = 15. For a miss that is never parked the figure is 42 + ``W`` + 7 x
       ``S`` + 2 x ``R``, which ``slice-bound_tag2`` and
       ``slice-bound_tag15`` give as 178,906 and 232,024 cycles.
     - ``S`` = 6 is the front end's held-fill bound plus one, by reasoning
       (see "Stalled fill links and walk time"). ``W`` includes the tag
       engine. It is the walk scheduler's request bound of step 7 with a
       result port that the tag engine refuses for up to 88 cycles at
       ``N`` = 2 and 114 at ``N`` = 15 (89,515 and 116,113 cycles), plus the
       tag engine's time from its intake to its offer to the slice (151
       and 177 cycles, ``tag_engine-time`` and ``tag_engine-time_mem15``),
       less two. That gives ``W`` = 89,664 and 116,288. ``R`` is the
       scheduler's ``refusal_in_bound`` under the same stalled result port
       (44,579 and 57,826 cycles at one slice), which counts a refusal as
       the slice harness does. The tag engine tasks in turn assume that
       the slice holds an offered fill for at most 30 cycles, which the
       same slice tasks prove, and the closing of this loop is reasoning.
       With invalidations on, and with ``S`` = 0, ``W`` = 2 and ``R`` = 0,
       ``slice-bound_inv`` proves the figures of a miss that is never
       parked counted from the latest of the pop, the completion of the
       last operation and the last re-walk of the miss's entry (84 cycles
       from the later of the pop and the completion, derived). A parked
       miss has no proved bound with invalidations on.
   * - 5
     - A fill names only popped misses that are still owed one, each at
       most once, and all misses that one fill names share a page and walk
       context.
     - ``slice-safety`` and ``slice-merge``, without bound
     - the slice harness rules ("Slice fills")
   * - 6
     - A fill that names a store miss faults, carries a store fault, has a
       leaf that refuses the store, or has D set in every stage that its
       regime uses, for the privilege and SUM of that store, whatever they
       are.
     - ``slice-dirty``, without bound
     - every result of a store walk has the same form for the privilege
       and SUM of the walk request (step 8), and the tag engine passes the
       result's permissions, D bits and faults on unchanged or adds an
       access fault, which ``tag_engine-passthrough`` proves without bound.
   * - 7
     - Every walk request gets exactly one result, within 2,279 cycles of
       acceptance at ``N`` = 2 and 3,813 at ``N`` = 15 with ready ports,
       and 2 x (``B`` + 1) + 1 + 4 x (``S`` + 1) cycles with a result
       port that stalls for up to ``S`` cycles and a memory-request port
       that stalls for up to ``M`` = 6 (see "Walk bounds with stalled
       ports"). That is 10,467 and 12,001 cycles at ``S`` = 6, and 89,515
       and 116,113 cycles at the tag engine's refusal bounds of 88 and 114
       cycles. With invalidations on and ready ports, under the shootdown
       controller's starving hold, every walk request gets exactly one
       result within 68,295 cycles of acceptance at ``N`` = 2 and 114,315
       at ``N`` = 15, every cycle counted (see "Walks held off by
       operations").
     - ``walk_bound-progress``, ``walk_bound-latency``, and with stalled
       ports ``walk_bound-progress_stall``, ``walk_bound-latency_stall``,
       ``walk_bound-progress_stall_tag`` and
       ``walk_bound-latency_stall_tag``, and with invalidations on
       ``walk_bound-progress_hold`` and ``walk_bound-latency_hold``, without
       bound
     - the memory port answers within ``N`` = 15 cycles, which
       ``mem_port-bound`` proves when the AXI subordinate and the check port
       answer within one or two cycles and every ready is asserted. The
       result port stall ``S`` is the tag engine's refusal bound, which
       ``tag_engine-time`` and ``tag_engine-time_mem15`` prove with
       invalidations off. The memory-request stall ``M`` = 6 is assumed of
       the memory port and not proved there. Memory refuses at most one
       compare a walk, which is a rule on software and no proof discharges.
       Invalidations are off, except in the ``_hold`` tasks. These assume
       that an operation starts at the scheduler only if its starving
       output was low two cycles before, which is
       ``shootdown_start_not_starving`` of ``shootdown-channel`` through the
       network register (read from the RTL). With invalidations on and
       stalled ports the walk bounds are proved from the last
       acknowledgment (``walk_bound-progress_stall_inv`` and the tasks
       beside it), and from acceptance under the hold at ``S`` = ``M`` = 6
       (``walk_bound-progress_hold_stall`` and
       ``walk_bound-latency_hold_stall``, 313,235 and 359,255 cycles),
       outside ``make formal``.
   * - 8
     - Every result of a store walk faults, carries a store fault, has a
       leaf that refuses the store, or has D set in every stage that its
       regime uses, for the privilege and SUM of the request.
     - ``walk_store-dirty``, ``walk_store-dirty_inv`` with invalidations
       on, and ``walk_store-dirty_stall`` with stalled ports, without
       bound
     - the environment of step 7, whose helper invariants are proved
       again in the same run

Step 4 covers parked misses with stalled links, long walks and refused
walk requests, but with fill links that stall step 3 holds for parked
misses only at ``N`` = 2 with walk requests that are never refused (``P`` =
5,781). Step 2 was run at the figures of step 4 for parked misses with the
``P`` = 34 of a slice where nothing is parked, and not at ``P`` = 5,781. The
chain therefore closes for a lookup whose misses are never parked in the
slice. At ``W`` = 2 and ``R`` = 0,
``core_front-matched_any`` and ``core_front-link_any`` take ``P`` = 135 and
``F`` = 463 from ``slice-link_any`` and ``slice-park``, which cover parked
misses too, but those slice tasks assume fill links that never stall,
while the front end can leave a link without a credit for up to 6 cycles,
so the chain is not closed there either. Steps 3 and 4 hold with fill links
that stall for up to 6 cycles, and step 4 takes the walk time and the
refusal time as parameters. With the ``W`` and ``R`` of the walk side, the
walk scheduler followed by the tag engine, they give ``P`` = 34 and ``F`` =
178,906 cycles at ``N`` = 2, or 232,024 at ``N`` = 15, for a miss that is
never parked. ``slice-link_stall`` proves ``P`` with a walk side that
answers within four cycles and never refuses, and that the pop bound does
not grow with ``W`` and ``R`` is not proved. Step 4 counts every cycle from
the pop, so its figure also bounds the cycles in which the front end's fill
buffer is free, which is what step 2 counts. The walk side's figures rest on
the loop of assumptions between the slice, the tag engine and the walk
scheduler, which is closed by reasoning (see "Stalled fill links and walk
time").
``core_front-link_walk2`` and ``core_front-link_walk15`` run the front-end
bound at ``P`` = 34 and ``F`` = 2,363 or 3,897 over the two-place fill link,
the form that joins a slice with stalling links (see below), and prove that
the front end leaves the link without a credit for at most the 6 cycles
that the slice tasks allow. The front-end bound was also run at the
refusal figures (``F`` = 4,641 or 7,709), at the figures of parked misses
(``F`` = 41,932 or 69,544) and at the figures of the full walk side (``F`` =
178,906 to 2,088,379), in both link forms and always at ``P`` = 34 (see
"Bound on the response").
With invalidations on, the chain closes in the same way counted from the
last cycle in which an operation was on the channel (steps 2a, 3 and 4).
The fill epoch rule of step 2a is proved on the slice with fill links that
stall for up to 6 cycles, and the slice bounds with stalled links and long
walks run with invalidations off. The front-end bound counts from the last cycle in which
any operation was on the channel, not from the last one that overlaps the
lookup. A non-overlapping operation can still refuse a fill whose epoch has
fallen more than the history behind, so only this stronger restart is
proved.

The front end plays its fill link as a receive buffer of one place and
assumes the following of it in steps 2 and 2a. A slice-side proof with
stalling fill links joins these steps if it shows the same rules, counting
the cycles in which that buffer is free:

* A fill is loaded only in a cycle in which the buffer is empty or the
  front end pops it (a free cycle), and it stays until it is popped.
* A fill names at least one miss that was popped from the request link and
  not yet named, all of one page, and no miss is named twice.
* Every popped miss is named by a fill loaded by the ``F``-th free cycle
  after its pop. With invalidations on the count starts at the later of the
  pop and the last cycle in which an operation was on the channel.
* A fill that names a store miss is ready for the store (step 6).
* With invalidations on, the fill epoch rule of "Bound with invalidations
  on".

The front end holds a fill back only while every copy of a TLB that the
fill names is in use, for at most ``W`` + 1 cycles, or in the first two
cycles of an operation, which every front-end task proves (see "Held
fills"). Step 4 counts every cycle from the pop, with fill
links that are always ready, so it does not give the third rule when a link
stalls.

The design's fill link (``alp_link_buf``) holds two fills and takes one
whenever it has a credit, so it can take a fill while the front end holds
its head, and a cycle in which the front end pops a full link has no credit.
``core_front-link`` (``P`` = 1, ``F`` = 8), ``core_front-link_inv`` (the
same with invalidations on), ``core_front-link_walk2`` and
``core_front-link_walk15`` (``P`` = 34, ``F`` = 2,363 or 3,897) prove the
bound in the form that joins a slice-side proof of such a link. Their harness plays the two-place link
with credits, and it replaces the first and third rules by these:

* The slice pushes a fill onto the link only in a cycle in which the link
  has a credit (fewer than two fills held), and the front end takes fills
  from its head in order.
* Every popped miss is named by a fill pushed by the ``F``-th cycle with a
  credit after its pop, counted as in the third rule.

A cycle without a credit comes only while both places are full, which ends
one cycle after the held head is popped, so a missing credit lasts at most
``B`` + 1 cycles (``fill_credit_in_time`` proves ``H`` + 1 without restarts
at operations), and a fill in the second place waits at most ``B`` + 1
cycles for the head. ``E`` becomes (``M`` - 1) x (``P`` + 1) + 4 x ``P`` + 2 +
``F`` x (``W`` + 3) + 2 x ``W`` + 3, which is 87 at ``P`` = 1 and ``F`` = 8, and
the other figures follow from ``E`` as before: a ``ResponseBound`` of 1,070
cycles for ``core_front-link`` and a ``QuietBound`` of 1,159 cycles for
``core_front-link_inv``. The helper assertions add that the second place is
used only behind a held head, that a run of cycles without a credit is no
longer than the head has been held, and that a fill in the second place
names at least one miss, is ready for the stores it names and, with
invalidations on, carries the epoch counter under the same rule as the head.
Both are k-inductions of depth 2 (smtbmc with Bitwuzla), and took 76 s and
79 s of CPU time (114 s and 116 s of wall time) beside one other proof at
the same load.

Step 2 needs step 3 in the form stated, which is stronger than the credit
flow of the link. A request link holds two misses and an L1 can have eight
outstanding, so the link does fill up, and the front end then waits for the
slice's pop.

Response and walk properties in simulation
------------------------------------------

The file list ``formal/sim/top_sva.f`` binds the core front-end, walk
scheduler and slice property modules into the top-level testbench, and
``formal/sim/tests.list`` runs it in the random, merge and A/D race tests.
There every tag, miss, miss entry and walk is followed, and each bound is
65,535 cycles unless a define sets it (``ALP_CORE_RESPONSE_BOUND``,
``ALP_SLICE_FILL_BOUND``, ``ALP_SLICE_ENTRY_BOUND``,
``ALP_WALK_CONTEXT_BOUND``). With
``ALP_CORE_RESPONSE_BOUND`` set to 3, ``formal_sva_top_random`` fails on
``alp_core_front_rsp_in_time``, so the simulation form can fail.
``formal/sim/l1_sva.f`` binds the core front-end property module into the
L1 unit testbench as well, and ``formal/sim/tests.list`` runs it in the
seed-1 run of every L1 case and in ``store_priv`` and
``store_priv_rounds``, where stores of different privilege and SUM meet on
one page.

The slice properties in simulation check the fill of every miss, the
merged-miss fills, that a fill naming a store miss is ready for a store
(``alp_l2_slice_store_dirty``) and that every miss entry is freed within
its bound.
``formal/sim/slice_sys_sva.f`` also binds them into the system testbench,
where ``formal_sva_slice_fence`` and ``formal_sva_slice_r2`` run them under
fences and the stale-fill race, so that walk results dropped by the receipt
check and walked again are covered in simulation. With
``ALP_SLICE_ENTRY_BOUND`` set to 3, ``formal_sva_top_random`` fails on
``alp_l2_slice_entry_in_time``, and with a scratch copy of the RTL that
merges a miss into the other entry, ``formal_sva_top_merges`` and
``formal_sva_top_random`` fail on ``alp_l2_slice_merge_same_walk`` and
``alp_l2_slice_merge_same_fill``. With a scratch copy of the RTL that uses
a store hit even when the entry needs D set, ``formal_sva_top_random``
fails on ``alp_l2_slice_store_dirty``. The walk-fill and step bounds of
``slice-bound`` are helper invariants of the proof and have no simulation
form.

The properties of ``slice-park``, ``slice-link``, ``slice-link_inv`` and
``slice-bound_inv`` have these simulation forms, with bounds of 65,535
cycles unless a define sets them (``ALP_SLICE_RETRY_BOUND``,
``ALP_SLICE_HEAD_BOUND``, ``ALP_SLICE_LINK_BOUND``,
``ALP_SLICE_ENTRY_BOUND``): ``alp_l2_slice_retry_in_time``,
``alp_l2_slice_retry_reserved``, ``alp_l2_slice_park_reserved``,
``alp_l2_slice_head_in_time``, ``alp_l2_slice_park_order`` (every miss is
followed, and an allocation fails it while a miss popped earlier is parked
and not yet retried), ``alp_l2_slice_link_pop_in_time`` (counted
while no miss is parked or retried and no operation is on the channel),
``alp_l2_slice_fresh_not_rewalked`` and ``alp_l2_slice_entry_restart_in_time``
(counted from the latest of the allocation, the last operation on the
channel and the entry's last re-walk). The fill of every miss is checked by
``alp_l2_slice_fill_in_time`` from its pop, which is the simulation form of
``order_fill_in_time``. ``formal/sim/slice_unit_sva.f``
binds the property module into the slice testbench, and
``formal/sim/tests.list`` runs it in the slice park, park order, park
starvation, random and invalidation race tests, where misses are parked and
retried and walk
results are dropped by the receipt check. These checks were seen to fail:
``formal_sva_slice_random`` fails on ``alp_l2_slice_retry_in_time`` with
``ALP_SLICE_RETRY_BOUND`` set to 2, and on
``alp_l2_slice_link_pop_in_time`` with ``ALP_SLICE_LINK_BOUND`` set to 2.
``formal_sva_slice_inv_race`` fails on
``alp_l2_slice_entry_restart_in_time`` with ``ALP_SLICE_ENTRY_BOUND`` set
to 3, and on ``alp_l2_slice_fresh_not_rewalked`` with a scratch copy of the
RTL whose receipt check also drops a result as new as the newest history
entry. The parked-queue checks fail as follows, each run on the slice
testbench with ``formal/sim/slice_unit_sva.f``: the random test on
``alp_l2_slice_head_in_time`` with ``ALP_SLICE_HEAD_BOUND`` set to 2, the
park test on ``alp_l2_slice_fill_in_time`` with ``ALP_SLICE_FILL_BOUND``
set to 20, the park order test on ``alp_l2_slice_park_order`` with a
scratch copy of the RTL that retries the newest parked miss instead of the
oldest, the park test on ``alp_l2_slice_retry_reserved`` with a copy that
offers a retry while as many entries are free as retries are in flight,
and the random test on ``alp_l2_slice_park_reserved`` with a copy that lets
a new miss allocate while a retry is in flight.

The rules of the slice harness on fill-link stalls and walk time, and the
fill bound of a miss that is never parked, run in simulation from
``formal/alp_l2_slice_link_props.sv``. Their bounds are 65,535 cycles unless
a define sets them.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Assertion
     - Check
   * - ``alp_l2_slice_fill_stall``
     - a fill offered on a fill link is taken within
       ``ALP_SLICE_FILL_STALL`` cycles (``S``)
   * - ``alp_l2_slice_walk_answer``
     - the result port presents a result in every cycle in which a walk
       that was taken ``ALP_SLICE_WALK_LATENCY`` + 2 or more cycles ago
       (``W`` + 2) has not had its result presented
   * - ``alp_l2_slice_walk_refusal``
     - a walk request is refused in a cycle only if it was refused in at
       most ``ALP_SLICE_WALK_REFUSAL`` cycles before (``R``)
   * - ``alp_l2_slice_unparked_fill_in_time``
     - a popped miss that is never parked is filled within
       ``ALP_SLICE_UNPARKED_BOUND`` cycles of the later of its pop and the
       last cycle with an operation on the channel

``formal/sim/slice_link_sva.f`` binds the module into the slice testbench,
where ``formal_sva_slice_link_random``, ``formal_sva_slice_link_credit`` and
``formal_sva_slice_link_park`` run it with the default bounds. Those tests
hold fill links back and answer walks late on purpose, so they run the
checks without a tight figure. ``formal/sim/top_link_sva.f`` binds it and
the slice property module into the top-level testbench, where the crossbar,
the core front ends, the walk scheduler and the tag engine drive the slice.
There ``formal_sva_top_link_random`` and ``formal_sva_top_link_merges`` run
with ``S`` = 6 and ``W`` = 2,279, so they check that the slice's neighbours
keep the rules of ``slice-bound_walk2`` in those tests.
``formal_sva_top_link_random`` also checks the fill bound of 2,363 cycles
and the pop bound of 34 cycles (``alp_l2_slice_link_pop_in_time``) that
``slice-bound_walk2`` and ``slice-link_stall`` prove. The checks were seen to fail: the slice credit test
fails on ``alp_l2_slice_fill_stall`` with ``ALP_SLICE_FILL_STALL`` set to 2,
and the top-level random test fails on ``alp_l2_slice_walk_answer`` and
``alp_l2_slice_unparked_fill_in_time`` with the walk time set to 20 and the
fill bound to 30 cycles.

``formal_sva_slice_refuse_random`` and ``formal_sva_slice_refuse_credit``
check the refusal rule with ``R`` = 1,139 in the slice random and credit
tests, whose walk side refuses requests at random and, in the credit test,
takes only one in twenty. ``formal_sva_slice_refuse_park``,
``formal_sva_slice_refuse_park_order`` and
``formal_sva_slice_refuse_park_starve`` run the park tests, which keep every
rule of ``slice-park_refuse2``, with that task's figures: ``S`` = 6, ``W`` =
2,279, ``R`` = 1,139, an entry bound of 4,631 cycles, 4,641 for a miss that
is never parked, a retry wait of 26, a head wait of 4,661 and 41,932 cycles
for every miss (``alp_l2_slice_fill_in_time``). The refusal check fails in
the random test with ``ALP_SLICE_WALK_REFUSAL`` set to 0.

Both file lists of the walk scheduler also bind the walk progress module,
which the walk unit tests (random, invalidation, two-stage and A/D) and the
top-level tests run. In simulation it checks that a result comes only for a
walk that is owed one, that a walk makes no more than ``A`` accesses plus
the refused-compare allowance for every compare that memory refused, that
a ready context is granted within ``ALP_WALK_GRANT_BOUND`` cycles (255
unless set) and that the next access or the result follows every answer
within ``ALP_WALK_SEGMENT_BOUND`` cycles (1,023 unless set). The defaults
are loose because the tests run up to sixteen contexts, whose waits the
proofs do not bound. The whole-walk bound and the bound from a request to
its result run in simulation as the context and result bounds of the walk
scheduler property module above. A walk restarted by an invalidation starts its counts
again. Each check was seen to fail: the grant check with a bound of 0 in
the top-level random test, the segment check with a bound of 3 in the walk
random test, the access check in ``walk_ad`` with a scratch copy of the RTL
that re-reads the PTE after every matching compare (a fault the test itself
did not notice), and the result check with a copy that pushes a result with
every A/D update.

The store walk property runs as ``alp_walk_store_result_ready`` in the
walk unit tests (``formal/sim/walk_store_sva.f``: A/D updates, random,
two-stage and invalidation tests) and in the top-level A/D race and random
tests (``formal/sim/top_store_sva.f``). There it checks every result that
leaves the walk scheduler, with walks restarted by invalidations included.
The order of the two D updates runs in the same tests as
``alp_walk_store_final_dirty``, and each run prints how many final-page D
updates it checked. In the last run ``formal_sva_top_store_random`` checked
5 and the walk unit tests none, so the scratch copy of "Store walk results"
passes every one of these tests and only the proof finds it. In that run
``formal_sva_top_store_random`` failed, on no assertion but on its
scoreboard, which rejected two first-stage AtomicCompares that set A and D
together. The reference model behind the scoreboard still sets the
first-stage D bit after the final G-stage translation, so it does not yet
allow the update that the RTL makes in the specification's order. The other
five tests of the two file lists passed.
The front-end harness parameters have no simulation form, because the
top-level testbench drives the real slice and crossbar.

The bound with invalidations on runs as ``alp_core_front_rsp_after_inv``
(``formal/sim/front_inv_sva.f``), bound into every core front end of the
system testbench, in the fence and stale-fill tests
(``formal_sva_front_inv_fence`` and ``formal_sva_front_inv_r2``). It follows
every tag and counts from the later of the acceptance and the last cycle
with an operation on the channel, against ``ALP_CORE_QUIET_BOUND`` (65,535
cycles unless set). With the bound set to 3, ``formal_sva_front_inv_fence``
fails on it, so the check can fail.

Two more checks of the same module follow the invalidation tasks. A walk
pushes its result within ``ALP_WALK_CALM_BOUND`` cycles (16,383 unless set)
of the later of its allocation and the last acknowledgment
(``alp_walk_bound_calm``), and a refused walk request is taken within
``ALP_WALK_REFUSAL_BOUND`` cycles (16,383 unless set) of its first refusal
or of the last acknowledgment (``alp_walk_bound_refusal``). Both use the
counts of the proofs. The first fails in ``walk_inv`` with a bound of 8,
and the second in ``formal_sva_top_random`` with a bound of 2, so both can
fail. With the defaults all eight walk and top-level tests of
``formal/sim/tests.list`` that bind the module pass. The grant bound of
``walk_bound-stall_inv`` runs as the grant check above, which counts every
cycle and so also the cycles in which an operation is applied. The lost
grant bound of ``walk_bound-grant_inv`` runs as ``alp_walk_bound_lost``
with its figure for the build's contexts (30 for sixteen), among others in
``formal_sva_walk_grant_ops``, which streams fences at the highest rate. On
a scratch copy of the scheduler with age order alone it fails there, where
a context lost up to 96 grants in one wait.

Not covered by the response and walk proofs
-------------------------------------------

* The walk bounds allow one refused compare per walk. With stalled result
  and memory-request ports they are proved at ``S`` = ``M`` = 6, and at
  ``S`` = 88 and 114 with ``M`` = 6, with invalidations off only. With invalidations on they count from the
  acknowledgment of the last operation, so they bound nothing while
  operations keep arriving, except with ready ports under the shootdown
  controller's starving hold (``walk_bound-progress_hold``,
  ``walk_bound-latency_hold``), where the bound counts every cycle from
  acceptance.
* The grant bounds hold for two contexts. Counted from the last
  acknowledgment the wait is one cycle, with the ports ready
  (``walk_bound-progress``) or stalled for up to two cycles
  (``walk_bound-stall_inv``). Counted in every cycle under operations at
  the highest rate it is 9 cycles, proved without depth limit with the
  ports ready (``walk_bound-grant_inv``) and to a depth of 20 cycles with
  stalled ports (``walk_sched-safety``). With invalidations off and the
  result port stalling for up to ``S`` cycles it is 2 x ``S`` + 3 cycles
  (``walk_bound-progress_stall``). The figures for more contexts are
  reasoning, checked in simulation.
* The wait of a refused walk request is proved for one and two slices at
  two contexts, and with stalled ports for one slice.
* The walk bounds are proved at ``N`` = 2 and ``N`` = 15. The formula
  ``A`` x (``N`` + ``C``) + ``D`` is not proved for other latencies.
* The front-end bound takes the slice's pop and fill bounds as parameters.
  The slice proves them only for misses that are never parked (steps 3 and
  4 of the chain). Both are proved with fill links that stall for up to 6
  cycles, and the fill bound also with the walk bound as walk time, but the
  slice's walk side takes every request within two cycles. With
  invalidations on the front-end bound is counted from the last cycle in
  which any operation was on the channel, so it bounds nothing while
  operations keep arriving. The fill epoch rule that it assumes is proved
  on the slice (``slice_epoch-fill``, ``slice_epoch-fill_stall``) with a
  walk side that answers within four cycles, fill links that stall for at
  most 6 cycles and walk results that trail the epoch counter by at most
  126 epochs.
  ``core_front-link`` and ``core_front-link_inv`` take ``F`` in cycles in
  which the two-place fill link has a credit, the form that a slice proof
  with stalling fill links would give, but no such slice proof is joined to
  them yet. In simulation the bounds are 65,535 cycles.
* ``slice-dirty`` takes the privilege and SUM of every miss free, but runs
  with invalidations off. It proves the slice's merge rule in the form
  that step 6 needs (a store waits only on a store walk whose leaf allows
  it only where it allows the walked store), not the design's store
  classes as such. Those are checked in simulation by ``slice_store_priv``
  and by the assertions ``alp_l2_miss_merge_store`` and
  ``alp_l2_miss_open_unique``. The same rule in the L1 miss entries is
  what the front-end bound relies on, through its helper on waiting stores.
* ``walk_store-dirty`` and ``walk_store-dirty_inv`` allow at most one
  refused compare a walk and keep the result and memory-request ports
  ready. The simulation form also covers walks restarted by invalidations.
* The tag engine's bounds are proved at two contexts and result-port stalls
  of 12 and 30 cycles only, and the figures for eight contexts are not
  derived. The walk proofs keep their result port ready, so the wait of a
  result in the walk scheduler's result queue while the engine refuses is
  not bounded.
* The pop bound of a request link holds only while no miss is parked or
  retried, and with invalidations on only while no operation is on the
  channel. With stalled fill links it is proved at a stall of 6 cycles
  only.
* The slice bounds with invalidations on count from the completion of the
  last operation. While overlapping operations keep arriving, a miss entry
  can walk again after each of them, and no bound is proved. The walk side
  of the harness answers within ``W`` + 2 = 4 cycles whatever the operations
  do, so the restarts of the walk scheduler are not part of these bounds.
* The slice bound of a parked miss (463 cycles) is proved with
  invalidations off, fill links that are always ready and a walk side that
  answers within ``W`` + 2 = 4 cycles only. With invalidations on, only
  misses that are never parked have a bound.
* The slice proofs run at two miss entries and eight park slots. The entry,
  fill and link bounds of misses that are never parked are written as
  functions of the walk time and the fill-link stalls, but are proved only
  at the settings of "Stalled fill links and walk time". The figures of 52
  and 463 cycles of the parked queue are not proved as functions of the
  walk time or the stalls, and no figure is proved as a function of the
  entry count.
