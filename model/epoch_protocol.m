-- Invalidation and epoch protocol

const
  NumCores : 2;
  MaxOps : 5;
  Window : 4;

type
  Core : 0..NumCores - 1;
  Version : 0..1;
  OpNum : 0..MaxOps;
  Target : enum { TargetL1A, TargetL1B, TargetSlice, TargetWalker, TargetTag };

  -- Checking aid only. A translation is Covered once a covering operation
  -- is issued after its walk began, and Expired once that operation completes.
  Standing : enum { Current, Covered, Expired };

  Item : record
    version : Version;
    epoch : OpNum;
    standing : Standing;
  end;

  Entry : record
    valid : boolean;
    version : Version;
    standing : Standing;
  end;

  MissState : enum { MissFree, MissSent, MissAnswer };
  SweepPhase : enum { SweepIdle, SweepStarted, SweepDone };
  WalkState : enum { WalkIdle, WalkRead, WalkLeaf };

  L1 : record
    entry : Entry;
    miss : MissState;
    copy : Item;
    waiting : boolean;
  end;

  TargetState : record
    done : OpNum;
    pending : boolean;
    acked : boolean;
  end;

  Context : record
    state : WalkState;
    epoch : OpNum;
    standing : Standing;
    version : Version;
  end;

var
  memory : Version;
  written : boolean;
  fenceWanted : boolean;

  issued : OpNum;
  completed : OpNum;
  overlaps : array [OpNum] of boolean;
  targets : array [Target] of TargetState;

  l1 : array [Core] of L1;
  request : array [Core] of boolean;
  fill : array [Core] of Item;

  sliceEntry : Entry;
  sliceWaiters : array [Core] of boolean;
  sliceWalking : boolean;
  slicePhase : SweepPhase;
  walkRequest : boolean;

  walker : Context;
  tagBusy : boolean;
  tagItem : Item;
  tagFill : Item;

  guardOp : OpNum;
  safeVersion : Version;

function l1Target(c : Core) : Target;
begin
  if c = 0 then
    return TargetL1A;
  end;
  return TargetL1B;
end;

-- Receipt check
-- The item has applied every operation up to its epoch. The receiver must
-- check every later one it has finished or started. An item one ahead comes
-- from a holder that finished the next operation first.
function accepts(t : Target; epoch : OpNum; inProgress : boolean) : boolean;
var
  top : OpNum;
begin
  if epoch > targets[t].done + 1 then
    error "item more than one epoch ahead of its receiver";
  end;
  if targets[t].done >= epoch & targets[t].done - epoch > Window then
    return false;
  end;
  top := targets[t].done;
  if inProgress then
    top := top + 1;
  end;
  for j : OpNum do
    if j > epoch & j <= top & j + Window > targets[t].done & overlaps[j] then
      return false;
    end;
  end;
  return true;
end;

procedure checkCurrent(version : Version; standing : Standing);
begin
  assert version >= safeVersion "stale version used after acknowledgment";
  assert standing != Expired "walk begun before a completed invalidation used";
end;

procedure age(var standing : Standing; before : Standing; after : Standing);
begin
  if !isundefined(standing) then
    if standing = before then
      standing := after;
    end;
  end;
end;

-- Advance every translation in the model from one standing to the next
procedure ageAll(before : Standing; after : Standing);
begin
  for c : Core do
    age(l1[c].entry.standing, before, after);
    age(l1[c].copy.standing, before, after);
    age(fill[c].standing, before, after);
  end;
  age(sliceEntry.standing, before, after);
  age(walker.standing, before, after);
  age(tagItem.standing, before, after);
  age(tagFill.standing, before, after);
end;

procedure clearItem(var item : Item);
begin
  undefine item;
end;

startstate
begin
  memory := 0;
  written := false;
  fenceWanted := false;
  issued := 0;
  completed := 0;
  for j : OpNum do
    overlaps[j] := false;
  end;
  for t : Target do
    targets[t].done := 0;
    targets[t].pending := false;
    targets[t].acked := false;
  end;
  for c : Core do
    l1[c].entry.valid := false;
    undefine l1[c].entry.version;
    undefine l1[c].entry.standing;
    l1[c].miss := MissFree;
    undefine l1[c].copy;
    l1[c].waiting := false;
    request[c] := false;
    undefine fill[c];
    sliceWaiters[c] := false;
  end;
  sliceEntry.valid := false;
  undefine sliceEntry.version;
  undefine sliceEntry.standing;
  sliceWalking := false;
  slicePhase := SweepIdle;
  walkRequest := false;
  walker.state := WalkIdle;
  undefine walker.epoch;
  undefine walker.standing;
  undefine walker.version;
  tagBusy := false;
  undefine tagItem;
  undefine tagFill;
  guardOp := 0;
  safeVersion := 0;
end;

-- Software PTE write and fence

rule "software changes the PTE"
  !written
==>
begin
  memory := 1;
  written := true;
  fenceWanted := true;
end;

ruleset covering : boolean do
  rule "controller starts an operation"
    issued = completed & issued < MaxOps
  ==>
  begin
    issued := issued + 1;
    overlaps[issued] := covering;
    if covering then
      ageAll(Current, Covered);
    end;
    if covering & fenceWanted then
      guardOp := issued;
      fenceWanted := false;
    end;
    for t : Target do
      targets[t].pending := true;
      targets[t].acked := false;
    end;
  end;
end;

rule "controller completes the operation"
  issued > completed & forall t : Target do targets[t].acked endforall
==>
begin
  completed := issued;
  ageAll(Covered, Expired);
  if guardOp = completed then
    safeVersion := 1;
  end;
  for t : Target do
    targets[t].acked := false;
  end;
end;

-- Core and L1

ruleset c : Core do
  rule "core hits in its L1"
    !l1[c].waiting & l1[c].entry.valid
  ==>
  begin
    checkCurrent(l1[c].entry.version, l1[c].entry.standing);
  end;

  rule "core misses in its L1"
    !l1[c].waiting & !l1[c].entry.valid
  ==>
  begin
    assert l1[c].miss = MissFree "miss entry busy without a waiter";
    assert !request[c] "request link already full";
    l1[c].waiting := true;
    l1[c].miss := MissSent;
    request[c] := true;
  end;

  rule "L1 receives a fill"
    !isundefined(fill[c].epoch)
  ==>
  begin
    if l1[c].miss != MissSent then
      error "fill without a sent miss";
    end;
    if accepts(l1Target(c), fill[c].epoch, false) then
      checkCurrent(fill[c].version, fill[c].standing);
      l1[c].entry.valid := true;
      l1[c].entry.version := fill[c].version;
      l1[c].entry.standing := fill[c].standing;
      l1[c].miss := MissAnswer;
      l1[c].copy := fill[c];
      l1[c].copy.epoch := targets[l1Target(c)].done;
    else
      assert !request[c] "request link already full";
      request[c] := true;
    end;
    clearItem(fill[c]);
  end;

  rule "L1 answers the waiting request"
    l1[c].miss = MissAnswer
  ==>
  begin
    checkCurrent(l1[c].copy.version, l1[c].copy.standing);
    l1[c].waiting := false;
    l1[c].miss := MissFree;
    clearItem(l1[c].copy);
  end;

  -- Clear in flops, drop a held copy that the operation covers
  rule "L1 applies the operation"
    targets[l1Target(c)].pending
  ==>
  begin
    if overlaps[issued] then
      l1[c].entry.valid := false;
      undefine l1[c].entry.version;
      undefine l1[c].entry.standing;
      if l1[c].miss = MissAnswer then
        l1[c].miss := MissSent;
        clearItem(l1[c].copy);
        assert !request[c] "request link already full";
        request[c] := true;
      end;
    elsif l1[c].miss = MissAnswer then
      if l1[c].copy.epoch + 1 = issued then
        l1[c].copy.epoch := issued;
      end;
    end;
    targets[l1Target(c)].done := issued;
    targets[l1Target(c)].pending := false;
    targets[l1Target(c)].acked := true;
  end;
end;

-- L2 slice

ruleset c : Core do
  rule "slice looks up a miss"
    request[c]
  ==>
  begin
    request[c] := false;
    if sliceEntry.valid then
      assert isundefined(fill[c].epoch) "fill link already full";
      fill[c].version := sliceEntry.version;
      fill[c].standing := sliceEntry.standing;
      fill[c].epoch := targets[TargetSlice].done;
    elsif sliceWalking then
      assert !sliceWaiters[c] "core already waits on the miss entry";
      sliceWaiters[c] := true;
    else
      assert !walkRequest "walk request already queued";
      sliceWalking := true;
      sliceWaiters[c] := true;
      walkRequest := true;
    end;
  end;
end;

rule "slice receives a walk fill"
  !isundefined(tagFill.epoch)
==>
begin
  if !sliceWalking then
    error "walk fill without a miss entry";
  end;
  if accepts(TargetSlice, tagFill.epoch, slicePhase != SweepIdle) then
    checkCurrent(tagFill.version, tagFill.standing);
    sliceEntry.valid := true;
    sliceEntry.version := tagFill.version;
    sliceEntry.standing := tagFill.standing;
    for c : Core do
      if sliceWaiters[c] then
        assert isundefined(fill[c].epoch) "fill link already full";
        fill[c].version := tagFill.version;
        fill[c].standing := tagFill.standing;
        fill[c].epoch := targets[TargetSlice].done;
        sliceWaiters[c] := false;
      end;
    end;
    sliceWalking := false;
  else
    assert !walkRequest "walk request already queued";
    walkRequest := true;
  end;
  clearItem(tagFill);
end;

rule "slice starts the operation"
  targets[TargetSlice].pending & slicePhase = SweepIdle
==>
begin
  slicePhase := SweepStarted;
end;

rule "slice sweeps the page's set"
  slicePhase = SweepStarted
==>
begin
  if overlaps[issued] then
    sliceEntry.valid := false;
    undefine sliceEntry.version;
    undefine sliceEntry.standing;
  end;
  slicePhase := SweepDone;
end;

rule "slice acknowledges the operation"
  slicePhase = SweepDone
==>
begin
  slicePhase := SweepIdle;
  targets[TargetSlice].done := issued;
  targets[TargetSlice].pending := false;
  targets[TargetSlice].acked := true;
end;

-- Walker and tag join

rule "walker takes a walk"
  walkRequest
==>
begin
  if walker.state != WalkIdle then
    error "walk request while the context is busy";
  end;
  walkRequest := false;
  walker.state := WalkRead;
  walker.epoch := targets[TargetWalker].done;
  walker.standing := Current;
end;

rule "walker reads the leaf"
  walker.state = WalkRead
==>
begin
  walker.version := memory;
  walker.state := WalkLeaf;
end;

-- Refuse a handoff that the tag engine would drop, and restart the walk
-- from the root because the walker still owns it.
rule "walker hands the leaf to the tag engine"
  walker.state = WalkLeaf & !tagBusy
==>
begin
  if accepts(TargetTag, walker.epoch, false) then
    tagBusy := true;
    tagItem.version := walker.version;
    tagItem.standing := walker.standing;
    tagItem.epoch := targets[TargetTag].done;
    walker.state := WalkIdle;
    undefine walker.epoch;
    undefine walker.standing;
    undefine walker.version;
  else
    walker.state := WalkRead;
    walker.epoch := targets[TargetWalker].done;
    walker.standing := Current;
    undefine walker.version;
  end;
end;

rule "walker applies the operation"
  targets[TargetWalker].pending
==>
begin
  if walker.state != WalkIdle then
    if overlaps[issued] then
      walker.state := WalkRead;
      walker.epoch := issued;
      walker.standing := Current;
      undefine walker.version;
    elsif walker.epoch + 1 = issued then
      walker.epoch := issued;
    end;
  end;
  targets[TargetWalker].done := issued;
  targets[TargetWalker].pending := false;
  targets[TargetWalker].acked := true;
end;

rule "tag engine joins and sends the fill"
  tagBusy & isundefined(tagFill.epoch)
==>
begin
  tagFill := tagItem;
  tagBusy := false;
  clearItem(tagItem);
end;

-- Keep a covered item at its old epoch so that the slice drops it and its
-- miss entry sends the walk again.
rule "tag engine applies the operation"
  targets[TargetTag].pending
==>
begin
  if tagBusy & !overlaps[issued] & tagItem.epoch + 1 = issued then
    tagItem.epoch := issued;
  end;
  targets[TargetTag].done := issued;
  targets[TargetTag].pending := false;
  targets[TargetTag].acked := true;
end;

-- Properties

invariant "no stale L1 entry"
  forall c : Core do
    l1[c].entry.valid -> (l1[c].entry.version >= safeVersion & l1[c].entry.standing != Expired)
  endforall;

invariant "no stale slice entry"
  sliceEntry.valid -> (sliceEntry.version >= safeVersion & sliceEntry.standing != Expired);

invariant "waiter has a miss entry"
  forall c : Core do
    l1[c].waiting = (l1[c].miss != MissFree)
  endforall;

-- Quiet means every request answered, every operation complete and
-- nothing in flight. Reaching it from every state also rules out livelock.
liveness "system returns to quiet"
  completed = issued
  & !walkRequest
  & walker.state = WalkIdle
  & !tagBusy
  & isundefined(tagFill.epoch)
  & forall c : Core do
      !l1[c].waiting & !request[c] & isundefined(fill[c].epoch)
    endforall;
