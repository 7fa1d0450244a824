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

Invalidation
------------

An invalidation is acknowledged by every target once nothing that it covers
remains there, and a walk that began before the operation must not install an
entry that the operation covers. The proofs below take this apart by holder.

L1 TLBs
~~~~~~~

The L1 of a core clears both CAMs in the first cycle of every operation that
reaches the core and acknowledges in the next cycle. Fills are not taken in
that first cycle, and a fill taken in the cycle before it, which would
install in it, is dropped. From the second cycle on, the receipt check holds
the operation in its history. The four proofs compose as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Proof
     - What it shows
     - Assumes, and where that is proved
   * - ``l1_cam-clear``
     - In the cycle after a clear is applied, no valid CAM entry is covered
       by the operation. Address fences are matched at the leaf size, a GVMA
       takes every entry of its VMID, and a tag-policy range takes every
       entry whose pages it overlaps.
     - No install in the cycle of the clear (``l1_no_install_in_clear`` in
       ``l1_front-glue``)
   * - ``l1_epoch-receipt``
     - From the cycle after its first cycle, the receipt check refuses every
       item older than an operation that reaches the core and touches the
       item (same address space and 1 GiB region, or 512 GiB region for a
       leaf of that size, same VMID for a GVMA, or a host-physical overlap
       for a tag-policy range), however many operations later, and every
       item more than four epochs behind.
     - The channel rules below
   * - ``l1_front-glue``
     - No fill is taken in the first cycle of an operation. No CAM installs
       in the cycle of a clear. Every operation that reaches the core clears
       both CAMs in its first cycle and is acknowledged in the next. The CAMs
       install only a fill that passed the receipt check in the cycle
       before. No fill copy is written while a waiter still reads it.
     - The channel and fill rules below
   * - ``l1_front-merge``
     - A fill that fails the receipt check answers no waiter, which is the
       L1 side of review finding R2. From the second cycle of an operation,
       every fill copy written before it whose item the operation touches is
       marked stale, so a waiter replayed from it misses again. Every
       operation that covers an installed entry touches the item that the
       receipt check compared. Also the merge properties below.
     - The channel and fill rules below
   * - ``l1_cam-clear`` and ``l1_epoch-receipt`` together
     - After the acknowledgment, a covered entry can be valid only if it was
       installed from a fill at least as new as the operation.
     -

The item compare of ``l1_front-merge`` is what lets the receipt check stand
for the CAM clear. It is bounded, because its induction needs invariants of the
miss entries that have not been written.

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
       operation. A fence without an address takes the matching pointers, and
       a GVMA takes the guest-physical leaves it names.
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
     - An operation is stable while it is valid

Slice superpage array
~~~~~~~~~~~~~~~~~~~~~

``l2_super-clear`` shows that in the cycle after a flash clear no valid entry
of the superpage array is covered by the operation. Address fences are
matched at the leaf size, up to 512 GiB, a GVMA with an address takes the
entries of its VMID whose guest 1 GiB region hash it names (and G-stage-only
entries of the page it names), and a tag-policy range takes every entry whose
pages it overlaps. The proof assumes that the slice installs no superpage in
the flash cycle that the operation covers. The slice's fill unit aborts such
an install because its receipt check compares the operation in progress, but
that is not proved. The assumption runs as an assertion in the simulation
tests below.

Environment
~~~~~~~~~~~

The harnesses reset the unit in the first cycle only. The L1 harnesses follow
these rules at the ports.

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
answered from one copy of the fill. ``l1_front-merge`` shows:

* every waiter of an entry whose fill is popped moves to the copy state or
  back to the parked queue in that cycle,
* a waiter takes a copy only in a cycle in which a fill passing the receipt
  check writes that copy, and takes the copy written then,
* no copy is written while a waiter still reads it (also proved without
  bound in ``l1_front-glue``).

So all waiters answered by one fill read the same unchanged copy.

Results
-------

The times below were measured with three proofs in parallel on a shared
machine under heavy load (a load average near 100 on eight cores), so they
are upper figures. Most of the time of the two ``l1_front`` proofs goes into
reading and flattening the front end.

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
     - 49 s
   * - ``l1_cam-clear``
     - k-induction (Bitwuzla)
     - unbounded
     - 27 s
   * - ``l1_front-glue``
     - k-induction (Bitwuzla)
     - unbounded
     - 112 s
   * - ``l1_front-merge``
     - BMC (ABC ``bmc3``)
     - 8 cycles
     - 121 s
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

The bound of ``l1_front-merge`` covers a lookup, its miss entry and link, a
second lookup merging into it, the fill and its pop, and an operation that
refuses the fill or marks its copy. Each step past eight roughly triples the
solver time. A fill that fails the check and still answers its waiters is
found at step 5. The proof has a limit of 600 seconds, the others 300.

Properties in simulation
------------------------

The file lists ``formal/sim/inv_sys_sva.f`` and ``formal/sim/inv_top_sva.f``
bind the same property modules into the full design, and
``formal/sim/tests.list`` runs them in system tests of fences, the stale-fill
race and tag policy, and in the top-level merge tests. In simulation the
receipt check is compared with a shadow of the last eight operations instead
of one followed operation, and the item compare uses the operation in
progress.

Not covered
-----------

* The rest of the L2 slice: its way array with the filter bits and the set
  reads, its receipt check and the sweep of review finding R6, the abort of
  an install that an operation in progress covers, and the merging of misses
  from several cores in its miss entries, with the parked requests.
* The L1 receipt check and CAM clear are proved for the L1 of one core. The
  shootdown controller's side, that an operation reaches every target and
  completes only after all of them acknowledge, is not proved.
* Tag contexts holding attributes read before a tag-policy operation, and the
  items in transit through the tag engine, are not proved. Review case S1 is
  covered by simulation only.
* The slice's and walker's side of the fill rules above: that a fill answers
  only misses that were sent, merges one page and context, and carries that
  page's translation.
