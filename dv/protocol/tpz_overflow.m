-- ============================================================================
-- tpz_overflow.m
-- Overflow, fence, replay and abort message model
-- ============================================================================

const
  NCTX   : 2;
  NPASS  : 2;
  NPAGE  : 6;
  NPRIM  : 3;
  NTILE  : 2;
  RECS   : 2;
  SLOTS  : 2;
  DEPTH  : 2;
  VCAP   : 1;
  LOW    : 1;
  RESUME : 2;
  NERR   : 1;
  PORTQ  : 2;      -- page request buffer entries
  AHEAD  : true;   -- geometry asks ahead, in any order across passes
  GAHEAD : 1;      -- passes it may ask for beyond the oldest unfinished one

  -- Largest triangle covers every tile, so its lists take NTILE entries.
  NVPAGE  : (NPRIM + RECS - 1) / RECS;
  MINHEAP : (NTILE + SLOTS - 1) / SLOTS + 2 * VCAP + 3;

type
  Ctx    : 0..NCTX-1;
  Pass   : 0..NPASS-1;
  PassN  : 0..NPASS;
  Page   : scalarset(NPAGE);
  Prim   : 0..NPRIM-1;
  Beat   : 0..NPRIM;
  Tile   : 0..NTILE-1;
  TileN  : 0..NTILE;
  VIdx   : 0..NVPAGE-1;
  VCount : 0..NVPAGE;
  Count  : 0..NPAGE;
  Fill   : 0..SLOTS;

  Where  : enum { ABSENT, TAIL, FLIGHT, MEMORY };
  CState : enum { IDLE, BOUND, BIN, WAIT_OLDER, PARTIAL, FREEING,
                  ENDING, QUEUED, FINAL, RELEASE, ABORT };
  FJob   : enum { NO_FREE, FREE_FENCE, FREE_ALL };
  Status : enum { OK, ABORTED, RETRY };
  QIdx   : 0..PORTQ-1;
  QCount : 0..PORTQ;
  Kind   : enum { RENDER_PARTIAL, RENDER_FINAL };

  CtxRec : record
    state   : CState;
    pass    : Pass;
    done    : Beat;      -- oldest uncommitted beat, NPRIM is the marker
    first   : boolean;   -- first primitive after a flush
    marker  : boolean;   -- end marker taken from the input
    aborted : boolean;
    fence   : Beat;
    keep    : VCount;
    started : boolean;
    lists   : array [Tile] of array [Prim] of Where;
    llog    : array [Count] of Page;
    lcount  : Count;
    lfill   : Fill;
    vlog    : array [VIdx] of Page;
    vcount  : VCount;
    vbase   : VCount;
    stores  : 0..NTILE * 2;
    fjob    : FJob;
    rdone   : boolean;   -- render done message
    fdone   : boolean;   -- free done message
  end;

var
  -- heap
  stack     : array [Count] of Page;
  sp        : Count;
  heapFault : boolean;
  ctx       : array [Ctx] of CtxRec;
  nextBind  : PassN;

  -- setup and replay buffer
  rbCount   : 0..DEPTH;
  rbTile    : TileN;

  -- page port
  pq        : array [QIdx] of Pass;
  pqCount   : QCount;
  gRespV    : boolean;
  gRespSt   : Status;
  gRespPass : Pass;
  gRespPage : Page;

  -- geometry source
  gAsk      : array [Pass] of VCount;   -- pages asked for, answered or not
  gGot      : array [Pass] of VCount;   -- pages granted
  gw        : array [Pass] of Beat;     -- records written
  gPg       : array [Pass] of array [VIdx] of Page;
  gAborted  : array [Pass] of boolean;
  gpPass    : PassN;
  gpBeat    : Beat;
  chanV     : boolean;
  chanPass  : Pass;
  chanBeat  : Beat;

  -- back end
  beBusy    : boolean;
  beCtx     : Ctx;
  beKind    : Kind;
  beSeen    : array [Tile] of boolean;

  -- checks
  rendered  : array [Pass] of array [Prim] of array [Tile] of 0..1;
  errors    : 0..NERR;
  tooSmall  : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function covers(p : Prim; t : Tile) : boolean;
begin
  -- tile sets 0:{0,1} 1:{1} 2:{0,1}
  return p != 1 | t = 1;
end;

function ownerOf(p : Pass; var c : Ctx) : boolean;
begin
  for i : Ctx do
    if ctx[i].state != IDLE & ctx[i].pass = p then
      c := i;
      return true;
    end;
  end;
  return false;
end;

function binning(c : Ctx) : boolean;
begin
  return ctx[c].state = BIN | ctx[c].state = WAIT_OLDER
       | ctx[c].state = PARTIAL | ctx[c].state = FREEING
       | ctx[c].state = ENDING;
end;

function olderPending(c : Ctx) : boolean;
begin
  for i : Ctx do
    if i != c & ctx[i].state != IDLE & ctx[i].state != BOUND
       & ctx[i].pass < ctx[c].pass then
      return true;
    end;
  end;
  return false;
end;

function overflowDue(c : Ctx) : boolean;
begin
  -- the marker at the head needs no page and its final render frees the pass
  return ctx[c].state = BIN & !ctx[c].first & sp < LOW
       & !(rbCount > 0 & ctx[c].done = NPRIM);
end;

-- A request of the binning pass before its marker may wait at the head of
-- the port buffer. Any other request that cannot be granted is answered RETRY.
function portWaits(c : Ctx) : boolean;
begin
  return ctx[c].state = BIN | ctx[c].state = WAIT_OLDER
       | ctx[c].state = PARTIAL | ctx[c].state = FREEING;
end;

function grantable(c : Ctx) : boolean;
begin
  return !heapFault & sp > 0
       & (ctx[c].state = BOUND | ctx[c].state = BIN)
       & ctx[c].vcount <= ctx[c].done / RECS + VCAP;
end;

function retryDue(p : Pass) : boolean;
var c : Ctx;
begin
  if !ownerOf(p, c) then return true; end;
  return ctx[c].state != ABORT & !portWaits(c) & !grantable(c);
end;

procedure popRequest();
begin
  for i : QIdx do
    if i + 1 < pqCount then pq[i] := pq[i + 1]; end;
  end;
  pqCount := pqCount - 1;
  undefine pq[pqCount];
end;

function tilesQuiet(c : Ctx; t : Tile) : boolean;
begin
  for q : Prim do
    if ctx[c].lists[t][q] = TAIL | ctx[c].lists[t][q] = FLIGHT then
      return false;
    end;
  end;
  return true;
end;

function inFlight(c : Ctx) : boolean;
begin
  for t : Tile do
    for q : Prim do
      if ctx[c].lists[t][q] = FLIGHT then return true; end;
    end;
  end;
  return false;
end;

function holders(p : Page) : 0..NCTX * (NPAGE + NVPAGE) + NPAGE;
var n : 0..NCTX * (NPAGE + NVPAGE) + NPAGE;
begin
  n := 0;
  for i : Count do
    if i < sp then
      if stack[i] = p then n := n + 1; end;
    end;
  end;
  for c : Ctx do
    for i : Count do
      if i < ctx[c].lcount then
        if ctx[c].llog[i] = p then n := n + 1; end;
      end;
    end;
    for i : VIdx do
      if ctx[c].vbase <= i & i < ctx[c].vcount then
        if ctx[c].vlog[i] = p then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

procedure pushFree(p : Page);
begin
  assert sp < NPAGE "free stack overflow";
  stack[sp] := p;
  sp := sp + 1;
end;

procedure clearCtx(c : Ctx);
begin
  undefine ctx[c];
  ctx[c].state   := IDLE;
  ctx[c].lcount  := 0;
  ctx[c].vcount  := 0;
  ctx[c].vbase   := 0;
  ctx[c].stores  := 0;
  ctx[c].fjob    := NO_FREE;
  ctx[c].rdone   := false;
  ctx[c].fdone   := false;
  ctx[c].first   := false;
  ctx[c].marker  := false;
  ctx[c].aborted := false;
  ctx[c].started := false;
  for t : Tile do
    for q : Prim do ctx[c].lists[t][q] := ABSENT; end;
  end;
end;

procedure epochAdvance(c : Ctx);
begin
  for t : Tile do
    for q : Prim do ctx[c].lists[t][q] := ABSENT; end;
  end;
end;

procedure abortCtx(c : Ctx);
begin
  if binning(c) then
    rbCount := 0;
    rbTile  := 0;
  end;

  -- the tail cache is dropped, writes already issued still complete
  for t : Tile do
    for q : Prim do
      if ctx[c].lists[t][q] = TAIL then ctx[c].lists[t][q] := ABSENT; end;
    end;
  end;

  if beBusy & beCtx = c then
    beBusy := false;
    undefine beCtx;
    undefine beKind;
    for t : Tile do beSeen[t] := false; end;
  end;

  ctx[c].state   := ABORT;
  ctx[c].aborted := true;
  undefine ctx[c].fence;
  if ctx[c].fjob != FREE_FENCE then undefine ctx[c].keep; end;
end;

procedure resetAll();
begin
  sp := 0;
  for p : Page do pushFree(p); end;
  heapFault := false;
  for c : Ctx do clearCtx(c); end;
  nextBind := 0;
  rbCount := 0;
  rbTile := 0;
  undefine pq;
  pqCount := 0;
  gRespV := false;
  undefine gRespSt;
  undefine gRespPass;
  undefine gRespPage;
  for p : Pass do
    gAsk[p] := 0;
    gGot[p] := 0;
    gw[p] := 0;
    undefine gPg[p];
    gAborted[p] := false;
  end;
  gpPass := 0;
  gpBeat := 0;
  chanV := false;
  undefine chanPass;
  undefine chanBeat;
  beBusy := false;
  undefine beCtx;
  undefine beKind;
  for t : Tile do beSeen[t] := false; end;
  for p : Pass do
    for q : Prim do
      for t : Tile do rendered[p][q][t] := 0; end;
    end;
  end;
  errors := 0;
  tooSmall := false;
end;

startstate "reset"
  resetAll();
endstartstate;

-- ----------------------------------------------------------------------------
-- Geometry source
-- ----------------------------------------------------------------------------

-- Records are written in pass order, and a later pass's records once every
-- record of the passes before it is written. With AHEAD, pages may be asked
-- for ahead of the records, for the passes up to GAHEAD beyond the oldest and
-- in any order across them, with up to PORTQ requests in the port buffer and
-- one response in flight. Without it, the source asks only for the page of
-- its next record, so one request is outstanding at a time.
function writable(p : Pass) : boolean;
begin
  for q : Pass do
    if gpPass <= q & q < p & !gAborted[q] & gw[q] < NPRIM then return false; end;
  end;
  return true;
end;

ruleset p : Pass do

  rule "geometry asks for a vertex page"
    gpPass <= p & p <= gpPass + GAHEAD & !gAborted[p]
    & gAsk[p] < NVPAGE & pqCount < PORTQ
    & (AHEAD | (writable(p) & gw[p] < NPRIM & gAsk[p] = gw[p] / RECS))
  ==>
    pq[pqCount] := p;
    pqCount := pqCount + 1;
    gAsk[p] := gAsk[p] + 1;
  endrule;

  rule "geometry writes a vertex record"
    gpPass <= p & !gAborted[p] & gw[p] < NPRIM & gw[p] / RECS < gGot[p]
    & writable(p)
  ==>
  var c : Ctx; v : VIdx;
  begin
    -- the page must still belong to the pass that writes it
    assert ownerOf(p, c) "record written for an unbound pass";
    v := gw[p] / RECS;
    assert ctx[c].vbase <= v & v < ctx[c].vcount & ctx[c].vlog[v] = gPg[p][v]
      "vertex record written to a page its pass does not hold";

    gw[p] := gw[p] + 1;
    if gw[p] % RECS = 0 | gw[p] = NPRIM then undefine gPg[p][v]; end;
  endrule;

endruleset;

rule "geometry takes the page port response"
  gRespV
==>
var p : Pass;
begin
  p := gRespPass;
  if !gAborted[p] then
    switch gRespSt
    case OK:
      gPg[p][gGot[p]] := gRespPage;
      gGot[p] := gGot[p] + 1;
    case ABORTED:
      -- stop vertex writes of the pass, its marker goes next
      gAborted[p] := true;
      gAsk[p] := 0;
      gGot[p] := 0;
      gw[p] := 0;
      undefine gPg[p];
    case RETRY:
      gAsk[p] := gAsk[p] - 1;
    endswitch;
  end;
  gRespV := false;
  undefine gRespSt;
  undefine gRespPass;
  undefine gRespPage;
endrule;

rule "geometry presents a beat"
  gpPass < NPASS & !chanV
  & (gAborted[gpPass] | gpBeat < gw[gpPass]
     | (gpBeat = NPRIM & gw[gpPass] = NPRIM))
==>
  chanV := true;
  chanPass := gpPass;
  if gAborted[gpPass] then
    chanBeat := NPRIM;
  else
    chanBeat := gpBeat;
  end;

  if chanBeat = NPRIM then
    if !gAborted[gpPass] then
      gAsk[gpPass] := 0;
      gGot[gpPass] := 0;
      gw[gpPass] := 0;
    end;
    gpPass := gpPass + 1;
    gpBeat := 0;
  else
    gpBeat := gpBeat + 1;
  end;
endrule;

-- ----------------------------------------------------------------------------
-- Heap manager
-- ----------------------------------------------------------------------------

ruleset c : Ctx do

  rule "bind the oldest unbound pass"
    ctx[c].state = IDLE & nextBind < NPASS & !heapFault
  ==>
    clearCtx(c);
    ctx[c].state := BOUND;
    ctx[c].pass  := nextBind;
    ctx[c].done  := 0;
    ctx[c].lfill := 0;
    nextBind := nextBind + 1;
  endrule;

  rule "page port answers"
    pqCount > 0 & !gRespV & ctx[c].state != IDLE & ctx[c].pass = pq[0]
    & (ctx[c].state = ABORT | grantable(c))
  ==>
    gRespV := true;
    gRespPass := pq[0];
    popRequest();
    if ctx[c].state = ABORT then
      gRespSt := ABORTED;
    else
      sp := sp - 1;
      ctx[c].vlog[ctx[c].vcount] := stack[sp];
      ctx[c].vcount := ctx[c].vcount + 1;
      gRespSt := OK;
      gRespPage := stack[sp];
      undefine stack[sp];
    end;
  endrule;

  rule "free one page"
    ctx[c].fjob != NO_FREE & !heapFault
  ==>
  var limit : VCount;
  begin
    assert !inFlight(c) "page freed under an outstanding list write";
    if ctx[c].fjob = FREE_ALL then
      limit := ctx[c].vcount;
    else
      limit := ctx[c].keep;
    end;

    if ctx[c].lcount > 0 then
      ctx[c].lcount := ctx[c].lcount - 1;
      pushFree(ctx[c].llog[ctx[c].lcount]);
      undefine ctx[c].llog[ctx[c].lcount];
    elsif ctx[c].vbase < limit then
      pushFree(ctx[c].vlog[ctx[c].vbase]);
      undefine ctx[c].vlog[ctx[c].vbase];
      ctx[c].vbase := ctx[c].vbase + 1;
    else
      ctx[c].fjob := NO_FREE;
      ctx[c].fdone := true;
    end;
  endrule;

endruleset;

rule "page port answers retry"
  pqCount > 0 & !gRespV & retryDue(pq[0])
==>
  gRespV := true;
  gRespPass := pq[0];
  gRespSt := RETRY;
  popRequest();
endrule;

rule "rebuild the free stack"
  heapFault
  & forall c : Ctx do
      ctx[c].state = IDLE
      | (ctx[c].state = ABORT & ctx[c].marker & ctx[c].stores = 0
         & !inFlight(c) & !(beBusy & beCtx = c))
    endforall
==>
  sp := 0;
  for p : Page do pushFree(p); end;
  for c : Ctx do
    if ctx[c].state = ABORT then clearCtx(c); end;
  end;
  heapFault := false;
endrule;

-- ----------------------------------------------------------------------------
-- Setup, replay buffer and list writer
-- ----------------------------------------------------------------------------

ruleset c : Ctx do

  rule "start binning"
    ctx[c].state = BOUND & chanV & chanPass = ctx[c].pass
    & !exists i : Ctx do binning(i) endexists
  ==>
    ctx[c].state := BIN;
    rbCount := 0;
    rbTile := 0;
  endrule;

  rule "setup accepts a beat"
    ctx[c].state = BIN & chanV & chanPass = ctx[c].pass
    & !overflowDue(c) & rbCount < DEPTH
  ==>
    assert chanBeat = (ctx[c].done + rbCount) "beat out of order";
    rbCount := rbCount + 1;
    if chanBeat = NPRIM then ctx[c].marker := true; end;
    chanV := false;
    undefine chanPass;
    undefine chanBeat;
  endrule;

  rule "aborted pass drops a beat"
    ctx[c].state = ABORT & !ctx[c].marker & chanV & chanPass = ctx[c].pass
  ==>
    if chanBeat = NPRIM then ctx[c].marker := true; end;
    chanV := false;
    undefine chanPass;
    undefine chanBeat;
  endrule;

  rule "list writer appends one tile"
    ctx[c].state = BIN & rbCount > 0 & ctx[c].done < NPRIM
    & !overflowDue(c)
    & (ctx[c].lcount > 0 & ctx[c].lfill < SLOTS | sp > 0
       | !covers(ctx[c].done, rbTile))
  ==>
    if covers(ctx[c].done, rbTile) then
      if ctx[c].lcount = 0 | ctx[c].lfill = SLOTS then
        sp := sp - 1;
        ctx[c].llog[ctx[c].lcount] := stack[sp];
        ctx[c].lcount := ctx[c].lcount + 1;
        ctx[c].lfill := 0;
        undefine stack[sp];
      end;
      ctx[c].lists[rbTile][ctx[c].done] := TAIL;
      ctx[c].lfill := ctx[c].lfill + 1;
    end;

    if rbTile = NTILE - 1 then
      rbTile := 0;
      rbCount := rbCount - 1;
      ctx[c].done := ctx[c].done + 1;
      ctx[c].first := false;
    else
      rbTile := rbTile + 1;
    end;
  endrule;

  rule "list page allocation finds the stack empty"
    ctx[c].state = BIN & rbCount > 0 & ctx[c].done < NPRIM & !overflowDue(c)
    & covers(ctx[c].done, rbTile) & sp = 0
    & (ctx[c].lcount = 0 | ctx[c].lfill = SLOTS)
  ==>
    if ctx[c].first then
      -- heap too small for one primitive
      tooSmall := true;
      abortCtx(c);
    else
      ctx[c].state := WAIT_OLDER;
    end;
  endrule;

  rule "free count below the low watermark"
    overflowDue(c)
  ==>
    ctx[c].state := WAIT_OLDER;
  endrule;

  rule "overflow with no older render pending"
    ctx[c].state = WAIT_OLDER & !olderPending(c)
  ==>
    if sp >= RESUME then
      ctx[c].state := BIN;
    else
      -- fence: N is the oldest entry, or one past the last committed
      ctx[c].state := PARTIAL;
      ctx[c].started := false;
      ctx[c].fence := ctx[c].done;
      if rbCount > 0 then
        ctx[c].keep := ctx[c].done / RECS;
      elsif ctx[c].done > 0 then
        ctx[c].keep := (ctx[c].done - 1) / RECS;
      else
        ctx[c].keep := 0;
      end;
      rbTile := 0;
    end;
  endrule;

  rule "end marker reaches the list writer"
    ctx[c].state = BIN & rbCount > 0 & ctx[c].done = NPRIM
  ==>
    ctx[c].state := ENDING;
  endrule;

  rule "marker tail flush complete"
    ctx[c].state = ENDING
    & forall t : Tile do tilesQuiet(c, t) endforall
  ==>
    rbCount := 0;
    rbTile := 0;
    ctx[c].state := QUEUED;
  endrule;

  ruleset t : Tile do

    rule "tail cache writes a tile"
      exists q : Prim do ctx[c].lists[t][q] = TAIL endexists
      & (ctx[c].state = BIN | ctx[c].state = WAIT_OLDER
         | ctx[c].state = PARTIAL | ctx[c].state = ENDING)
    ==>
      for q : Prim do
        if ctx[c].lists[t][q] = TAIL then ctx[c].lists[t][q] := FLIGHT; end;
      end;
    endrule;

    rule "list write response"
      exists q : Prim do ctx[c].lists[t][q] = FLIGHT endexists
    ==>
      for q : Prim do
        if ctx[c].lists[t][q] = FLIGHT then ctx[c].lists[t][q] := MEMORY; end;
      end;
    endrule;

  endruleset;

endruleset;

-- ----------------------------------------------------------------------------
-- Back end
-- ----------------------------------------------------------------------------

ruleset c : Ctx do

  rule "back end starts a partial render"
    !beBusy & ctx[c].state = PARTIAL & !ctx[c].started
    & forall i : Ctx do ctx[i].stores = 0 endforall
  ==>
    beBusy := true;
    beCtx := c;
    beKind := RENDER_PARTIAL;
    ctx[c].started := true;
  endrule;

  rule "back end starts a final render"
    !beBusy & ctx[c].state = QUEUED & !olderPending(c)
    & forall i : Ctx do ctx[i].stores = 0 endforall
  ==>
    beBusy := true;
    beCtx := c;
    beKind := RENDER_FINAL;
    ctx[c].state := FINAL;
  endrule;

  rule "render target store response"
    ctx[c].stores > 0
  ==>
    ctx[c].stores := ctx[c].stores - 1;
  endrule;

endruleset;

ruleset t : Tile do

  rule "back end renders a tile"
    beBusy & !beSeen[t] & tilesQuiet(beCtx, t)
  ==>
  var c : Ctx; v : VIdx;
  begin
    c := beCtx;
    for q : Prim do
      if ctx[c].lists[t][q] = MEMORY
         & (beKind = RENDER_FINAL | q < ctx[c].fence) then
        v := q / RECS;
        assert ctx[c].vbase <= v & v < ctx[c].vcount
          "vertex record read from a freed page";
        assert rendered[ctx[c].pass][q][t] = 0 "primitive rendered twice";
        rendered[ctx[c].pass][q][t] := 1;
      end;
    end;
    beSeen[t] := true;
    ctx[c].stores := ctx[c].stores + 1;
  endrule;

endruleset;

rule "back end finishes a render"
  beBusy & forall t : Tile do beSeen[t] endforall
==>
  ctx[beCtx].rdone := true;
  beBusy := false;
  undefine beCtx;
  undefine beKind;
  for t : Tile do beSeen[t] := false; end;
endrule;

-- ----------------------------------------------------------------------------
-- Pass sequencer
-- ----------------------------------------------------------------------------

ruleset c : Ctx do

  rule "sequencer takes render done"
    ctx[c].rdone
  ==>
    ctx[c].rdone := false;
    switch ctx[c].state
    case PARTIAL:
      epochAdvance(c);
      ctx[c].fjob := FREE_FENCE;
      ctx[c].state := FREEING;
    case FINAL:
      for q : Prim do
        for t : Tile do
          assert !covers(q, t) | rendered[ctx[c].pass][q][t] = 1
            "primitive-tile pair never rendered";
        end;
      end;
      ctx[c].fjob := FREE_ALL;
      ctx[c].state := RELEASE;
    case ABORT:
      -- late message of a render that the abort cut short
    else
      error "render done in an unexpected state";
    endswitch;
  endrule;

  rule "sequencer takes free done"
    ctx[c].fdone
  ==>
    ctx[c].fdone := false;
    switch ctx[c].state
    case FREEING:
      -- replay from N, with the low watermark off for its first primitive
      ctx[c].state := BIN;
      ctx[c].first := true;
      ctx[c].started := false;
      ctx[c].lfill := 0;
      undefine ctx[c].fence;
      undefine ctx[c].keep;
    case RELEASE:
      clearCtx(c);
    case ABORT:
    else
      error "free done in an unexpected state";
    endswitch;
  endrule;

  rule "aborted pass drained"
    ctx[c].state = ABORT & !heapFault & ctx[c].marker & ctx[c].fjob = NO_FREE
    & !ctx[c].rdone & !ctx[c].fdone & ctx[c].stores = 0 & !inFlight(c)
  ==>
    ctx[c].fjob := FREE_ALL;
    ctx[c].keep := 0;
    ctx[c].state := RELEASE;
  endrule;

  rule "bus error aborts a pass"
    errors < NERR
    & (binning(c) | ctx[c].state = QUEUED | ctx[c].state = FINAL)
  ==>
    errors := errors + 1;
    abortCtx(c);
  endrule;

endruleset;

rule "heap bookkeeping error"
  errors < NERR & !heapFault
  & exists c : Ctx do ctx[c].state != IDLE endexists
==>
  errors := errors + 1;
  heapFault := true;
  for c : Ctx do
    ctx[c].fjob := NO_FREE;
    ctx[c].fdone := false;
    if ctx[c].state != IDLE & ctx[c].state != ABORT then
      abortCtx(c);
    end;
  end;
endrule;

rule "all passes done"
  nextBind = NPASS & gpPass = NPASS & !chanV & !heapFault
  & pqCount = 0 & !gRespV
  & forall c : Ctx do ctx[c].state = IDLE endforall
==>
  assert sp = NPAGE "page lost at the end of the run";
  resetAll();
endrule;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "every page held exactly once"
  forall p : Page do holders(p) = 1 endforall;

invariant "free count matches the pages held"
  sp + (ctx[0].lcount + ctx[0].vcount - ctx[0].vbase)
     + (ctx[1].lcount + ctx[1].vcount - ctx[1].vbase) = NPAGE;

invariant "no abort for a heap at or above the minimum"
  NPAGE < MINHEAP | !tooSmall;

liveness "every run of passes finishes"
  nextBind = NPASS & gpPass = NPASS & pqCount = 0 & !gRespV
  & forall c : Ctx do ctx[c].state = IDLE endforall;

-- ----------------------------------------------------------------------------
-- Reachability
-- ----------------------------------------------------------------------------

cover "fence with an empty replay buffer"
  exists c : Ctx do ctx[c].state = PARTIAL & rbCount = 0 & ctx[c].done > 0 endexists;

cover "fence mid-triangle"
  exists c : Ctx do ctx[c].state = WAIT_OLDER & rbTile > 0 endexists;

cover "fence with the marker inside the replay buffer"
  exists c : Ctx do ctx[c].state = PARTIAL & ctx[c].marker endexists;

cover "overflow waits for the older render"
  exists c : Ctx do ctx[c].state = WAIT_OLDER & olderPending(c) endexists;

cover "second flush in one pass"
  exists c : Ctx do ctx[c].state = PARTIAL & !ctx[c].started
    & exists q : Prim do exists t : Tile do
        rendered[ctx[c].pass][q][t] = 1 endexists endexists
  endexists;

cover "geometry writes the next pass while one bins"
  gpPass + 1 < NPASS & gw[gpPass + 1] > 0
  & exists c : Ctx do binning(c) endexists;

cover "page port answers retry"
  gRespV & gRespSt = RETRY;

cover "binning pass asks behind a later pass"
  pqCount = PORTQ & pq[0] > gpPass & pq[PORTQ - 1] = gpPass;

cover "page port answers aborted"
  gRespV & gRespSt = ABORTED;

cover "partial render with the free stack empty"
  sp = 0 & beBusy & beKind = RENDER_PARTIAL;

cover "heap rebuild pending"
  heapFault & exists c : Ctx do ctx[c].state = ABORT endexists;
