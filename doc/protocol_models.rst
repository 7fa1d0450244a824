Protocol models
===============

The invalidation, epoch, fill and acknowledgment protocol is checked by two
Murphi models in ``model/``, run by the Rumur model checker. The message
model (``epoch_protocol.m``) follows one page through the shootdown
controller, two L1 TLBs, one L2 slice, one walker and the tag-attribute
engine. The pipeline model (``slice_pipeline.m``) steps the slice pipeline
cycle by cycle while a sweep runs. You run both with ``make model``, which
generates each verifier, compiles it with ``-O2 -mcx16`` and fails on any
error, violated invariant or liveness property. Outputs go to
``$(BUILD_DIR)/model``.

Message model
-------------

The model holds one page whose PTE software changes once, from version 0 to
version 1, and then fences with an operation that covers it. Other
operations that do or do not cover the page can run before and after, up to
five in all. Each operation is global, so it clears both L1s, the slice,
the walker and the tag engine. The controller runs one operation at a time
and completes it when all five targets have acknowledged.

Each core has one request outstanding and its L1 one miss entry and one
entry for the page. The slice has one array entry and one miss entry that
merges the misses of both cores. The walker has one context and the tag
engine one. Every link is a one-place channel, and a message that arrives
in a state that does not expect it stops the check with an error.

The model checks the following:

* After the fencing operation completes, no L1 or slice entry holds
  version 0, and no core is answered with version 0.
* No translation is installed or answered once an operation that covers it
  and was issued after its walk began has completed.
* From every reachable state the system can return to quiet: every request
  answered, every operation complete and nothing in flight. This rules out
  deadlock and livelock.

Pipeline model
--------------

The model has two sets of one way each, their valid flops, one miss entry,
one page and one covering operation that sweeps both sets. Every cycle the
environment may send a lookup (at most two outstanding), return the walk,
deliver the operation, let the walker apply it, and change the PTE. The
stages do what the slice table gives, with these stalls and bypasses only:
S1 picks invalidation work, then fill installs, then parked misses, then new
lookups, the sweep takes at most two of every five S1 slots while anything
else waits, S3 reads the valid flops as they are now, and a miss that can
neither merge nor allocate is parked and retried when the miss entry frees.
The RAM line of the page starts either valid with version 0 or invalid with
a line that must never be returned.

The model checks that no valid line of the page holds version 0 after the
slice acknowledges, that a hit on version 0 always carries the epoch before
the operation, that a miss is never allocated while its page is installed
or its fill is installing, and that every lookup is answered and the sweep
finishes from every reachable state.

Decided rules
-------------

The models fix the following rules. The RTL must follow them.

#. An item's epoch is the number of operations its holder has applied. The
   receipt check runs in the cycle the item leaves a receive buffer into the
   receiver's own state (L1 CAM write, slice S1 install pick, tag context
   load). Items waiting in a receive buffer are not refreshed. When an
   operation and a fill reach an L1 in the same cycle, the fill is checked
   against the operation (the message model applies L1 operations in one
   step, so it does not exercise this cycle).
#. With 8-bit counters the receiver computes ``d = (done - epoch) mod 256``,
   where ``done`` is its last finished operation. For ``d`` from 0 to 4 it
   drops the item if any finished operation after ``epoch`` in its history,
   or the operation in progress, overlaps it. For ``d`` from 5 to 254 it
   drops the item as too old. ``d = 255`` means the sender has finished the
   next operation first, and the item is accepted. An item can never be two
   ahead, because the controller starts an operation only after every target
   has acknowledged the previous one.
#. The operation in progress counts in the slice's receipt check from the
   first cycle in which its sweep may take an S1 slot. A fill picked into S1
   before that cycle passes the check safely, because its RAM write lands
   before any sweep read.
#. A receiver that accepts an item stamps it with its own ``done``. When a
   holder finishes operation ``k`` it sets the epoch of every held item that
   is at ``k - 1`` and not overlapped to ``k``. An overlapped item keeps its
   old epoch, which marks it stale.
#. A slice hit carries the slice's ``done``, so a hit during a sweep carries
   the epoch before the operation. The slice acknowledges in the cycle after
   the last sweep read has cleared its valid flops in S3.
#. An L1 that applies an overlapping operation while its miss entry still
   holds an accepted fill for waiting requests discards that copy and sends
   the miss again. A fill that fails the check answers nobody, and the miss
   entry sends its miss again.
#. The walker restarts an overlapped context from the root with the new
   epoch. Handing a leaf to the tag engine is a receipt. If it fails, the
   walker keeps the context and restarts the walk.
#. The tag engine never discards an overlapped translation. It completes the
   join and sends it with its old epoch, the slice drops it, and the slice
   miss entry sends the walk again.
#. An install that passes the check in S1 puts its miss entry into a filling
   state and freezes its waiters, whose fill-link space is reserved then. It
   writes the RAM line and sets the valid flop in S2, and it answers the
   frozen waiters and frees the miss entry in S3.
#. A miss in S4 merges only if its S3 compare matched and the miss entry is
   still walking. A miss that finds its entry filling, or allocated since its
   S3 compare, is parked and hits on retry. A miss allocates only a free
   entry.
#. When a sweep clear in S3 and an install in S2 address one valid flop in
   the same cycle, the install sets it.

What the models found
---------------------

Each rule above was also weakened in a copy of its model to confirm that
the check fails without it. The table lists the counterexample that each
weakened copy produced. Two faults were found in the models themselves on
the way. The receipt check first searched the whole operation history,
which hid the need for the too-old rule, and now searches only the four
finished operations and the one in progress. The pipeline model first let
the walker read memory when the walk returned, so no walk fill could hold
version 0 after the operation started, and the R6 race stayed hidden. The
walk now reads memory when it starts.

The first pipeline design had no filling state. That design is recorded as
the sixth row below, and it is the one real design fault the models found.

.. list-table::
   :header-rows: 1

   * - Rule weakened
     - Counterexample
     - Check that fails
   * - Slice check ignores the operation in progress (rule 3, R6)
     - The slice sweeps the page's set, a walk fill begun before the
       operation arrives, installs and survives the acknowledgment
     - No stale slice entry
   * - Slice hit during a sweep stamped with the operation in progress
       (rule 5)
     - An L1 that has applied the operation takes a version 0 hit from an
       unswept line
     - No stale L1 entry
   * - No too-old drop (rule 2)
     - A fill waits in a link while five operations complete, the first one
       covering, and is installed
     - No expired translation used
   * - L1 keeps its answer copy across an operation (rule 6)
     - The waiting request is answered from the copy after the operation
       completes
     - No expired translation used
   * - Dropped fill answers its waiters (rule 6, R2)
     - A core is answered by a fill older than an operation its L1 applied
     - No expired translation used
   * - Miss merges on its S3 compare, install frees the entry without a
       filling state (rules 9 and 10)
     - A lookup one cycle ahead of the install merges in the cycle the
       install answers the waiters and is never answered
     - Every lookup answered
   * - Tag engine refreshes an overlapped translation (rule 8)
     - The slice installs a translation that a completed operation covers
     - No expired translation used
   * - Walker refreshes an overlapped context (rule 7)
     - The walk installs data read before the operation
     - No expired translation used
   * - Tag engine handoff unchecked (rule 7)
     - A leaf read before an operation that the tag engine has already
       applied is joined and installed
     - No expired translation used
   * - Slice acknowledges while the last sweep read is in S2 (rule 5)
     - The line in the last set is still valid at the acknowledgment
     - No stale entry after the acknowledgment
   * - Valid flop set when the install is picked in S1 (rule 9)
     - A line becomes valid before its data is written
     - No stale entry after the acknowledgment

Stamping a forwarded slice fill with the operation in progress instead of
``done`` passed the message model, so rule 4 is conservative there. Array
reads must use ``done``.

Results
-------

Both models pass. The times were measured with eight verifier threads.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
   * - Message model
     - 6,611,622
     - 31,997,686
     - 110 s
   * - Pipeline model
     - 14,790
     - 473,280
     - 2 s

Most of the message model's time goes into proving the liveness property.

What the models leave out
-------------------------

The message model leaves out local operations, the Svinval barrier and the
APB queue. An operation either covers the page or does not, so address,
ASID and VMID matching, leaf sizes, fractured superpages and filter bits are
left to simulation. Epochs are counted without wrap-around, because five
operations never reach it. L1s, the walker and the tag engine apply an
operation in one step, and only the slice has a window between start and
acknowledgment. Links have no credits, the walk reads its PTE in one step,
and faults, A/D updates, walk caches and memory errors are absent.

The pipeline model leaves out the superpage CAM, PLRU, the second and later
ways, fill-link credits (space is always assumed reserved), more than one
miss entry and more than one operation. Its single operation always covers
the page.

Cases for directed tests
------------------------

Each case gives the stimulus and the expected result.

#. Fill after the page's set is swept: start a covering operation, let the
   sweep pass the page's set, then deliver a walk fill begun before the
   operation, before the slice acknowledges. Repeat with the fill at each
   sweep position. Expected: the fill is dropped, the walk is sent again and
   the core receives the new translation.
#. Hit during a sweep: a core whose L1 has applied a covering operation
   misses on a page that the slice sweep has not reached. Expected: the hit
   carries the old epoch, the L1 drops it and sends the miss again.
#. Fill held back across five operations: hold a walk fill on its link
   while one covering and four other operations complete. Expected: dropped
   as too old and the miss sent again.
#. Operation while an L1 answers: deliver a covering operation to an L1 in
   the cycle after it accepts a fill and before it answers the waiting
   request. Expected: the request is answered with the new translation only.
#. Fill older than the L1 (R2): deliver a fill with epoch ``e`` to an L1
   that has applied an overlapping operation ``e + 1``. Expected: not
   installed, nobody answered, the miss sent again.
#. Lookup one cycle ahead of an install: send a lookup to the page so that
   it reaches S4 while the install is in S3. Expected: the lookup is parked,
   retried and answered by a hit, and no second walk starts.
#. Operation during the tag join: deliver a covering operation while the tag
   engine holds the translation. Expected: the slice drops the fill and
   sends the walk again.
#. Operation during a walk: deliver a covering operation while the walk
   context waits for its leaf. Expected: the walk restarts from the root and
   installs the new PTE.
#. Handoff across an operation: let the tag engine apply a covering
   operation before the walker does, then hand over a leaf. Expected: the
   handoff is refused and the walk restarts.
#. Acknowledgment timing: place a stale entry in the last swept set and
   look it up in the cycle after the acknowledgment. Expected: a miss.
#. Install against an old line: leave an invalid line of the page in the
   RAM, install the new translation and look it up one cycle ahead and one
   cycle behind the install. Expected: the lookup ahead misses and the one
   behind hits with the new translation.
