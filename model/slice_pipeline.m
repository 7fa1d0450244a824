-- L2 slice pipeline

const
  NumSets : 3;
  NumWays : 2;
  NumEntries : 2;
  MaxLookups : 2;
  SweepShare : 2;
  SweepWindow : 5;
  Garbage : 2;

type
  SetIndex : 0..NumSets - 1;
  SweepPointer : 0..NumSets;
  WayIndex : 0..NumWays - 1;
  EntryIndex : 0..NumEntries - 1;
  EntryChoice : 0..NumEntries;
  SlotIndex : 0..SweepWindow - 2;
  SlotCount : 0..SweepWindow - 1;
  Version : 0..Garbage;
  Epoch : 0..1;
  LookupCount : 0..MaxLookups;

  Tag : enum { TagPage, TagOther };
  StageKind : enum { StageEmpty, StageLookup, StageRead, StageInstall };
  OpKind : enum { OpFlash, OpSet, OpSweep };
  Event : enum { EventNone, EventWrite, EventIssue, EventSliceSees, EventWalkerApplies,
                 EventComplete };
  SliceState : enum { SliceIdle, SliceBusy, SliceAcked };
  HoldState : enum { HoldIdle, HoldCheck, HoldRead, HoldFlight, HoldClose, HoldSend };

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
    data : array [WayIndex] of Line;
    retry : boolean;
    matched : array [EntryIndex] of boolean;
    sameAsLast : boolean;
  end;

  MissEntry : record
    valid : boolean;
    open : boolean;
    waiters : LookupCount;
    walking : boolean;
    walk : Item;
  end;

  Hold : record
    state : HoldState;
    entry : EntryIndex;
    item : Item;
    epoch : Epoch;
    stale : boolean;
  end;

  Link : record
    entry : EntryIndex;
    item : Item;
  end;

var
  opKind : OpKind;
  pageSet : SetIndex;
  ram : array [SetIndex] of array [WayIndex] of Line;
  valid : array [SetIndex] of array [WayIndex] of boolean;

  s2 : Stage;
  s3 : Stage;
  s4 : Stage;
  forward : boolean;
  forwardWay : WayIndex;
  forwardVersion : Version;

  requests : LookupCount;
  parked : LookupCount;
  credit : LookupCount;
  outstanding : LookupCount;
  lastAlloc : boolean;
  lastIndex : EntryIndex;

  entries : 1..NumEntries;
  miss : array [EntryIndex] of MissEntry;
  link : Link;
  hold : Hold;

  memory : Version;
  written : boolean;
  issued : boolean;
  walkerDone : boolean;
  completed : boolean;

  slice : SliceState;
  readsLeft : boolean;
  sweepNext : SweepPointer;
  sweepSlots : array [SlotIndex] of boolean;

procedure clearStage(var stage : Stage);
begin
  undefine stage;
  stage.kind := StageEmpty;
end;

-- Start or restart the walk of a miss entry
-- The request carries the slice's epoch, and a walker that has applied the
-- operation reads the new PTE under its own.
procedure startWalk(e : EntryIndex; requestEpoch : Epoch);
begin
  assert !miss[e].walking "second walk for one miss entry";
  miss[e].walking := true;
  miss[e].walk.version := memory;
  if walkerDone then
    miss[e].walk.epoch := 1;
  else
    miss[e].walk.epoch := requestEpoch;
  end;
end;

function pageInstalled() : boolean;
begin
  for w : WayIndex do
    if valid[pageSet][w] & ram[pageSet][w].tag = TagPage then
      return true;
    end;
  end;
  return false;
end;

function staleLineValid() : boolean;
begin
  for s : SetIndex do
    for w : WayIndex do
      if valid[s][w] & ram[s][w].tag = TagPage & ram[s][w].version != 1 then
        return true;
      end;
    end;
  end;
  return false;
end;

ruleset set : SetIndex; way : WayIndex; stale : boolean; othersValid : boolean; kind : OpKind;
        inUse : 1..NumEntries do
  startstate
  begin
    opKind := kind;
    entries := inUse;
    pageSet := set;
    for s : SetIndex do
      for w : WayIndex do
        ram[s][w].tag := TagOther;
        ram[s][w].version := 0;
        valid[s][w] := s != set | othersValid;
      end;
    end;

    -- Leave the page's old line in the RAM, valid or behind a clear flop
    ram[set][way].tag := TagPage;
    valid[set][way] := stale;
    if !stale then
      ram[set][way].version := Garbage;
    end;

    clearStage(s2);
    clearStage(s3);
    clearStage(s4);
    forward := false;
    undefine forwardWay;
    undefine forwardVersion;
    requests := 0;
    parked := 0;
    credit := 0;
    outstanding := 0;
    lastAlloc := false;
    undefine lastIndex;
    for e : EntryIndex do
      miss[e].valid := false;
      miss[e].open := false;
      miss[e].waiters := 0;
      miss[e].walking := false;
      undefine miss[e].walk;
    end;
    undefine link;
    undefine hold;
    hold.state := HoldIdle;
    memory := 0;
    written := false;
    issued := false;
    walkerDone := false;
    completed := false;
    slice := SliceIdle;
    readsLeft := false;
    undefine sweepNext;
    for i : SlotIndex do
      sweepSlots[i] := false;
    end;
  end;
end;

ruleset newLookup : boolean; walkReturn : EntryChoice; linkReady : boolean; event : Event do
  rule "clock"
  var
    start : boolean;
    seen : boolean;
    visible : boolean;
    applied : Epoch;
    ack : boolean;
    holdBefore : HoldState;
    hitNow : boolean;
    openBefore : array [EntryIndex] of boolean;
    waitersBefore : array [EntryIndex] of LookupCount;
    s4Lookup : boolean;
    writeSlot : boolean;
    installWanted : boolean;
    sendWant : boolean;
    freeCount : 0..NumEntries;
    freeIndex : EntryIndex;
    retries : LookupCount;
    retryOk : boolean;
    lookupOk : boolean;
    othersWaiting : boolean;
    used : SlotCount;
    readValid : boolean;
    readGrant : boolean;
    installGrant : boolean;
    retryGrant : boolean;
    lookupGrant : boolean;
    sweep : boolean;
    readSet : SetIndex;
    lastRead : boolean;
    merge : boolean;
    mergeIndex : EntryIndex;
    alloc : boolean;
    park : boolean;
    free : boolean;
    answered : LookupCount;
    hit : boolean;
    hitVersion : Version;
    missed : boolean;
    wayClear : array [WayIndex] of boolean;
    fill : boolean;
    target : WayIndex;
    found : boolean;
    capture : boolean;
    captureVersion : Version;
    next2 : Stage;
  begin
    -- Sample the operation at the slice
    -- The receipt check also finds it in the history, the write guard only on the channel.
    start := event = EventSliceSees & issued & slice = SliceIdle;
    seen := start | slice != SliceIdle;
    visible := seen & !completed;
    if slice = SliceAcked then
      applied := 1;
    else
      applied := 0;
    end;
    ack := slice = SliceBusy & !readsLeft & s2.kind != StageRead & s3.kind != StageRead;

    -- Snapshot registered state
    holdBefore := hold.state;
    hitNow := false;
    if holdBefore != HoldIdle & holdBefore != HoldCheck then
      hitNow := visible & hold.epoch = 0;
    end;
    for e : EntryIndex do
      openBefore[e] := miss[e].valid & miss[e].open;
      waitersBefore[e] := miss[e].waiters;
    end;
    s4Lookup := s4.kind = StageLookup;

    -- Count free entries and retries in flight
    freeCount := 0;
    undefine freeIndex;
    for e : EntryIndex do
      if !miss[e].valid & e < entries then
        if freeCount = 0 then
          freeIndex := e;
        end;
        freeCount := freeCount + 1;
      end;
    end;
    retries := 0;
    if s2.kind = StageLookup & s2.retry then
      retries := retries + 1;
    end;
    if s3.kind = StageLookup & s3.retry then
      retries := retries + 1;
    end;
    if s4Lookup & s4.retry then
      retries := retries + 1;
    end;

    -- Collect S1 candidates
    writeSlot := s3.kind = StageInstall;
    installWanted := holdBefore = HoldRead;
    sendWant := false;
    if holdBefore = HoldSend then
      sendWant := waitersBefore[hold.entry] > 0;
    end;
    retryOk := parked > 0 & (credit > 0 | freeCount > retries) & !sendWant;
    lookupOk := requests > 0 & !sendWant;
    othersWaiting := installWanted | retryOk | lookupOk;

    -- Throttle the sweep over the last five slots
    sweep := opKind = OpSweep;
    used := 0;
    for i : SlotIndex do
      if sweepSlots[i] then
        used := used + 1;
      end;
    end;
    if start then
      readValid := opKind != OpFlash;
    else
      readValid := slice = SliceBusy & readsLeft;
    end;
    readValid := readValid & (!sweep | used < SweepShare | !othersWaiting);
    undefine readSet;
    if readValid then
      if sweep & !start then
        readSet := sweepNext;
      elsif sweep then
        readSet := 0;
      else
        readSet := pageSet;
      end;
      lastRead := !sweep | readSet = NumSets - 1;
    end;

    -- Grant S1 to an invalidation read, install, parked miss or new lookup
    readGrant := !writeSlot & readValid;
    installGrant := !writeSlot & !readValid & installWanted;
    retryGrant := !writeSlot & !readValid & !installWanted & retryOk;
    lookupGrant := !writeSlot & !readValid & !installWanted & !retryOk & lookupOk;

    -- Check the lines at the acknowledgment
    if ack then
      assert !staleLineValid() "stale line valid at the acknowledgment";
    end;

    -- Merge, allocate or park in S4
    merge := false;
    alloc := false;
    park := false;
    undefine mergeIndex;
    if s4Lookup then
      if s4.sameAsLast & lastAlloc then
        merge := true;
        mergeIndex := lastIndex;
      else
        for e : EntryIndex do
          if s4.matched[e] & !merge then
            merge := true;
            mergeIndex := e;
          end;
        end;
      end;
      if merge then
        assert miss[mergeIndex].valid "merge into a free miss entry";
        miss[mergeIndex].waiters := miss[mergeIndex].waiters + 1;
      elsif freeCount > 0 & (s4.retry | freeCount > parked + retries) then
        assert !pageInstalled() "miss allocated while its page is installed";
        assert holdBefore != HoldCheck & holdBefore != HoldRead & holdBefore != HoldFlight
          "miss allocated while a fill of its page is installing";
        alloc := true;
        miss[freeIndex].valid := true;
        miss[freeIndex].open := true;
        miss[freeIndex].waiters := 1;
        startWalk(freeIndex, applied);
      else
        park := true;
        parked := parked + 1;
      end;
    end;
    lastAlloc := alloc;
    if alloc then
      lastIndex := freeIndex;
    else
      undefine lastIndex;
    end;

    -- Compare in S3 against the valid flops as they are now
    answered := 0;
    missed := false;
    for w : WayIndex do
      wayClear[w] := false;
    end;
    fill := false;
    capture := false;
    if s3.kind = StageLookup then
      hit := false;
      if forward then
        hit := true;
        hitVersion := forwardVersion;
      else
        for w : WayIndex do
          if valid[s3.set][w] & s3.data[w].tag = TagPage & !hit then
            hit := true;
            hitVersion := s3.data[w].version;
          end;
        end;
      end;
      if hit then
        assert hitVersion != Garbage "hit on a line behind a clear valid flop";
        assert hitVersion = 1 | applied = 0 "stale hit stamped with the new epoch";
        answered := 1;
      else
        missed := true;
        for e : EntryIndex do
          s3.matched[e] := openBefore[e];
        end;
        s3.sameAsLast := s4Lookup;
      end;
    elsif s3.kind = StageRead then
      for w : WayIndex do
        if valid[s3.set][w] & s3.data[w].tag = TagPage & !(forward & forwardWay = w) then
          wayClear[w] := true;
        end;
      end;
    elsif s3.kind = StageInstall then
      assert holdBefore = HoldFlight "install in S3 without a held fill";
      if hold.stale | hitNow then
        -- Abort the write and send the walk again
        startWalk(hold.entry, applied);
        hold.state := HoldIdle;
        undefine hold.entry;
        undefine hold.item;
        undefine hold.epoch;
        undefine hold.stale;
      else
        -- Place on a duplicate, else the first invalid way, else way 0
        found := false;
        target := 0;
        for w : WayIndex do
          if valid[s3.set][w] & s3.data[w].tag = TagPage & !found then
            found := true;
            target := w;
          end;
        end;
        for w : WayIndex do
          if !valid[s3.set][w] & !found then
            found := true;
            target := w;
          end;
        end;
        for w : WayIndex do
          if valid[s3.set][w] & s3.data[w].tag = TagPage & w != target then
            wayClear[w] := true;
          end;
        end;
        fill := true;
        ram[s3.set][target].tag := TagPage;
        ram[s3.set][target].version := hold.item.version;
        miss[hold.entry].open := false;
        if s2.kind != StageEmpty then
          capture := s2.set = s3.set;
          captureVersion := hold.item.version;
        end;
        hold.state := HoldClose;
      end;
    end;

    -- Apply the flash clear, then the S3 clears, then the install set
    if start & opKind = OpFlash then
      for w : WayIndex do
        if ram[pageSet][w].tag = TagPage then
          valid[pageSet][w] := false;
        end;
      end;
    end;
    if s3.kind != StageEmpty then
      for w : WayIndex do
        if wayClear[w] then
          valid[s3.set][w] := false;
        end;
      end;
      if fill then
        valid[s3.set][target] := true;
      end;
    end;

    -- Step the held fill
    free := false;
    if holdBefore = HoldIdle then
      if !isundefined(link.entry) then
        hold.state := HoldCheck;
        hold.entry := link.entry;
        hold.item := link.item;
        hold.stale := false;
        undefine link;
      end;
    elsif holdBefore = HoldCheck then
      if hold.item.epoch = 0 & seen then
        -- Drop at receipt and send the walk again
        startWalk(hold.entry, applied);
        hold.state := HoldIdle;
        undefine hold.entry;
        undefine hold.item;
        undefine hold.stale;
      else
        hold.state := HoldRead;
        if hold.item.epoch > applied then
          hold.epoch := hold.item.epoch;
        else
          hold.epoch := applied;
        end;
      end;
    elsif holdBefore = HoldRead then
      if installGrant then
        hold.state := HoldFlight;
      end;
    elsif holdBefore = HoldClose then
      hold.state := HoldSend;
    elsif holdBefore = HoldSend & linkReady then
      -- Answer the waiters as registered, because a merge in S4 lands at the clock edge
      assert hold.item.version = 1 | hold.epoch = 0 "stale fill answered with the new epoch";
      answered := answered + waitersBefore[hold.entry];
      free := true;
      miss[hold.entry].valid := false;
      miss[hold.entry].waiters := miss[hold.entry].waiters - waitersBefore[hold.entry];
      hold.state := HoldIdle;
      undefine hold.entry;
      undefine hold.item;
      undefine hold.epoch;
      undefine hold.stale;
    end;

    -- Mark the held fill stale under the operation
    if hitNow & hold.state != HoldIdle then
      hold.stale := true;
    end;
    outstanding := outstanding - answered;

    -- Read the RAM in S1 and pop the picked source
    clearStage(next2);
    if readGrant then
      next2.kind := StageRead;
      next2.set := readSet;
    elsif installGrant then
      next2.kind := StageInstall;
      next2.set := pageSet;
    elsif retryGrant then
      next2.kind := StageLookup;
      next2.set := pageSet;
      next2.retry := true;
      parked := parked - 1;
    elsif lookupGrant then
      next2.kind := StageLookup;
      next2.set := pageSet;
      next2.retry := false;
      requests := requests - 1;
    end;
    if next2.kind != StageEmpty then
      for w : WayIndex do
        next2.data[w] := ram[next2.set][w];
      end;
    end;

    -- Track the operation
    if start then
      slice := SliceBusy;
      readsLeft := opKind != OpFlash;
      if sweep then
        sweepNext := 0;
      end;
    end;
    if readGrant then
      if lastRead then
        readsLeft := false;
        undefine sweepNext;
      else
        sweepNext := readSet + 1;
      end;
    end;
    if ack then
      slice := SliceAcked;
    end;
    for i := SweepWindow - 2 to 1 by -1 do
      sweepSlots[i] := sweepSlots[i - 1];
    end;
    sweepSlots[0] := readGrant & sweep;

    -- Give parked misses their retry credit
    if alloc | free then
      credit := parked;
    elsif retryGrant & credit > 0 then
      credit := credit - 1;
    end;

    -- Advance the stages
    if missed then
      s4 := s3;
      undefine s4.data;
    else
      clearStage(s4);
    end;
    s3 := s2;
    s2 := next2;
    forward := capture;
    if capture then
      forwardWay := target;
      forwardVersion := captureVersion;
    else
      undefine forwardWay;
      undefine forwardVersion;
    end;

    -- Apply inputs that only set up later cycles
    if event = EventWrite & !written then
      memory := 1;
      written := true;
    end;
    if event = EventIssue & written & !issued then
      issued := true;
    end;

    -- Complete the operation once the slice and the walker have acknowledged
    if event = EventComplete & slice = SliceAcked & walkerDone then
      completed := true;
    end;

    -- Restart covered walks when the walker applies the operation
    if event = EventWalkerApplies & issued & !walkerDone then
      walkerDone := true;
      for e : EntryIndex do
        if miss[e].walking & miss[e].walk.epoch = 0 then
          miss[e].walk.epoch := 1;
          miss[e].walk.version := memory;
        end;
      end;
    end;

    -- Return a walk and take a new lookup
    if walkReturn < NumEntries & isundefined(link.entry) then
      if miss[walkReturn].walking then
        link.entry := walkReturn;
        link.item := miss[walkReturn].walk;
        miss[walkReturn].walking := false;
        undefine miss[walkReturn].walk;
      end;
    end;
    if newLookup & outstanding < MaxLookups then
      requests := requests + 1;
      outstanding := outstanding + 1;
    end;
  end;
end;

-- Properties

invariant "no stale entry after the acknowledgment"
  slice = SliceAcked -> !staleLineValid();

invariant "waiters only on a busy miss entry"
  forall e : EntryIndex do
    !miss[e].valid -> miss[e].waiters = 0
  endforall;

invariant "one open miss entry for the page"
  forall e : EntryIndex do
    forall f : EntryIndex do
      (e != f & miss[e].valid & miss[e].open) -> !(miss[f].valid & miss[f].open)
    endforall
  endforall;

liveness "every lookup is answered and the operation completes"
  outstanding = 0 & (completed | !issued);
