Protocol models
===============

The invalidation, epoch, fill and acknowledgment protocol is checked by two
Murphi models in ``model/``, run by the Rumur model checker. The message
model (``epoch_protocol.m``) follows one page through the shootdown
controller, two L1 TLBs, one L2 slice, one walker and the tag-attribute
engine. The pipeline model (``slice_pipeline.m``) steps the slice pipeline
as built, cycle by cycle, while an operation runs. You run both with
``make model``, which generates each verifier, compiles it with
``-O2 -mcx16`` and fails on any error, violated invariant or liveness
property. Outputs go to ``$(BUILD_DIR)/model``.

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

The model steps the slice pipeline one clock cycle at a time, as the RTL
builds it. It has three sets of two ways each with their valid flops, one
page, two miss entries, the park buffer and the walk-fill holding register.
One operation covers the page. Its kind is chosen at the start: a flash
clear alone, a flash clear followed by a read of the page's set, or a sweep
of all three sets. Every cycle the environment may send a lookup (at most
two outstanding), return a walk and hold the fill link. It may also take
one of these steps: change the PTE, issue the operation, deliver it to the
slice, let the walker apply it, or complete it once the slice and the
walker have acknowledged, which takes it off the invalidation channel.

The stages follow the RTL. S1 grants invalidation reads, then installs,
then parked misses, then new lookups, and reads the RAM. A sweep read is
granted at most twice in any five cycles while other work waits. S3
compares against the valid flops as they are now and clears the lines that
a set read covers. For an install, S3 removes duplicates, picks the way and
writes the RAM in the S1 slot that it kept free. The lookup in S2 in the
write cycle gets the new line forwarded into its S3 compare. S4 merges,
allocates or parks a miss. The holding register steps through the check,
the wait for S1, the flight to S3, the close and the answer. The miss entry
closes in the write cycle, and the answer goes out two cycles later, or
later while the fill link is held. All lookups come from one core, so its
new lookups and retries wait in S1 while a walk answer for it waits.

The page's line starts in one way of its set, either valid with version 0
or behind a clear valid flop with a line that must never be returned. The
other way of that set starts valid or invalid, and one or both miss
entries are in use.

The model checks the following:

* No valid line of the page holds version 0 in the cycle the slice
  acknowledges or at any time after.
* A hit or a walk answer with version 0 carries the epoch before the
  operation.
* No hit returns a line behind a clear valid flop.
* A miss is never allocated while its page is installed or a fill of the
  page is being checked or installed, and at most one miss entry of the page
  takes merges.
* No lookup waits on a freed miss entry. From every reachable state every
  lookup can be answered and the operation can complete.

Decided rules
-------------

The models fix the following rules. The RTL follows them.

#. An item's epoch is the number of operations its holder has applied. The
   receipt check runs in the cycle the item leaves a receive buffer into the
   receiver's own state (L1 CAM write, slice holding register, tag context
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
#. The operation in progress counts at the slice from its first cycle, in
   which the descriptor arrives, the flash clear is applied and the first
   set read may take S1. The slice checks a walk result in the cycle after
   it enters the holding register. Until its RAM write, the result is marked
   stale in every cycle in which an operation that overlaps it and is newer
   than its epoch is on the invalidation channel. A stale result does not
   write, and its miss entry walks again (the R6 guard). A write in an
   earlier cycle is safe, because the flash clear and every set read of the
   operation come after it.
#. A receiver that accepts an item stamps it with its own ``done``. The slice
   is the exception: it keeps the epoch of a walk result that arrives one
   ahead (``d = 255``), because the walker finished that operation first and
   the result is current under it. When a holder finishes operation ``k`` it
   sets the epoch of every held item that is at ``k - 1`` and not overlapped
   to ``k``. An overlapped item keeps its old epoch, which marks it stale.
#. A slice hit carries the slice's ``done`` until the slice acknowledges, so
   a hit during an operation carries the epoch before it. The flash clear is
   applied at the end of the operation's first cycle, and a read of one set
   or a sweep of all 128 sets follows. The slice acknowledges in the cycle
   after the last set read has cleared its valid flops in S3, or in the cycle
   after the flash clear when the operation reads no set.
#. An L1 that applies an overlapping operation while its miss entry still
   holds an accepted fill for waiting requests discards that copy and sends
   the miss again. A fill that fails the check answers nobody, and the miss
   entry sends its miss again.
#. The walker restarts an overlapped context from the root with the new
   epoch. The tag engine takes every leaf the walker hands it, without a
   receipt check that could refuse it. A leaf that an operation overlapped
   after it left the walker keeps its old epoch, so the slice drops it and
   the slice miss entry sends the walk again. The message model refuses the
   handoff instead and restarts the walk in the walker, which costs one
   walk less but reaches the same state.
#. The tag engine never discards an overlapped translation. It completes the
   join and sends it with its old epoch, the slice drops it, and the slice
   miss entry sends the walk again.
#. An install takes two S1 slots. In its own slot it reads the set and
   compares the superpage array for duplicates. Two cycles later, in S3, it
   removes the duplicates, picks the way or slot and writes in the S1 slot
   of that cycle, which S1 leaves free. The lookup in S2 in the write cycle
   read the RAM before the write, so the new entry is forwarded into its S3
   compare, and the way or slot that the install replaces is left out of
   that compare.
#. The miss entry stops taking merges in the write cycle, and its answers go
   out two cycles later from the waiters registered then. A miss whose S3
   compare came before the close merges in S4 and is answered. A later miss
   either hits on the installed entry or, if an operation has cleared it,
   takes a free entry or is parked. A miss right behind an allocating miss
   for the same page merges into the new entry in S4. A miss allocates only
   a free entry. A new miss does so only while more entries are free than
   parked misses and retries in flight claim, and a retry takes any free
   entry.
#. When the flash clear and an install address one valid flop in the same
   cycle, the install sets it. Only a fill that is current under the
   operation can write in that cycle, so the order is not needed for safety,
   and the pipeline model also passes with the clear winning. A set-read
   clear never meets an install, because both take S3.

The message model still assumes a simpler slice. It checks, installs and
answers a walk result in one step at receipt and stamps the answers with the
slice's ``done`` in every case. The two-slot install, the forwarding, the
close and the one-ahead epoch of rules 3, 4, 9 and 10 are checked in the
pipeline model only.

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

The first pipeline design wrote the RAM in S2 and answered the waiters and
freed the miss entry in S3. A lookup one cycle ahead of the install merged in
the cycle the waiters were answered and was never answered. That is the one
real design fault the models found. The RTL closes the entry in the write
cycle and answers two cycles later, and the row that answers in the write
cycle shows the same fault in the current model. The earlier pipeline model
had two sets, so its sweep ended before the throttle could act, and its one
miss entry could not show a second entry opened for the page. The current
model reaches both.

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
   * - Slice write checked only at receipt, or at its S1 pick (rule 3, R6)
     - A fill checked before the operation reaches the slice is picked in
       the cycle before it, writes its line in the cycle after the flash
       clear and survives the acknowledgment
     - No stale entry after the acknowledgment
   * - Slice write checked only against the channel in the write cycle
       (rule 3, R6)
     - The operation is flashed, acknowledged and completed while the fill
       flies from S1 to S3, so the channel is empty when the fill writes
     - No stale entry after the acknowledgment
   * - No forwarding to the lookup in S2 (rule 9)
     - The lookup read the RAM in the cycle before the write, and S3 pairs
       the newly set valid flop with the old line, which was behind a clear
       flop
     - No hit behind a clear valid flop
   * - Miss entry closed at the install's S1 pick (rule 10)
     - A lookup that compares in the cycle after the pick finds no open
       entry and opens a second walk while the install is in flight
     - No miss allocated while its fill is installing
   * - Waiters answered and the entry freed in the write cycle (rule 10)
     - A lookup one cycle ahead of the install merges in S4 in the write
       cycle, into the entry being freed, and is never answered
     - Waiters only on a busy miss entry
   * - No merge behind an allocating miss (rule 10)
     - Of two misses in consecutive cycles, the second compares in the cycle
       the first allocates and opens a second entry for the page
     - One open miss entry for the page
   * - Slice acknowledges while the last set read is in S2 or S3 (rule 5)
     - The page's line is still valid in the acknowledgment cycle
     - No stale entry at the acknowledgment
   * - Slice hit during the operation stamped with the operation's epoch
       (rule 5)
     - A version 0 hit ahead of the set read carries the new epoch
     - Stale hit carries the old epoch

Stamping a forwarded slice fill with the operation in progress instead of
``done`` passed the message model, so rule 4 is conservative there. Array
reads must use ``done``. A copy of the message model in which the slice
keeps the epoch of a walk result one ahead also passed (8,351,642 states),
which supports the exception in rule 4. Letting the flash clear win over the
install set passed the pipeline model (rule 11).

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
     - 141,578
     - 10,193,616
     - 164 s

Most of the time of each model goes into proving the liveness property,
which runs largely on one thread. Runs of the pipeline model on a shared
machine took from 139 to 164 s.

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

The pipeline model leaves out the superpage array, PLRU (an install that
finds neither a duplicate nor an invalid way takes way 0), faults, stores,
walk-required misses and more than one core. It runs one operation, which
always covers the page, so the too-old drop and the refresh of a held fill
at the acknowledgment do not arise. A hit always finds room on the fill
link, because the RTL reserves it in S1. A walk takes any number of cycles,
and the walker applies the operation in any cycle after it is issued. At
most one of the PTE change, the issue, the delivery to the slice, the
walker's step and the completion happens in one cycle.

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
   it reaches S4 in the install's write cycle. Expected: the lookup merges
   into the miss entry and is answered by the walk fill, and no second walk
   starts.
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
   RAM, install the new translation and look the page up so that the lookup
   is in S2 in the write cycle, and again one cycle earlier. Expected: the
   lookup in S2 hits with the new translation from the forwarding register,
   and the earlier one misses and is answered by the walk fill.
#. Install around the operation's first cycle: pick the install of a fill
   begun before a covering operation one, two and three cycles before the
   operation reaches the slice, for each kind of operation. Expected: an
   install whose write falls in or after the first cycle is aborted and
   the walk is sent again, and one whose write falls before it is cleared
   by the flash clear or the set read. No translation of the old PTE
   carries the new epoch or survives the acknowledgment. Repeat with a
   flash-only operation that is acknowledged and taken off the channel
   before the write, which must also be aborted.
#. Misses in consecutive cycles: send two misses to one page in consecutive
   cycles. Expected: one walk, whose fill answers both.
#. Walk answer held across an operation: hold the fill link while a walk
   answer waits, start an operation that clears the installed line, and
   send a miss to the page from another core. Expected: the miss takes a
   new miss entry, or parks when none is free, and is answered by a new
   walk. The held answer carries the epoch before the operation.
