-- L2 slice pipeline

const
  NumSets : 2;
  MaxLookups : 2;
  SweepShare : 2;
  SlotFrame : 5;
  Garbage : 2;

type
  SetIndex : 0..NumSets - 1;
  SweepPointer : 0..NumSets;
  Version : 0..Garbage;
  Epoch : 0..1;
  LookupCount : 0..MaxLookups;
  FrameSlot : 0..SlotFrame - 1;
  ShareCount : 0..SweepShare;

  Tag : enum { TagPage, TagOther };
  StageKind : enum { StageEmpty, StageLookup, StageSweep, StageInstall };
  MissState : enum { MissFree, MissWalking, MissFilling };

  Line : record
    tag : Tag;
    version : Version;
  end;

  Item : record
    version : Version;
    epoch : Epoch;
  end;

  Stage : record
    kind : StageKind;
    set : SetIndex;
    data : Line;
    item : Item;
    matched : boolean;
  end;

var
  pageSet : SetIndex;
  ram : array [SetIndex] of Line;
  valid : array [SetIndex] of boolean;

  s1 : Stage;
  s2 : Stage;
  s3 : Stage;
  s4 : Stage;

  requests : LookupCount;
  parked : LookupCount;
  outstanding : LookupCount;

  miss : MissState;
  waiters : LookupCount;

  walking : boolean;
  walkEpoch : Epoch;
  walkVersion : Version;
  walkerDone : boolean;
  fillBuffer : Item;

  memory : Version;
  written : boolean;

  issued : boolean;
  started : boolean;
  done : boolean;
  sweepNext : SweepPointer;
  frame : FrameSlot;
  sweepSlots : ShareCount;

procedure clearStage(var stage : Stage);
begin
  undefine stage;
  stage.kind := StageEmpty;
end;

procedure startWalk();
begin
  walking := true;
  walkVersion := memory;
  if walkerDone then
    walkEpoch := 1;
  else
    walkEpoch := 0;
  end;
end;

-- Stamp an answer with the epoch before the operation until the ack
function answerEpoch() : Epoch;
begin
  if done then
    return 1;
  end;
  return 0;
end;

function installInFlight() : boolean;
begin
  return s1.kind = StageInstall | s2.kind = StageInstall | s3.kind = StageInstall;
end;

ruleset set : SetIndex; stale : boolean do
  startstate
  begin
    pageSet := set;
    for s : SetIndex do
      ram[s].tag := TagOther;
      ram[s].version := 0;
      valid[s] := true;
    end;
    -- Leave the page's old line in the RAM behind a clear valid flop
    ram[set].tag := TagPage;
    valid[set] := stale;
    if !stale then
      ram[set].version := Garbage;
    end;
    clearStage(s1);
    clearStage(s2);
    clearStage(s3);
    clearStage(s4);
    requests := 0;
    parked := 0;
    outstanding := 0;
    miss := MissFree;
    waiters := 0;
    walking := false;
    undefine walkEpoch;
    undefine walkVersion;
    walkerDone := false;
    undefine fillBuffer;
    memory := 0;
    written := false;
    issued := false;
    started := false;
    done := false;
    sweepNext := 0;
    frame := 0;
    sweepSlots := 0;
  end;
end;

ruleset newLookup : boolean; walkReturns : boolean; opArrives : boolean; walkerApplies : boolean; write : boolean do
  rule "clock"
  var
    next1 : Stage;
    lookupWaits : boolean;
    fillWaits : boolean;
    sweepWants : boolean;
    answered : LookupCount;
    missBefore : MissState;
    waitersBefore : LookupCount;
  begin
    missBefore := miss;
    waitersBefore := waiters;

    -- Apply inputs that only set up later cycles
    if write & !written then
      memory := 1;
      written := true;
    end;

    -- S4: allocate, merge or park
    if s4.kind = StageLookup then
      if miss = MissWalking & s4.matched then
        waiters := waiters + 1;
      elsif miss = MissFree then
        assert !(valid[pageSet] & ram[pageSet].tag = TagPage) "miss allocated while the page is installed";
        assert !installInFlight() "miss allocated while its fill is installing";
        miss := MissWalking;
        waiters := 1;
        startWalk();
      else
        parked := parked + 1;
      end;
    elsif s4.kind = StageSweep & s4.set = NumSets - 1 then
      done := true;
    end;

    -- S3: tag compare, valid flops as they are now
    answered := 0;
    if s3.kind = StageLookup then
      if valid[s3.set] & s3.data.tag = TagPage then
        assert s3.data.version != Garbage "hit on a line behind a clear valid flop";
        assert s3.data.version = 1 | answerEpoch() = 0 "stale hit stamped with the new epoch";
        answered := 1;
        clearStage(s3);
      else
        s3.matched := missBefore != MissFree;
      end;
    elsif s3.kind = StageSweep then
      if s3.data.tag = TagPage then
        valid[s3.set] := false;
      end;
    elsif s3.kind = StageInstall then
      assert s3.item.version = 1 | answerEpoch() = 0 "stale fill stamped with the new epoch";
      answered := waitersBefore;
      waiters := 0;
      miss := MissFree;
    end;
    outstanding := outstanding - answered;

    -- S2: RAM access
    if s2.kind = StageLookup | s2.kind = StageSweep then
      s2.data := ram[s2.set];
    elsif s2.kind = StageInstall then
      ram[s2.set].tag := TagPage;
      ram[s2.set].version := s2.item.version;
      valid[s2.set] := true;
    end;

    -- S1: pick invalidation work, fill install, parked miss, new lookup
    clearStage(next1);
    fillWaits := !isundefined(fillBuffer.epoch);
    lookupWaits := requests > 0 | (parked > 0 & miss = MissFree) | fillWaits;
    sweepWants := started & sweepNext < NumSets & (sweepSlots < SweepShare | !lookupWaits);
    if sweepWants then
      next1.kind := StageSweep;
      next1.set := sweepNext;
      sweepNext := sweepNext + 1;
      if sweepSlots < SweepShare then
        sweepSlots := sweepSlots + 1;
      end;
    elsif fillWaits then
      if started & fillBuffer.epoch = 0 then
        assert !walking "second walk for one miss entry";
        startWalk();
      else
        next1.kind := StageInstall;
        next1.set := pageSet;
        next1.item := fillBuffer;
        miss := MissFilling;
      end;
      undefine fillBuffer;
    elsif parked > 0 & miss = MissFree then
      parked := parked - 1;
      next1.kind := StageLookup;
      next1.set := pageSet;
    elsif requests > 0 then
      requests := requests - 1;
      next1.kind := StageLookup;
      next1.set := pageSet;
    end;

    -- Advance the pipeline
    s4 := s3;
    s3 := s2;
    s2 := s1;
    s1 := next1;
    if s4.kind = StageInstall then
      clearStage(s4);
    elsif s4.kind != StageEmpty then
      undefine s4.data;
    end;

    -- Count sweep slots in frames of five
    if frame = SlotFrame - 1 then
      frame := 0;
      sweepSlots := 0;
    else
      frame := frame + 1;
    end;

    -- Operation starts the cycle after its descriptor arrives
    if opArrives & written & !issued then
      issued := true;
    elsif issued & !started then
      started := true;
    end;

    -- Walker restarts a covered walk when it applies the operation
    if walkerApplies & issued & !walkerDone then
      walkerDone := true;
      if walking then
        walkEpoch := 1;
        walkVersion := memory;
      end;
    end;

    -- Walk returns and new lookups arrive
    if walkReturns & walking & isundefined(fillBuffer.epoch) then
      fillBuffer.version := walkVersion;
      fillBuffer.epoch := walkEpoch;
      walking := false;
      undefine walkEpoch;
      undefine walkVersion;
    end;
    if newLookup & outstanding < MaxLookups then
      requests := requests + 1;
      outstanding := outstanding + 1;
    end;
  end;
end;

-- Properties

invariant "no stale entry after the acknowledgment"
  done -> forall s : SetIndex do
    (valid[s] & ram[s].tag = TagPage) -> ram[s].version = 1
  endforall;

invariant "waiters only on a busy miss entry"
  miss = MissFree -> waiters = 0;

liveness "every lookup is answered and the sweep finishes"
  outstanding = 0 & (done | !issued) & (walkerDone | !issued);
