-- ============================================================================
-- tpz_order_pipe.m
-- Ordering buffer retire and write pipelines, per cycle
-- ============================================================================

const
  NPOS   : 2;
  NTAG   : 3;
  NQUAD  : 6;
  NSLOT  : 2;
  EDEPTH : 3;   -- early depth: read in stage 0, compare in 1, write in 2
  ECMP   : 1;
  LDEPTH : 2;   -- late depth: read at retire, write in stage 1
  BLEND  : 3;   -- blend: read at retire, write in stage 2

type
  Pos    : 0..NPOS-1;
  PosN   : 0..NPOS;      -- NPOS is an input bubble
  Tag    : 0..NTAG-1;
  TagN   : 0..NTAG;      -- NTAG is no result this cycle
  Quad   : 0..NQUAD-1;
  QuadN  : 0..NQUAD;
  Slot   : 0..NSLOT-1;
  Order  : 0..NTAG;

  Stage  : record
    valid : boolean;
    quad  : Quad;
    pos   : Pos;
    seen  : QuadN;       -- writer of the depth row read, NQUAD for none
  end;

  TagRec : record
    busy   : boolean;
    result : boolean;
    quad   : Quad;
    pos    : Pos;
  end;

var
  early    : boolean;
  nextQuad : QuadN;
  issued   : QuadN;
  quadPos  : array [Quad] of Pos;

  -- early depth pipeline, its rows written and the depth rows themselves
  edPipe   : array [0..EDEPTH-1] of Stage;
  edDone   : Stage;
  depthRow : array [Pos] of QuadN;

  -- ordering buffer tables
  tags     : array [Tag] of TagRec;
  order    : array [Pos] of array [0..NTAG-1] of Tag;
  orderLen : array [Pos] of Order;
  pending  : array [Slot] of 0..NQUAD;

  -- write pipelines
  ldPipe   : array [0..LDEPTH-1] of Stage;
  blPipe   : array [0..BLEND-1] of Stage;

  -- checks
  depthDone : array [Quad] of boolean;
  blendDone : array [Quad] of boolean;
  retired   : array [Quad] of boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function slotOf(q : Quad) : Slot;
begin
  return q * NSLOT / NQUAD;
end;

function olderWritten(q : Quad; var done : array [Quad] of boolean) : boolean;
begin
  for i : Quad do
    if i < q & quadPos[i] = quadPos[q] & !done[i] then return false; end;
  end;
  return true;
end;

function drained(s : Slot) : boolean;
begin
  for q : Quad do
    if slotOf(q) = s & q >= issued then return false; end;
  end;
  return pending[s] = 0;
end;

function writeDue(p : Pos) : boolean;
begin
  for i : 0..BLEND-1 do
    if blPipe[i].valid & blPipe[i].pos = p then return true; end;
  end;
  for i : 0..LDEPTH-1 do
    if ldPipe[i].valid & ldPipe[i].pos = p then return true; end;
  end;
  return false;
end;

-- the newest quad older than q at its position, NQUAD for none
function newestOlder(q : Quad) : QuadN;
var
  r : QuadN;
begin
  r := NQUAD;
  for i : Quad do
    if i < q & quadPos[i] = quadPos[q] then r := i; end;
  end;
  return r;
end;

-- the row seen at the compare: the newest row ahead of it at its position,
-- from the stages after the compare and then the row written last clock
function edForward(s : Stage) : QuadN;
begin
  for i := ECMP+1 to EDEPTH-1 do
    if edPipe[i].valid & edPipe[i].pos = s.pos then return edPipe[i].quad; end;
  end;
  if edDone.valid & edDone.pos = s.pos then return edDone.quad; end;
  return s.seen;
end;

function freeTag(var t : Tag) : boolean;
begin
  for i : Tag do
    if !tags[i].busy then t := i; return true; end;
  end;
  return false;
end;

procedure clearStage(var s : Stage);
begin
  s.valid := false;
  undefine s.quad;
  undefine s.pos;
  undefine s.seen;
end;

procedure resetAll(mode : boolean);
begin
  early := mode;
  nextQuad := 0;
  issued := 0;
  undefine quadPos;
  for i : 0..EDEPTH-1 do clearStage(edPipe[i]); end;
  clearStage(edDone);
  for p : Pos do depthRow[p] := NQUAD; end;
  for i : 0..LDEPTH-1 do clearStage(ldPipe[i]); end;
  for i : 0..BLEND-1 do clearStage(blPipe[i]); end;
  for t : Tag do
    tags[t].busy := false;
    tags[t].result := false;
    undefine tags[t].quad;
    undefine tags[t].pos;
  end;
  undefine order;
  for p : Pos do orderLen[p] := 0; end;
  for s : Slot do pending[s] := 0; end;
  for q : Quad do
    depthDone[q] := false;
    blendDone[q] := false;
    retired[q] := false;
  end;
end;

ruleset mode : boolean do
  startstate "reset"
    resetAll(mode);
  endstartstate;
endruleset;

-- ----------------------------------------------------------------------------
-- One clock
-- ----------------------------------------------------------------------------
-- Every stage reads the state registered at the start of the cycle, and a
-- RAM read in the same cycle as a write to that entry returns the old value.

ruleset input : PosN; back : TagN do

  rule "clock"
    -- a result can only return for a tag in flight without one
    (back = NTAG | (tags[back].busy & !tags[back].result))
    & !(nextQuad = NQUAD & input != NPOS)
  ==>
  var
    t       : Tag;
    p       : Pos;
    q       : Quad;
    retire  : boolean;
    rtag    : Tag;
    edMove  : boolean;
  begin

    -- retire choice, from the start-of-cycle state
    retire := false;
    for i : Pos do
      if !retire & orderLen[i] > 0 then
        t := order[i][0];
        if tags[t].result & !writeDue(i) then
          retire := true;
          rtag := t;
        end;
      end;
    end;

    -- destination and late depth reads see the start-of-cycle contents
    if retire then
      q := tags[rtag].quad;
      assert olderWritten(q, retired) "retire out of order at a position";
      assert olderWritten(q, blendDone) "destination read before an older write";
      if !early then
        assert olderWritten(q, depthDone) "late depth read before an older write";
      end;
    end;

    -- blend and late depth write stages
    if blPipe[BLEND-1].valid then
      q := blPipe[BLEND-1].quad;
      blendDone[q] := true;
      pending[slotOf(q)] := pending[slotOf(q)] - 1;
    end;
    for i := BLEND-1 to 1 by -1 do blPipe[i] := blPipe[i-1]; end;
    clearStage(blPipe[0]);

    if ldPipe[LDEPTH-1].valid then
      depthDone[ldPipe[LDEPTH-1].quad] := true;
    end;
    for i := LDEPTH-1 to 1 by -1 do ldPipe[i] := ldPipe[i-1]; end;
    clearStage(ldPipe[0]);

    -- retired quad enters the write pipelines
    if retire then
      q := tags[rtag].quad;
      p := tags[rtag].pos;
      retired[q] := true;
      blPipe[0].valid := true;
      blPipe[0].quad := q;
      blPipe[0].pos := p;
      if !early then ldPipe[0] := blPipe[0]; end;
      for i := 0 to NTAG-2 do
        if i + 1 < orderLen[p] then
          order[p][i] := order[p][i+1];
        else
          undefine order[p][i];
        end;
      end;
      undefine order[p][NTAG-1];
      orderLen[p] := orderLen[p] - 1;
      tags[rtag].busy := false;
      tags[rtag].result := false;
      undefine tags[rtag].quad;
      undefine tags[rtag].pos;
    end;

    -- shader result
    if back != NTAG then
      tags[back].result := true;
    end;

    -- early depth moves unless its last row finds no free tag
    edMove := true;
    if edPipe[EDEPTH-1].valid then
      edMove := freeTag(t);
    end;

    -- The read-modify-write steps only with the pipeline. Stage 0 reads the
    -- depth row before this clock's write, the compare takes the newest row
    -- ahead of it at its position, and the last stage writes.
    if edMove & early then
      if edPipe[0].valid then
        edPipe[0].seen := depthRow[edPipe[0].pos];
      end;
      if edPipe[ECMP].valid then
        assert edForward(edPipe[ECMP]) = newestOlder(edPipe[ECMP].quad)
          "early depth read before an older write";
        undefine edPipe[ECMP].seen;
      end;
      if edPipe[EDEPTH-1].valid then
        depthRow[edPipe[EDEPTH-1].pos] := edPipe[EDEPTH-1].quad;
        depthDone[edPipe[EDEPTH-1].quad] := true;
      end;
      edDone := edPipe[EDEPTH-1];
    end;

    -- the last row takes a tag
    if edMove & edPipe[EDEPTH-1].valid then
      q := edPipe[EDEPTH-1].quad;
      p := edPipe[EDEPTH-1].pos;
      tags[t].busy := true;
      tags[t].quad := q;
      tags[t].pos := p;
      order[p][orderLen[p]] := t;
      orderLen[p] := orderLen[p] + 1;
      pending[slotOf(q)] := pending[slotOf(q)] + 1;
      issued := issued + 1;
    end;
    if edMove then
      for i := EDEPTH-1 to 1 by -1 do edPipe[i] := edPipe[i-1]; end;
      clearStage(edPipe[0]);
    end;

    -- next quad enters early depth
    if input != NPOS & edMove then
      q := nextQuad;
      quadPos[q] := input;
      edPipe[0].valid := true;
      edPipe[0].quad := q;
      edPipe[0].pos := input;
      nextQuad := nextQuad + 1;
    end;

  endrule;

endruleset;

rule "all quads written"
  nextQuad = NQUAD & forall q : Quad do blendDone[q] endforall
==>
  resetAll(!early);
endrule;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "a slot is drained only with no write pending"
  forall s : Slot do
    drained(s) -> forall q : Quad do slotOf(q) != s | blendDone[q] endforall
  endforall;

invariant "order table matches the tags"
  forall t : Tag do
    tags[t].busy ->
      exists i : 0..NTAG-1 do
        i < orderLen[tags[t].pos] & order[tags[t].pos][i] = t
      endexists
  endforall;

liveness "every quad is written"
  nextQuad = NQUAD & forall q : Quad do blendDone[q] endforall;

cover "result returns out of order"
  exists a : Tag do exists b : Tag do
    tags[a].busy & tags[b].busy & tags[a].quad < tags[b].quad
    & tags[b].result & !tags[a].result
  endexists endexists;

cover "retire held by a pending write"
  exists p : Pos do
    orderLen[p] > 0 & tags[order[p][0]].result & writeDue(p)
  endexists;

cover "two quads at one position in flight"
  exists p : Pos do orderLen[p] >= 2 endexists;

cover "every tag in flight"
  forall t : Tag do tags[t].busy endforall;
