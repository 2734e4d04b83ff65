-- Map cache and update pipeline, cycle by cycle: lookup, read, modify-write

const
  NumLine: 3;
  NumWay: 2;
  NumEnt: 2;
  NumMshr: 1;
  ChainLen: 2;
  NumDram: 2;
  ValMod: 2;

  -- Pipeline rules. Each one is cleared in a copy of this file by
  -- make model-rules to show the failure it prevents.
  SameEntryBypass: true;
  EvictIdleWayOnly: true;
  FillAfterWriteBack: true;

type
  line_t: 0..NumLine-1;
  way_t: 0..NumWay-1;
  ent_t: 0..NumEnt-1;
  val_t: 0..ValMod-1;
  mshr_t: 0..NumMshr-1;
  chain_t: 0..ChainLen-1;
  dram_t: 0..NumDram-1;

  op_r: record
    valid: boolean;
    line: line_t;
    ent: ent_t;
    expect: val_t;
    data: val_t;
  end;

  way_r: record
    valid: boolean;
    filling: boolean;
    dirty: boolean;
    line: line_t;
    data: array[ent_t] of val_t;
  end;

  mshr_r: record
    valid: boolean;
    ready: boolean;
    line: line_t;
    way: way_t;
    n: 0..ChainLen;
    chain: array[chain_t] of op_r;
  end;

  dram_r: record
    valid: boolean;
    write: boolean;
    line: line_t;
    mshr: mshr_t;
    data: array[ent_t] of val_t;
  end;

var
  s0: op_r;
  s1: op_r;
  s2: op_r;
  ways: array[way_t] of way_r;
  mshrs: array[mshr_t] of mshr_r;
  dq: array[dram_t] of dram_r;
  dram: array[line_t] of array[ent_t] of val_t;
  arrive: array[line_t] of array[ent_t] of val_t;

function Inc(v: val_t): val_t;
begin
  if v = ValMod - 1 then return 0; else return v + 1; endif;
end;

procedure ClearOp(var o: op_r);
begin
  o.valid := false;
  undefine o.line;
  undefine o.ent;
  undefine o.expect;
  undefine o.data;
end;

procedure ClearMshr(m: mshr_t);
begin
  mshrs[m].valid := false;
  undefine mshrs[m].ready;
  undefine mshrs[m].line;
  undefine mshrs[m].way;
  mshrs[m].n := 0;
  for k: chain_t do ClearOp(mshrs[m].chain[k]); endfor;
end;

procedure ClearDram(d: dram_t);
begin
  dq[d].valid := false;
  undefine dq[d].write;
  undefine dq[d].line;
  undefine dq[d].mshr;
  undefine dq[d].data;
end;

-- Way that holds a line with its data present
function HitWay(l: line_t): 0..NumWay;
var w: 0..NumWay;
begin
  w := NumWay;
  for k: way_t do
    if ways[k].valid & !ways[k].filling then
      if ways[k].line = l then w := k; endif;
    endif;
  endfor;
  return w;
end;

function MshrOf(l: line_t): 0..NumMshr;
var m: 0..NumMshr;
begin
  m := NumMshr;
  for k: mshr_t do
    if mshrs[k].valid then
      if mshrs[k].line = l then m := k; endif;
    endif;
  endfor;
  return m;
end;

function FreeMshr(): 0..NumMshr;
var m: 0..NumMshr;
begin
  m := NumMshr;
  for k: mshr_t do
    if !mshrs[k].valid then m := k; endif;
  endfor;
  return m;
end;

function FreeDramCount(): 0..NumDram;
var n: 0..NumDram;
begin
  n := 0;
  for d: dram_t do
    if !dq[d].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function WriteBackPending(l: line_t): boolean;
begin
  return exists d: dram_t do dq[d].valid & dq[d].write & dq[d].line = l end;
end;

-- A way may be replaced when no MSHR owns it and no op entering or in the
-- read or write stage still needs it
function Evictable(w: way_t; n1: op_r): boolean;
begin
  if ways[w].filling then return false; endif;
  if !ways[w].valid then return true; endif;
  if EvictIdleWayOnly then
    if exists m: mshr_t do mshrs[m].valid & mshrs[m].way = w end then
      return false;
    endif;
    if n1.valid then
      if n1.line = ways[w].line then return false; endif;
    endif;
    if s1.valid then
      if s1.line = ways[w].line then return false; endif;
    endif;
    if s2.valid then
      if s2.line = ways[w].line then return false; endif;
    endif;
  endif;
  return true;
end;

procedure AddDram(write: boolean; l: line_t; m: mshr_t; w: way_t);
var done: boolean;
begin
  done := false;
  for d: dram_t do
    if !done & !dq[d].valid then
      done := true;
      dq[d].valid := true;
      dq[d].write := write;
      dq[d].line := l;
      if write then
        dq[d].data := ways[w].data;
        undefine dq[d].mshr;
      else
        dq[d].mshr := m;
        undefine dq[d].data;
      endif;
    endif;
  endfor;
  assert done "DRAM queue overflow";
end;

-- Values count the ops on an entry modulo ValMod. Shift every copy of an
-- entry so that its arrival count reads zero, which keeps equal states equal.
procedure FlipOp(var o: op_r; l: line_t; e: ent_t);
begin
  if o.valid then
    if o.line = l & o.ent = e then
      o.expect := Inc(o.expect);
      if !isundefined(o.data) then o.data := Inc(o.data); endif;
    endif;
  endif;
end;

procedure Normalize();
begin
  for l: line_t do
    for e: ent_t do
      while arrive[l][e] != 0 do
        arrive[l][e] := Inc(arrive[l][e]);
        dram[l][e] := Inc(dram[l][e]);
        for w: way_t do
          if ways[w].valid & !ways[w].filling then
            if ways[w].line = l then ways[w].data[e] := Inc(ways[w].data[e]); endif;
          endif;
        endfor;
        for d: dram_t do
          if dq[d].valid then
            if dq[d].write & dq[d].line = l then dq[d].data[e] := Inc(dq[d].data[e]); endif;
          endif;
        endfor;
        FlipOp(s0, l, e);
        FlipOp(s1, l, e);
        FlipOp(s2, l, e);
        for m: mshr_t do
          for k: chain_t do FlipOp(mshrs[m].chain[k], l, e); endfor;
        endfor;
      end;
    endfor;
  endfor;
end;

function NeedsVictim(): boolean;
begin
  if !s0.valid then return false; endif;
  return MshrOf(s0.line) = NumMshr & HitWay(s0.line) = NumWay;
end;

startstate "reset"
begin
  ClearOp(s0);
  ClearOp(s1);
  ClearOp(s2);
  for w: way_t do
    ways[w].valid := false;
    ways[w].filling := false;
    ways[w].dirty := false;
    undefine ways[w].line;
    undefine ways[w].data;
  endfor;
  for m: mshr_t do ClearMshr(m); endfor;
  for d: dram_t do ClearDram(d); endfor;
  for l: line_t do
    for e: ent_t do
      dram[l][e] := 0;
      arrive[l][e] := 0;
    endfor;
  endfor;
end;

-- One clock edge. The parameters pick the inputs of this cycle: the op
-- offered at the map input (line, entry, or none), the DRAM response that
-- returns (or none), and the way a miss would replace.
ruleset inl: 0..NumLine; ine: ent_t; resp: 0..NumDram; vic: way_t do
  rule "clock"
    (inl < NumLine | ine = 0)
    & (resp = NumDram | dq[resp].valid)
    & (vic = 0 | NeedsVictim())
  ==>
  var n1: op_r;
      n2: op_r;
      w: 0..NumWay;
      m: 0..NumMshr;
      rm: 0..NumMshr;
      taken: boolean;
      s0_moves: boolean;
  begin
    ClearOp(n1);
    ClearOp(n2);

    -- Read stage. The data RAM returns the word as it was before this
    -- cycle's write, so the write stage forwards its result.
    if s1.valid then
      n2 := s1;
      w := HitWay(s1.line);
      assert w < NumWay "read stage lost its line";
      n2.data := ways[w].data[s1.ent];
      if SameEntryBypass & s2.valid then
        if s2.line = s1.line & s2.ent = s1.ent then n2.data := Inc(s2.data); endif;
      endif;
    endif;

    -- Write stage: check the value read, commit the update
    if s2.valid then
      assert s2.data = s2.expect "op did not see the previous op on its entry";
      w := HitWay(s2.line);
      assert w < NumWay "write stage lost its line";
      ways[w].data[s2.ent] := Inc(s2.data);
      ways[w].dirty := true;
    endif;

    -- Replay from a filled MSHR goes first into the read stage
    rm := NumMshr;
    for k: mshr_t do
      if rm = NumMshr & mshrs[k].valid then
        if mshrs[k].ready & mshrs[k].n > 0 then rm := k; endif;
      endif;
    endfor;
    taken := false;
    if rm < NumMshr then
      n1 := mshrs[rm].chain[0];
      for k: chain_t do
        if k + 1 < ChainLen then
          mshrs[rm].chain[k] := mshrs[rm].chain[k + 1];
        endif;
      endfor;
      ClearOp(mshrs[rm].chain[ChainLen - 1]);
      mshrs[rm].n := mshrs[rm].n - 1;
      taken := true;
    endif;

    -- Lookup stage: hit, join a waiter chain, or allocate an MSHR
    s0_moves := false;
    if s0.valid then
      m := MshrOf(s0.line);
      if m < NumMshr then
        if mshrs[m].n < ChainLen then
          mshrs[m].chain[mshrs[m].n] := s0;
          mshrs[m].n := mshrs[m].n + 1;
          s0_moves := true;
        endif;
      elsif HitWay(s0.line) < NumWay then
        if !taken then
          n1 := s0;
          s0_moves := true;
        endif;
      else
        m := FreeMshr();
        if m < NumMshr & Evictable(vic, n1)
           & FreeDramCount() >= (ways[vic].valid & ways[vic].dirty ? 2 : 1)
           & !(FillAfterWriteBack & WriteBackPending(s0.line)) then
          if ways[vic].valid & ways[vic].dirty then
            AddDram(true, ways[vic].line, 0, vic);
          endif;
          ways[vic].valid := true;
          ways[vic].filling := true;
          ways[vic].dirty := false;
          ways[vic].line := s0.line;
          undefine ways[vic].data;
          mshrs[m].valid := true;
          mshrs[m].ready := false;
          mshrs[m].line := s0.line;
          mshrs[m].way := vic;
          mshrs[m].n := 1;
          mshrs[m].chain[0] := s0;
          AddDram(false, s0.line, m, vic);
          s0_moves := true;
        endif;
      endif;
    endif;
    -- Drained MSHRs free up
    for k: mshr_t do
      if mshrs[k].valid then
        if mshrs[k].ready & mshrs[k].n = 0 then ClearMshr(k); endif;
      endif;
    endfor;

    -- DRAM answers one request, in any order between requests
    if resp < NumDram then
      if dq[resp].write then
        dram[dq[resp].line] := dq[resp].data;
      else
        m := dq[resp].mshr;
        assert mshrs[m].valid & !mshrs[m].ready & mshrs[m].line = dq[resp].line
          "fill for no waiting MSHR";
        w := mshrs[m].way;
        ways[w].data := dram[dq[resp].line];
        ways[w].filling := false;
        mshrs[m].ready := true;
      endif;
      ClearDram(resp);
    endif;

    -- Map input
    if s0_moves | !s0.valid then
      ClearOp(s0);
      if inl < NumLine then
        s0.valid := true;
        s0.line := inl;
        s0.ent := ine;
        s0.expect := arrive[inl][ine];
        arrive[inl][ine] := Inc(arrive[inl][ine]);
      endif;
    endif;

    s1 := n1;
    s2 := n2;
    Normalize();
  end;
end;

-- Every entry's newest value is in the cache, a write-back or DRAM
function InFlight(l: line_t; e: ent_t): 0..8;
var n: 0..8;
begin
  n := 0;
  if s0.valid then if s0.line = l & s0.ent = e then n := n + 1; endif; endif;
  if s1.valid then if s1.line = l & s1.ent = e then n := n + 1; endif; endif;
  if s2.valid then if s2.line = l & s2.ent = e then n := n + 1; endif; endif;
  for m: mshr_t do
    for k: chain_t do
      if mshrs[m].chain[k].valid then
        if mshrs[m].chain[k].line = l & mshrs[m].chain[k].ent = e then n := n + 1; endif;
      endif;
    endfor;
  endfor;
  return n;
end;

invariant "nothing lost on eviction or refill"
  forall l: line_t do forall e: ent_t do
    InFlight(l, e) > 0
    | (HitWay(l) < NumWay & ways[HitWay(l)].data[e] = arrive[l][e])
    | (HitWay(l) = NumWay & MshrOf(l) = NumMshr
       & ((exists d: dram_t do dq[d].valid & dq[d].write & dq[d].line = l end)
          -> exists d: dram_t do dq[d].valid & dq[d].write & dq[d].line = l
                                 & dq[d].data[e] = arrive[l][e] end)
       & ((!exists d: dram_t do dq[d].valid & dq[d].write & dq[d].line = l end)
          -> dram[l][e] = arrive[l][e]))
    | (HitWay(l) = NumWay & MshrOf(l) < NumMshr)
  end end;

liveness "every op completes"
  !s0.valid & !s1.valid & !s2.valid
  & forall m: mshr_t do !mshrs[m].valid end;
