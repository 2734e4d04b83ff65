-- Map protocol at message level: host, GC, trim, re-placement and erase

const
  NumLba: 2;
  NumSb: 5;
  SbSlots: 1;
  NumUnit: 5;
  Reserve: 1;
  NumCmd: 2;
  NumHandle: 2;
  NumGcBuf: 1;
  NumBuf: 3;
  QueueDepth: 5;
  AgeCap: 2;
  FailBudget: 1;
  UncBudget: 1;

  -- Map values past the last unit
  Unmapped: 5;
  Uncorrectable: 6;

  -- Protocol rules. Each one is cleared in a copy of this file by
  -- make model-rules to show the failure it prevents.
  PinUntilCopyDone: true;
  FailedEntryKeepsPins: true;
  EraseWaitsForReads: true;
  DiscardCasInTrim: true;
  UncJournaled: true;
  ReplaceDiscardWaits: true;
  ReplaceHeldForReads: true;
  ReplaceHeldUntilUnmapped: true;

type
  lba_t: 0..NumLba-1;
  sb_t: 0..NumSb-1;
  unit_t: 0..NumUnit-1;
  ppa_t: 0..NumUnit+1;
  cmd_t: 0..NumCmd-1;
  buf_t: 0..NumBuf-1;
  age_t: 0..AgeCap;
  qidx_t: 0..QueueDepth-1;
  qcount_t: 0..QueueDepth;
  pin_t: 0..NumCmd;

  stream_t: enum {HostStream, GcStream};
  unit_state_t: enum {UErased, UBound, UDone, UFailed};
  buf_state_t: enum {BFree, BFill, BStaged};
  sb_state_t: enum {SFree, SOpen, SClosed, SVictim, SDrain};
  cmd_state_t: enum {CIdle, CWrHold, CWrQ, CRdHold, CRdQ, CRdRsp, CRdFlash,
                     CRdHit, CRdCopy, CTrimHold, CTrimWalk, CFlush};
  expect_t: enum {ExpData, ExpUnmapped, ExpUnc};
  version_t: enum {VNever, VData, VTrim, VUnc};
  issuer_t: enum {IsCmd, IsReloc, IsReplace, IsWalker};
  reloc_state_t: enum {RIdle, RRead, RCasQ, RCasRsp};
  rep_state_t: enum {PIdle, PCasQ, PHeld};

  unit_r: record
    st: unit_state_t;
    stream: stream_t;
    staged: boolean;
    buf: buf_t;
    pins: pin_t;
    valid: boolean;
    lba: lba_t;
    age: age_t;
    fl_need: boolean;
    bar_need: boolean;
  end;

  buf_r: record
    st: buf_state_t;
    lba: lba_t;
    age: age_t;
  end;

  sb_r: record
    st: sb_state_t;
    next: 0..SbSlots;
  end;

  wp_r: record
    open: boolean;
    sb: sb_t;
  end;

  cmd_r: record
    st: cmd_state_t;
    lba: lba_t;
    handle: buf_t;
    older: array[cmd_t] of boolean;
    rd_ppa: ppa_t;
    rd_exp: expect_t;
    rd_age: age_t;
    rd_rep: boolean;
    rd_unit: unit_t;
    rd_buf: buf_t;
  end;

  qent_r: record
    who: issuer_t;
    cmd: cmd_t;
  end;

  reloc_r: record
    st: reloc_state_t;
    src: unit_t;
    buf: buf_t;
    lba: lba_t;
    unc: boolean;
    landed: boolean;
  end;

  rep_r: record
    st: rep_state_t;
    unit: unit_t;
    buf: buf_t;
    lba: lba_t;
    stream: stream_t;
    pins: pin_t;
    fl_need: boolean;
    bar_need: boolean;
  end;

  window_r: record
    active: boolean;
    cursor: 0..NumLba;
    cmd: cmd_t;
    queued: boolean;
  end;

var
  map: array[lba_t] of ppa_t;
  units: array[unit_t] of unit_r;
  bufs: array[buf_t] of buf_r;
  sbs: array[sb_t] of sb_r;
  wp: array[stream_t] of wp_r;
  cmds: array[cmd_t] of cmd_r;
  queue: array[qidx_t] of qent_r;
  qn: qcount_t;
  reloc: reloc_r;
  rep: rep_r;
  window: window_r;
  victim_active: boolean;
  victim: sb_t;
  fails_left: 0..FailBudget;
  uncs_left: 0..UncBudget;

  -- Ghost state for the checks
  cur: array[lba_t] of version_t;
  jrec_age: array[lba_t] of age_t;
  pend_age: array[lba_t] of age_t;
  done_valid: boolean;
  done_age: array[lba_t] of age_t;
  win_commit: array[lba_t] of boolean;

-- Helpers

function SbOf(u: unit_t): sb_t;
begin
  return u / SbSlots;
end;

function IsHandle(b: buf_t): boolean;
begin
  return b < NumHandle;
end;

function Bump(a: age_t): age_t;
begin
  if a = AgeCap then return AgeCap; else return a + 1; endif;
end;

function InWindow(l: lba_t): boolean;
begin
  return window.active & l >= window.cursor;
end;

function Uncommitted(c: cmd_t): boolean;
begin
  return cmds[c].st = CWrHold | cmds[c].st = CWrQ | cmds[c].st = CRdHold
       | cmds[c].st = CRdQ | cmds[c].st = CTrimHold | cmds[c].st = CTrimWalk;
end;

function IsTrim(c: cmd_t): boolean;
begin
  return cmds[c].st = CTrimHold | cmds[c].st = CTrimWalk;
end;

-- An older command that still blocks c at intake
function HeldByOlder(c: cmd_t): boolean;
begin
  return exists o: cmd_t do
    o != c & cmds[c].older[o] & Uncommitted(o)
    & (IsTrim(o) | IsTrim(c) | cmds[o].lba = cmds[c].lba)
  end;
end;

-- Host writes stop two superblocks above empty, GC one above while the
-- re-placement reserve is unused, so that neither takes the one a
-- re-placement needs
function SlotAvail(s: stream_t; replace: boolean): boolean;
var n: 0..NumSb;
begin
  if wp[s].open then return true; endif;
  n := 0;
  for b: sb_t do
    if sbs[b].st = SFree then n := n + 1; endif;
  endfor;
  if replace then return n > 0; endif;
  if s = GcStream then
    if fails_left = 0 then return n > 0; endif;
    return n > Reserve;
  endif;
  return n > Reserve + 1;
end;

function ValidCount(b: sb_t): 0..SbSlots;
var n: 0..SbSlots;
begin
  n := 0;
  for k: 0..SbSlots-1 do
    if units[b * SbSlots + k].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function ReadHolds(b: sb_t): boolean;
begin
  return exists c: cmd_t do
    (cmds[c].st = CRdRsp | cmds[c].st = CRdFlash | cmds[c].st = CRdHit
     | cmds[c].st = CRdCopy)
    & cmds[c].rd_ppa < NumUnit & SbOf(cmds[c].rd_ppa) = b
  end;
end;

function ReadHoldsUnit(u: unit_t): boolean;
begin
  return exists c: cmd_t do
    (cmds[c].st = CRdRsp | cmds[c].st = CRdFlash | cmds[c].st = CRdHit
     | cmds[c].st = CRdCopy)
    & cmds[c].rd_ppa = u
  end;
end;

function BufInUse(b: buf_t): boolean;
begin
  return (exists u: unit_t do units[u].staged & units[u].buf = b end)
       | (rep.st != PIdle & rep.buf = b);
end;

-- Durable records of l at least as new as age a
function DurableOk(l: lba_t; a: age_t): boolean;
begin
  return (!isundefined(jrec_age[l]) & jrec_age[l] <= a)
       | exists u: unit_t do
           units[u].st = UDone & units[u].lba = l & units[u].age <= a
         end;
end;

procedure ClearUnit(u: unit_t);
begin
  units[u].st := UErased;
  undefine units[u].stream;
  units[u].staged := false;
  undefine units[u].buf;
  units[u].pins := 0;
  units[u].valid := false;
  undefine units[u].lba;
  undefine units[u].age;
  units[u].fl_need := false;
  units[u].bar_need := false;
end;

procedure FreeBuf(b: buf_t);
begin
  bufs[b].st := BFree;
  undefine bufs[b].lba;
  undefine bufs[b].age;
end;

procedure ClearCmd(c: cmd_t);
begin
  cmds[c].st := CIdle;
  undefine cmds[c].lba;
  undefine cmds[c].handle;
  for o: cmd_t do
    cmds[c].older[o] := false;
    cmds[o].older[c] := false;
  endfor;
  undefine cmds[c].rd_ppa;
  undefine cmds[c].rd_exp;
  undefine cmds[c].rd_age;
  undefine cmds[c].rd_rep;
  undefine cmds[c].rd_unit;
  undefine cmds[c].rd_buf;
end;

procedure ClearRep();
begin
  rep.st := PIdle;
  undefine rep.unit;
  undefine rep.buf;
  undefine rep.lba;
  undefine rep.stream;
  rep.pins := 0;
  rep.fl_need := false;
  rep.bar_need := false;
end;

procedure ClearReloc();
begin
  reloc.st := RIdle;
  undefine reloc.src;
  undefine reloc.buf;
  undefine reloc.lba;
  undefine reloc.unc;
  undefine reloc.landed;
end;

procedure Enqueue(w: issuer_t; c: cmd_t);
begin
  assert qn < QueueDepth "map queue overflow";
  queue[qn].who := w;
  if w = IsCmd then queue[qn].cmd := c; else undefine queue[qn].cmd; endif;
  qn := qn + 1;
end;

procedure Dequeue(i: qidx_t);
begin
  for j: qidx_t do
    if j >= i & j + 1 < qn then queue[j] := queue[j + 1]; endif;
  endfor;
  qn := qn - 1;
  undefine queue[qn];
end;

-- A new version of l ages every older copy of it
procedure NewVersion(l: lba_t);
begin
  for u: unit_t do
    if units[u].st = UDone then
      if units[u].lba = l then units[u].age := Bump(units[u].age); endif;
    endif;
  endfor;
  for b: buf_t do
    if !isundefined(bufs[b].lba) then
      if bufs[b].lba = l then bufs[b].age := Bump(bufs[b].age); endif;
    endif;
  endfor;
  for c: cmd_t do
    if !isundefined(cmds[c].rd_age) then
      if cmds[c].lba = l then cmds[c].rd_age := Bump(cmds[c].rd_age); endif;
    endif;
  endfor;
  if !isundefined(jrec_age[l]) then jrec_age[l] := Bump(jrec_age[l]); endif;
  if !isundefined(pend_age[l]) then pend_age[l] := Bump(pend_age[l]); endif;
  if !isundefined(done_age[l]) then done_age[l] := Bump(done_age[l]); endif;
  if InWindow(l) then win_commit[l] := true; endif;
end;

procedure TakeSlot(s: stream_t; var n: unit_t);
var found: boolean;
begin
  if !wp[s].open then
    found := false;
    for b: sb_t do
      if !found & sbs[b].st = SFree then
        found := true;
        wp[s].open := true;
        wp[s].sb := b;
        sbs[b].st := SOpen;
        sbs[b].next := 0;
      endif;
    endfor;
    assert found "slot taken without a free superblock";
  endif;
  n := wp[s].sb * SbSlots + sbs[wp[s].sb].next;
  sbs[wp[s].sb].next := sbs[wp[s].sb].next + 1;
  if sbs[wp[s].sb].next = SbSlots then
    wp[s].open := false;
    undefine wp[s].sb;
  endif;
end;

procedure Bind(n: unit_t; s: stream_t; b: buf_t);
begin
  assert units[n].st = UErased "slot bound twice";
  units[n].st := UBound;
  units[n].stream := s;
  units[n].staged := true;
  units[n].buf := b;
  units[n].pins := 0;
  units[n].valid := true;
  bufs[b].st := BStaged;
end;

procedure Invalidate(p: ppa_t);
begin
  if p < NumUnit then
    assert units[p].valid "map pointed at an invalid unit";
    units[p].valid := false;
  endif;
end;

-- Failed slot whose re-placement is dropped: it becomes durable only once
-- every slot bound so far is programmed.
procedure WaitForPrefix(fl: boolean; bar: boolean);
begin
  for u: unit_t do
    if units[u].st = UBound then
      if fl & units[u].stream = HostStream then units[u].fl_need := true; endif;
      if bar then units[u].bar_need := true; endif;
    endif;
  endfor;
end;

-- Free unpinned entries of finished programs, then their buffers
procedure Release();
begin
  for u: unit_t do
    if units[u].staged & (units[u].st = UDone | units[u].st = UFailed)
       & units[u].pins = 0 then
      units[u].staged := false;
      undefine units[u].buf;
    endif;
  endfor;
  for b: buf_t do
    if bufs[b].st = BStaged & !BufInUse(b) then FreeBuf(b); endif;
  endfor;
end;

procedure CheckOrder(c: cmd_t);
begin
  assert !HeldByOlder(c) "host op committed ahead of an older op on its LBA";
end;

-- Start state: formatted, nothing written

startstate "formatted"
begin
  for l: lba_t do
    map[l] := Unmapped;
    cur[l] := VNever;
    jrec_age[l] := 0;
    undefine pend_age[l];
    undefine done_age[l];
    win_commit[l] := false;
  endfor;
  for u: unit_t do ClearUnit(u); endfor;
  for b: buf_t do FreeBuf(b); endfor;
  for b: sb_t do
    sbs[b].st := SFree;
    sbs[b].next := 0;
  endfor;
  for s: stream_t do
    wp[s].open := false;
    undefine wp[s].sb;
  endfor;
  for c: cmd_t do ClearCmd(c); endfor;
  undefine queue;
  qn := 0;
  ClearReloc();
  ClearRep();
  window.active := false;
  window.cursor := 0;
  undefine window.cmd;
  window.queued := false;
  victim_active := false;
  undefine victim;
  fails_left := FailBudget;
  uncs_left := UncBudget;
  done_valid := false;
end;

-- Host commands arrive

ruleset c: cmd_t; l: lba_t do
  rule "host write"
    cmds[c].st = CIdle
    & exists b: buf_t do IsHandle(b) & bufs[b].st = BFree end
  ==>
  var h: buf_t;
  begin
    for b: buf_t do
      if IsHandle(b) & bufs[b].st = BFree then h := b; endif;
    endfor;
    cmds[c].st := CWrHold;
    cmds[c].lba := l;
    cmds[c].handle := h;
    for o: cmd_t do cmds[c].older[o] := o != c & cmds[o].st != CIdle; endfor;
    bufs[h].st := BFill;
    bufs[h].lba := l;
    bufs[h].age := 0;
  end;
end;

ruleset c: cmd_t; l: lba_t do
  rule "host read"
    cmds[c].st = CIdle
  ==>
  begin
    cmds[c].st := CRdHold;
    cmds[c].lba := l;
    for o: cmd_t do cmds[c].older[o] := o != c & cmds[o].st != CIdle; endfor;
  end;
end;

ruleset c: cmd_t do
  rule "host trim of every LBA"
    cmds[c].st = CIdle & !window.active
    & !exists o: cmd_t do IsTrim(o) end
  ==>
  begin
    cmds[c].st := CTrimHold;
    cmds[c].lba := 0;
    for o: cmd_t do cmds[c].older[o] := o != c & cmds[o].st != CIdle; endfor;
  end;

  rule "host flush"
    cmds[c].st = CIdle & !exists o: cmd_t do cmds[o].st = CFlush end
  ==>
  begin
    cmds[c].st := CFlush;
    for u: unit_t do
      if units[u].st = UBound then
        if units[u].stream = HostStream then units[u].fl_need := true; endif;
      endif;
    endfor;
    if rep.st = PCasQ then
      if rep.stream = HostStream then rep.fl_need := true; endif;
    endif;
    for l: lba_t do pend_age[l] := 0; endfor;
  end;
end;

-- Intake hazard hold

ruleset c: cmd_t do
  rule "intake issues write"
    cmds[c].st = CWrHold & !HeldByOlder(c) & !InWindow(cmds[c].lba)
  ==>
  begin
    cmds[c].st := CWrQ;
    Enqueue(IsCmd, c);
  end;

  rule "intake issues read"
    cmds[c].st = CRdHold & !HeldByOlder(c) & !InWindow(cmds[c].lba)
  ==>
  begin
    cmds[c].st := CRdQ;
    Enqueue(IsCmd, c);
  end;

  rule "trim walk starts"
    cmds[c].st = CTrimHold & !HeldByOlder(c)
  ==>
  begin
    cmds[c].st := CTrimWalk;
    window.active := true;
    window.cursor := 0;
    window.cmd := c;
    window.queued := false;
    -- The trim record is taken as journaled at walk start
    for l: lba_t do
      win_commit[l] := false;
      jrec_age[l] := 0;
    endfor;
  end;
end;

rule "trim walker issues unmap"
  window.active & !window.queued
==>
begin
  window.queued := true;
  Enqueue(IsWalker, 0);
end;

-- Map update: ops on one LBA take effect in arrival order

function QLba(i: qidx_t): lba_t;
begin
  switch queue[i].who
  case IsCmd: return cmds[queue[i].cmd].lba;
  case IsReloc: return reloc.lba;
  case IsReplace: return rep.lba;
  case IsWalker: return window.cursor;
  endswitch;
end;

function QNeedsSlot(i: qidx_t): boolean;
begin
  switch queue[i].who
  case IsCmd: return cmds[queue[i].cmd].st = CWrQ;
  case IsReloc: return !reloc.unc;
  case IsReplace: return true;
  case IsWalker: return false;
  endswitch;
end;

function QStream(i: qidx_t): stream_t;
begin
  if queue[i].who = IsReplace then return rep.stream; endif;
  if queue[i].who = IsReloc then return GcStream; endif;
  return HostStream;
end;

-- An op still waiting for its slot reservation has not arrived yet
function QReady(i: qidx_t): boolean;
begin
  return !QNeedsSlot(i) | SlotAvail(QStream(i), queue[i].who = IsReplace);
end;

ruleset i: qidx_t do
  rule "map op commits"
    i < qn & QReady(i)
    & !exists j: qidx_t do j < i & QLba(j) = QLba(i) & QReady(j) end
  ==>
  var l: lba_t;
      c: cmd_t;
      n: unit_t;
      old: ppa_t;
      hit: boolean;
  begin
    l := QLba(i);
    old := map[l];
    switch queue[i].who

    case IsCmd:
      c := queue[i].cmd;
      CheckOrder(c);
      if cmds[c].st = CWrQ then
        -- EXCHANGE, acknowledged at commit
        TakeSlot(HostStream, n);
        NewVersion(l);
        assert bufs[cmds[c].handle].st = BFill & bufs[cmds[c].handle].lba = l
          "write handle lost before commit";
        bufs[cmds[c].handle].age := 0;
        Bind(n, HostStream, cmds[c].handle);
        Invalidate(old);
        map[l] := n;
        cur[l] := VData;
        ClearCmd(c);
      elsif cmds[c].st = CRdQ then
        -- READ
        cmds[c].st := CRdRsp;
        cmds[c].rd_ppa := old;
        switch cur[l]
        case VData: cmds[c].rd_exp := ExpData;
        case VUnc: cmds[c].rd_exp := ExpUnc;
        else cmds[c].rd_exp := ExpUnmapped;
        endswitch;
        cmds[c].rd_age := 0;
      else
        error "map op from a command in the wrong state";
      endif;

    case IsReloc:
      if reloc.st != RCasQ then error "CAS from an idle relocation"; endif;
      hit := old = reloc.src & !(DiscardCasInTrim & InWindow(l));
      reloc.landed := hit;
      if hit then
        units[reloc.src].valid := false;
        if reloc.unc then
          NewVersion(l);
          map[l] := Uncorrectable;
          cur[l] := VUnc;
          if UncJournaled then jrec_age[l] := 0; endif;
        else
          TakeSlot(GcStream, n);
          Bind(n, GcStream, reloc.buf);
          map[l] := n;
          if InWindow(l) then win_commit[l] := true; endif;
        endif;
      endif;
      reloc.st := RCasRsp;

    case IsReplace:
      if rep.st != PCasQ then error "re-placement CAS without a failed unit"; endif;
      hit := old = rep.unit & !(DiscardCasInTrim & InWindow(l));
      if hit then
        TakeSlot(rep.stream, n);
        units[rep.unit].valid := false;
        Bind(n, rep.stream, rep.buf);
        units[n].fl_need := rep.fl_need;
        units[n].bar_need := rep.bar_need;
        map[l] := n;
        if InWindow(l) then win_commit[l] := true; endif;
      elsif ReplaceDiscardWaits then
        WaitForPrefix(rep.fl_need, rep.bar_need);
      endif;
      rep.fl_need := false;
      rep.bar_need := false;
      rep.st := PHeld;

    case IsWalker:
      -- UNMAP under the trim's one sequence number
      assert !win_commit[l] "commit inside an unwalked trim window replays out of order";
      Invalidate(old);
      NewVersion(l);
      map[l] := Unmapped;
      cur[l] := VTrim;
      jrec_age[l] := 0;
      window.cursor := window.cursor + 1;
      window.queued := false;
      if window.cursor = NumLba then
        ClearCmd(window.cmd);
        window.active := false;
        window.cursor := 0;
        undefine window.cmd;
        for k: lba_t do win_commit[k] := false; endfor;
      endif;
    endswitch;
    Dequeue(i);
  end;
end;

-- Host read after the map response

ruleset c: cmd_t do
  rule "intake looks up staging"
    cmds[c].st = CRdRsp
  ==>
  var p: ppa_t;
  begin
    p := cmds[c].rd_ppa;
    if p = Unmapped then
      assert cmds[c].rd_exp = ExpUnmapped "read unmapped, expected data";
      ClearCmd(c);
    elsif p = Uncorrectable then
      assert cmds[c].rd_exp = ExpUnc "read uncorrectable, expected other";
      ClearCmd(c);
    else
      assert cmds[c].rd_exp = ExpData "map gave a unit for unmapped data";
      if rep.st != PIdle & rep.unit = p then
        rep.pins := rep.pins + 1;
        if PinUntilCopyDone then cmds[c].st := CRdCopy; else cmds[c].st := CRdHit; endif;
        cmds[c].rd_rep := true;
        cmds[c].rd_buf := rep.buf;
      elsif units[p].staged & units[p].st != UFailed then
        units[p].pins := units[p].pins + 1;
        if PinUntilCopyDone then cmds[c].st := CRdCopy; else cmds[c].st := CRdHit; endif;
        cmds[c].rd_rep := false;
        cmds[c].rd_unit := p;
        cmds[c].rd_buf := units[p].buf;
      else
        cmds[c].st := CRdFlash;
      endif;
    endif;
  end;

  rule "die returns host read"
    cmds[c].st = CRdFlash
  ==>
  var p: unit_t;
  begin
    p := cmds[c].rd_ppa;
    assert units[p].st = UDone "host read of an erased, failed or unprogrammed unit";
    assert units[p].lba = cmds[c].lba & units[p].age = cmds[c].rd_age
      "host read returned stale or foreign data";
    ClearCmd(c);
  end;

  rule "BUFFER_HIT completion leaves"
    cmds[c].st = CRdHit
  ==>
  begin
    if !PinUntilCopyDone then
      if cmds[c].rd_rep then
        rep.pins := rep.pins - 1;
      else
        units[cmds[c].rd_unit].pins := units[cmds[c].rd_unit].pins - 1;
      endif;
    endif;
    cmds[c].st := CRdCopy;
    Release();
  end;

  rule "front end sends copy-done"
    cmds[c].st = CRdCopy
  ==>
  var b: buf_t;
  begin
    b := cmds[c].rd_buf;
    assert bufs[b].st != BFree & bufs[b].st != BFill
      "buffer reused while the front end copied it";
    assert bufs[b].lba = cmds[c].lba & bufs[b].age = cmds[c].rd_age
      "BUFFER_HIT copy returned stale or foreign data";
    if PinUntilCopyDone then
      if cmds[c].rd_rep then
        if rep.st = PIdle | rep.pins = 0 then error "copy-done for an unpinned entry"; endif;
        rep.pins := rep.pins - 1;
      else
        if !units[cmds[c].rd_unit].staged | units[cmds[c].rd_unit].pins = 0 then
          error "copy-done for an unpinned entry";
        endif;
        units[cmds[c].rd_unit].pins := units[cmds[c].rd_unit].pins - 1;
      endif;
    endif;
    ClearCmd(c);
    Release();
  end;

  rule "flush completes"
    cmds[c].st = CFlush
    & !exists u: unit_t do units[u].fl_need end
    & !rep.fl_need
  ==>
  begin
    for l: lba_t do
      assert DurableOk(l, pend_age[l]) "flush completed without a durable record";
      done_age[l] := pend_age[l];
      undefine pend_age[l];
    endfor;
    done_valid := true;
    ClearCmd(c);
  end;
end;

-- Programs, failures and buffer release

ruleset u: unit_t do
  rule "program succeeds"
    units[u].st = UBound
  ==>
  var b: buf_t;
  begin
    b := units[u].buf;
    if bufs[b].st != BStaged then error "program of a slot whose buffer left staging"; endif;
    units[u].st := UDone;
    units[u].lba := bufs[b].lba;
    units[u].age := bufs[b].age;
    units[u].fl_need := false;
    units[u].bar_need := false;
    Release();
  end;

  rule "program fails"
    units[u].st = UBound & fails_left > 0 & rep.st = PIdle
  ==>
  begin
    fails_left := fails_left - 1;
    units[u].st := UFailed;
    rep.st := PCasQ;
    rep.unit := u;
    rep.buf := units[u].buf;
    rep.lba := bufs[units[u].buf].lba;
    rep.stream := units[u].stream;
    rep.pins := 0;
    rep.fl_need := units[u].fl_need;
    rep.bar_need := units[u].bar_need;
    units[u].fl_need := false;
    units[u].bar_need := false;
    if !FailedEntryKeepsPins then
      units[u].staged := false;
      units[u].pins := 0;
      undefine units[u].buf;
    endif;
    Enqueue(IsReplace, 0);
    Release();
  end;
end;

rule "re-placement entry retired"
  rep.st = PHeld & rep.pins = 0
  & !(ReplaceHeldUntilUnmapped & units[rep.unit].valid)
  & !(ReplaceHeldForReads & ReadHoldsUnit(rep.unit))
==>
begin
  ClearRep();
  Release();
end;

-- Superblocks, GC and the erase barrier

ruleset b: sb_t do
  rule "superblock closes"
    sbs[b].st = SOpen & sbs[b].next = SbSlots
    & forall k: 0..SbSlots-1 do
        units[b * SbSlots + k].st = UDone | units[b * SbSlots + k].st = UFailed
      end
    & !(ReplaceHeldUntilUnmapped & rep.st != PIdle & SbOf(rep.unit) = b)
    & !(!ReplaceHeldUntilUnmapped & rep.st = PCasQ & SbOf(rep.unit) = b)
  ==>
  begin
    sbs[b].st := SClosed;
  end;

  rule "victim picked"
    !victim_active & sbs[b].st = SClosed
    & forall o: sb_t do sbs[o].st != SClosed | ValidCount(b) <= ValidCount(o) end
  ==>
  begin
    victim_active := true;
    victim := b;
    sbs[b].st := SVictim;
  end;
end;

ruleset u: unit_t do
  rule "relocation reads a valid unit"
    victim_active & SbOf(u) = victim & sbs[victim].st = SVictim
    & units[u].valid & reloc.st = RIdle
    & exists g: buf_t do g >= NumHandle & bufs[g].st = BFree end
  ==>
  var found: boolean;
  begin
    found := false;
    for g: buf_t do
      if !found & g >= NumHandle then
        if bufs[g].st = BFree then
          found := true;
          reloc.buf := g;
          bufs[g].st := BFill;
        endif;
      endif;
    endfor;
    reloc.st := RRead;
    reloc.src := u;
  end;
end;

-- GC may drop a victim it has not started on, as the pick is only a policy
rule "victim dropped"
  victim_active & sbs[victim].st = SVictim & reloc.st = RIdle
  & exists b: sb_t do sbs[b].st = SClosed & ValidCount(b) < ValidCount(victim) end
==>
begin
  sbs[victim].st := SClosed;
  victim_active := false;
  undefine victim;
end;

rule "GC read returns"
  reloc.st = RRead
==>
begin
  assert units[reloc.src].st = UDone "GC read of an unprogrammed or failed unit";
  bufs[reloc.buf].lba := units[reloc.src].lba;
  bufs[reloc.buf].age := units[reloc.src].age;
  reloc.lba := units[reloc.src].lba;
  reloc.unc := false;
  reloc.st := RCasQ;
  Enqueue(IsReloc, 0);
end;

rule "GC read uncorrectable"
  reloc.st = RRead & uncs_left > 0
==>
begin
  assert units[reloc.src].st = UDone "GC read of an unprogrammed or failed unit";
  uncs_left := uncs_left - 1;
  reloc.lba := units[reloc.src].lba;
  reloc.unc := true;
  FreeBuf(reloc.buf);
  undefine reloc.buf;
  reloc.st := RCasQ;
  Enqueue(IsReloc, 0);
end;

rule "GC engine takes CAS answer"
  reloc.st = RCasRsp
==>
begin
  if !reloc.landed & !reloc.unc then FreeBuf(reloc.buf); endif;
  ClearReloc();
end;

rule "victim drained"
  victim_active & sbs[victim].st = SVictim & ValidCount(victim) = 0
  & reloc.st = RIdle
==>
begin
  -- all_durable must reach the current sequence
  WaitForPrefix(false, true);
  if rep.st = PCasQ then rep.bar_need := true; endif;
  sbs[victim].st := SDrain;
end;

rule "erase barrier passes"
  victim_active & sbs[victim].st = SDrain
  & !exists u: unit_t do units[u].bar_need end & !rep.bar_need
  & !(EraseWaitsForReads & ReadHolds(victim))
  & forall k: 0..SbSlots-1 do !units[victim * SbSlots + k].staged end
==>
begin
  for k: 0..SbSlots-1 do
    assert !units[victim * SbSlots + k].valid "erase of a block with valid data";
    ClearUnit(victim * SbSlots + k);
  endfor;
  sbs[victim].st := SFree;
  sbs[victim].next := 0;
  victim_active := false;
  undefine victim;
end;

-- Checks

invariant "every valid unit has exactly one LBA"
  forall u: unit_t do
    units[u].valid = exists l: lba_t do map[l] = u end
  end
  & forall l: lba_t do forall k: lba_t do
      k = l | map[l] >= NumUnit | map[l] != map[k]
    end end;

invariant "map matches the newest version"
  forall l: lba_t do
    (cur[l] = VData -> map[l] < NumUnit)
    & (cur[l] = VUnc -> map[l] = Uncorrectable)
    & ((cur[l] = VNever | cur[l] = VTrim) -> map[l] = Unmapped)
  end;

invariant "mapped unit holds the newest data"
  forall l: lba_t do
    map[l] >= NumUnit
    | (units[map[l]].st = UDone & units[map[l]].lba = l & units[map[l]].age = 0)
    | (units[map[l]].st = UBound & bufs[units[map[l]].buf].st = BStaged
       & bufs[units[map[l]].buf].lba = l & bufs[units[map[l]].buf].age = 0)
    | (units[map[l]].st = UFailed & rep.st = PCasQ & rep.unit = map[l]
       & bufs[rep.buf].lba = l & bufs[rep.buf].age = 0)
    | (units[map[l]].st = UFailed & InWindow(l))
  end;

invariant "flushed data stays durable"
  done_valid -> forall l: lba_t do DurableOk(l, done_age[l]) end;
