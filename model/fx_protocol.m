-- Forssa-IDX ordering and latching protocol, message level

const
  RINGS: 2;
  CTXS: 4;
  NODES: 4;
  SLOTS: 2;
  LIMBO: 2;
  KEYS: 3;
  VALUES: 2;
  ENTRIES: 3;
  LEAF_MAX: 2;
  LEAF_MIN: 1;
  INNER_MAX: 3;
  INNER_MIN: 2;
  SEQS: 8;
  RING0_OPS: 2;
  RING1_OPS: 1;
  SHAPES: 7;
  FIRST_SHAPE: 0;
  LAST_SHAPE: 6;

  -- cover points that some start trees cannot reach, false in a run of such trees
  COVER_LOW_FENCE: true;
  COVER_RIGHT_LINK: true;
  COVER_SPACE_RETRY: true;
  COVER_TREE_GREW: true;
  COVER_RESERVE_FAILS: true;
  COVER_LEAF_SPLIT: true;
  COVER_ROOT_SPLIT: true;
  COVER_BORROW_LEFT: true;
  COVER_BORROW_RIGHT: true;

type
  ring_t: 0..RINGS-1;
  ctx_t: scalarset(CTXS);
  node_t: scalarset(NODES);
  key_t: 1..KEYS;
  fence_t: 0..KEYS+1;
  val_t: 1..VALUES;
  entry_t: 0..ENTRIES-1;
  fill_t: 0..ENTRIES;
  count_t: 0..KEYS;
  level_t: 0..1;
  height_t: 0..2;
  age_t: 0..CTXS-1;
  seq_t: 0..SEQS-1;
  delta_t: -1..1;
  resv_t: 0..2;

  op_t: enum { Search, Insert, Delete, Count };
  status_t: enum { StOk, StNotFound, StNoSpace };
  alloc_t: enum { NFree, NUsed, NLimbo, NOther };
  phase_t: enum { Wait, Look, Read, SlotWait, LimboWait, Acquire, Parked,
                  Granted, Modify, SpaceWait, Done };
  target_t: enum { TAnchor, TNode, TSibling, TLeaf };
  pass_t: enum { PLookup, PFirst, PRefind };
  change_t: enum { MLeaf, MRootLeaf, MSplit, MRootSplit, MEmpty, MBorrow, MMerge };
  point_t: enum { LowFence, RightLink, SpaceRetry, TreeGrew, ReserveFails, LeafSplit, RootSplit, BorrowLeft, BorrowRight };

  node_r: record
    dead: boolean;
    level: level_t;
    fill: fill_t;
    low: fence_t;
    high: fence_t;
    right: node_t;
    count: count_t;
    key: array [entry_t] of fence_t;
    val: array [entry_t] of val_t;
    child: array [entry_t] of node_t;
    ccount: array [entry_t] of count_t;
  end;

  ctx_r: record
    busy: boolean;
    ring: ring_t;
    seq: seq_t;
    age: age_t;
    op: op_t;
    key: key_t;
    val: val_t;
    phase: phase_t;
    pass: pass_t;
    target: target_t;
    inpass: boolean;
    delta: delta_t;
    slot: boolean;
    reserve: resv_t;
    limbo_res: resv_t;
    held: array [node_t] of boolean;
    hold_anchor: boolean;
    cur: node_t;
    level: level_t;
    atroot: boolean;
    pnode: node_t;
    idx: entry_t;
    lnode: node_t;
    snode: node_t;
    sib_left: boolean;
    change: change_t;
    step: 0..4;
    newa: node_t;
    newb: node_t;
    status: status_t;
    result: 0..KEYS;
  end;

var
  node: array [node_t] of node_r;
  alloc: array [node_t] of alloc_t;
  lmask: array [node_t] of array [ctx_t] of boolean;
  owner: array [node_t] of ctx_t;
  anchor_owner: ctx_t;
  parked_on: array [ctx_t] of node_t;
  parked_anchor: array [ctx_t] of boolean;
  root: node_t;
  height: height_t;
  ctx: array [ctx_t] of ctx_r;
  ring_head: array [ring_t] of seq_t;
  ring_tail: array [ring_t] of seq_t;
  amap: array [key_t] of 0..VALUES;
  ring_left: array [ring_t] of 0..RING0_OPS;


-- Counters

function BusyCount(): 0..CTXS;
var n: 0..CTXS;
begin
  n := 0;
  for c: ctx_t do if ctx[c].busy then n := n + 1; endif; endfor;
  return n;
end;

function FreeNodes(): 0..NODES;
var n: 0..NODES;
begin
  n := 0;
  for i: node_t do if alloc[i] = NFree then n := n + 1; endif; endfor;
  return n;
end;

function LimboCount(): 0..NODES;
var n: 0..NODES;
begin
  n := 0;
  for i: node_t do if alloc[i] = NLimbo then n := n + 1; endif; endfor;
  return n;
end;

function Reserved(): 0..2*CTXS;
var n: 0..2*CTXS;
begin
  n := 0;
  for c: ctx_t do if ctx[c].busy then n := n + ctx[c].reserve; endif; endfor;
  return n;
end;

function OtherReserved(me: ctx_t): 0..2*CTXS;
var n: 0..2*CTXS;
begin
  n := 0;
  for c: ctx_t do
    if c != me & ctx[c].busy then n := n + ctx[c].reserve; endif;
  endfor;
  return n;
end;

function LimboReserved(): 0..2*CTXS;
var n: 0..2*CTXS;
begin
  n := 0;
  for c: ctx_t do if ctx[c].busy then n := n + ctx[c].limbo_res; endif; endfor;
  return n;
end;

function SlotsUsed(): 0..CTXS;
var n: 0..CTXS;
begin
  n := 0;
  for c: ctx_t do
    if ctx[c].busy then if ctx[c].slot then n := n + 1; endif; endif;
  endfor;
  return n;
end;

function Present(): count_t;
var n: count_t;
begin
  n := 0;
  for k: key_t do if amap[k] != 0 then n := n + 1; endif; endfor;
  return n;
end;


-- Op classes and hazards

function IsPoint(o: op_t): boolean;
begin
  return o != Count;
end;

function Writes(o: op_t): boolean;
begin
  return o = Insert | o = Delete;
end;

function Conflict(a: ctx_t; b: ctx_t): boolean;
begin
  if IsPoint(ctx[a].op) & IsPoint(ctx[b].op) then
    return ctx[a].key = ctx[b].key & (Writes(ctx[a].op) | Writes(ctx[b].op));
  endif;
  return Writes(ctx[a].op) | Writes(ctx[b].op);
end;

function Older(a: ctx_t; b: ctx_t): boolean;
begin
  return ctx[a].age < ctx[b].age;
end;


-- Node images

function Find(nd: node_r; k: key_t): -1..ENTRIES-1;
begin
  for i: entry_t do
    if i < nd.fill then
      if nd.key[i] = k then return i; endif;
    endif;
  endfor;
  return -1;
end;

function ChildIndex(nd: node_r; k: key_t): entry_t;
var pick: entry_t;
begin
  pick := 0;
  for i: entry_t do
    if i < nd.fill then
      if nd.key[i] <= k then pick := i; endif;
    endif;
  endfor;
  return pick;
end;

procedure CopyEntry(var dst: node_r; d: entry_t; src: node_r; s: entry_t);
begin
  dst.key[d] := src.key[s];
  if src.level = 0 then
    dst.val[d] := src.val[s];
    undefine dst.child[d];
    undefine dst.ccount[d];
  else
    undefine dst.val[d];
    dst.child[d] := src.child[s];
    dst.ccount[d] := src.ccount[s];
  endif;
end;

procedure ClearEntry(var nd: node_r; i: entry_t);
begin
  undefine nd.key[i];
  undefine nd.val[i];
  undefine nd.child[i];
  undefine nd.ccount[i];
end;

-- open a hole at position p
procedure OpenAt(var nd: node_r; p: entry_t);
var i: 0..ENTRIES;
begin
  assert nd.fill < ENTRIES "node overflow";
  i := nd.fill;
  while i > p do
    CopyEntry(nd, i, nd, i - 1);
    i := i - 1;
  end;
  nd.fill := nd.fill + 1;
end;

procedure RemoveAt(var nd: node_r; p: entry_t);
var i: 0..ENTRIES;
begin
  i := p;
  while i + 1 < nd.fill do
    CopyEntry(nd, i, nd, i + 1);
    i := i + 1;
  end;
  ClearEntry(nd, nd.fill - 1);
  nd.fill := nd.fill - 1;
end;

procedure LeafPut(var nd: node_r; k: key_t; v: val_t);
var p: 0..ENTRIES;
begin
  p := 0;
  for i: entry_t do
    if i < nd.fill then
      if nd.key[i] < k then p := i + 1; endif;
    endif;
  endfor;
  OpenAt(nd, p);
  nd.key[p] := k;
  nd.val[p] := v;
  nd.count := nd.fill;
end;

procedure LeafDrop(var nd: node_r; k: key_t);
var i: -1..ENTRIES-1;
begin
  i := Find(nd, k);
  assert i >= 0 "delete of a key missing from its leaf";
  RemoveAt(nd, i);
  nd.count := nd.fill;
end;

-- append the entries of src to dst
procedure Append(var dst: node_r; src: node_r);
begin
  for i: entry_t do
    if i < src.fill then
      CopyEntry(dst, dst.fill, src, i);
      dst.fill := dst.fill + 1;
    endif;
  endfor;
  dst.count := dst.fill;
end;

-- leaf image with k inserted, possibly one entry too many for a leaf
function Inserted(nd: node_r; k: key_t; v: val_t): node_r;
var r: node_r;
begin
  r := nd;
  LeafPut(r, k, v);
  return r;
end;


-- Latches

procedure Grant(c: ctx_t; n: node_t);
begin
  if ctx[c].phase != Parked then error "latch hand-off to a context that is not parked"; endif;
  if ctx[c].target = TSibling then
    if ctx[c].snode != n then error "latch hand-off for the wrong node"; endif;
  elsif ctx[c].target = TAnchor then
    error "node latch handed to a context parked on the anchor";
  else
    if ctx[c].cur != n then error "latch hand-off for the wrong node"; endif;
  endif;
  undefine parked_on[c];
  owner[n] := c;
  ctx[c].held[n] := true;
  ctx[c].phase := Granted;
end;

procedure GrantAnchor(c: ctx_t);
begin
  if ctx[c].phase != Parked | ctx[c].target != TAnchor then
    error "anchor hand-off to a context that is not parked on it";
  endif;
  parked_anchor[c] := false;
  anchor_owner := c;
  ctx[c].hold_anchor := true;
  ctx[c].phase := Granted;
end;

-- release and hand the latch to the oldest waiter
procedure Release(c: ctx_t; n: node_t);
var next: ctx_t;
begin
  if isundefined(owner[n]) then error "release of a free latch"; endif;
  if owner[n] != c | !ctx[c].held[n] then error "release of a latch held by another context"; endif;
  ctx[c].held[n] := false;
  undefine owner[n];
  undefine next;
  for w: ctx_t do
    if !isundefined(parked_on[w]) then
      if parked_on[w] = n then
        if isundefined(next) then next := w;
        elsif Older(w, next) then next := w;
        endif;
      endif;
    endif;
  endfor;
  if !isundefined(next) then Grant(next, n); endif;
end;

procedure ReleaseAnchor(c: ctx_t);
var next: ctx_t;
begin
  if isundefined(anchor_owner) then error "release of a free anchor"; endif;
  if anchor_owner != c | !ctx[c].hold_anchor then error "anchor released by a context that does not hold it"; endif;
  ctx[c].hold_anchor := false;
  undefine anchor_owner;
  undefine next;
  for w: ctx_t do
    if parked_anchor[w] then
      if isundefined(next) then next := w;
      elsif Older(w, next) then next := w;
      endif;
    endif;
  endfor;
  if !isundefined(next) then GrantAnchor(next); endif;
end;

procedure ReleaseAll(c: ctx_t);
begin
  for n: node_t do
    if ctx[c].held[n] then Release(c, n); endif;
  endfor;
  if ctx[c].hold_anchor then ReleaseAnchor(c); endif;
end;

-- a safe node is latched, so its ancestors go, with their counts
procedure ReleaseAncestors(c: ctx_t; n: node_t);
var p: node_t;
begin
  if ctx[c].hold_anchor then ReleaseAnchor(c); endif;
  if !isundefined(ctx[c].pnode) then
    p := ctx[c].pnode;
    if p != n & ctx[c].held[p] then
      node[p].count := node[p].count + ctx[c].delta;
      node[p].ccount[ctx[c].idx] := node[p].ccount[ctx[c].idx] + ctx[c].delta;
      Release(c, p);
      undefine ctx[c].pnode;
      undefine ctx[c].idx;
    endif;
  endif;
end;


-- Reservations, allocation and reclaim

-- the reservation becomes e, or stays as it was when e is not available
function SetReserve(c: ctx_t; e: resv_t): boolean;
begin
  if e <= ctx[c].reserve then
    ctx[c].reserve := e;
    return true;
  endif;
  if FreeNodes() - Reserved() >= e - ctx[c].reserve then
    ctx[c].reserve := e;
    return true;
  endif;
  return false;
end;

function Refers(c: ctx_t; n: node_t): boolean;
begin
  if !ctx[c].busy then return false; endif;
  if ctx[c].held[n] then return true; endif;
  if !isundefined(ctx[c].cur) then if ctx[c].cur = n then return true; endif; endif;
  if !isundefined(ctx[c].lnode) then if ctx[c].lnode = n then return true; endif; endif;
  if !isundefined(ctx[c].pnode) then if ctx[c].pnode = n then return true; endif; endif;
  if !isundefined(ctx[c].snode) then if ctx[c].snode = n then return true; endif; endif;
  return false;
end;

procedure Allocate(c: ctx_t; n: node_t);
begin
  assert alloc[n] = NFree "allocation of a node that is not free";
  assert ctx[c].reserve > 0 "allocation without a reservation";
  for d: ctx_t do
    if Refers(d, n) then error "freed node reused while a context still holds its id"; endif;
  endfor;
  ctx[c].reserve := ctx[c].reserve - 1;
  alloc[n] := NUsed;
end;

procedure ToLimbo(c: ctx_t; n: node_t);
begin
  assert ctx[c].limbo_res > 0 "node freed without a limbo reservation";
  assert alloc[n] = NUsed "node freed twice";
  ctx[c].limbo_res := ctx[c].limbo_res - 1;
  node[n].dead := true;
  alloc[n] := NLimbo;
  for d: ctx_t do
    if ctx[d].busy then lmask[n][d] := ctx[d].inpass; else lmask[n][d] := false; endif;
  endfor;
end;

procedure EndPass(c: ctx_t);
begin
  ctx[c].inpass := false;
  for n: node_t do
    if alloc[n] = NLimbo then lmask[n][c] := false; endif;
  endfor;
end;


-- Node writes

procedure WriteLatched(c: ctx_t; n: node_t; nd: node_r);
begin
  if alloc[n] != NUsed | node[n].dead then error "write into a freed node"; endif;
  if isundefined(owner[n]) then error "latched write without the latch"; endif;
  if owner[n] != c then error "latched write without the latch"; endif;
  node[n] := nd;
end;

-- a new node is written by its allocator without a latch
procedure WriteNew(c: ctx_t; n: node_t; nd: node_r);
begin
  if alloc[n] != NUsed then error "write into a freed node"; endif;
  if !isundefined(owner[n]) then error "new node written while another context holds its latch"; endif;
  node[n] := nd;
end;


-- Context bookkeeping

procedure ClearWork(c: ctx_t);
begin
  undefine ctx[c].target;
  undefine ctx[c].cur;
  undefine ctx[c].level;
  undefine ctx[c].atroot;
  undefine ctx[c].pnode;
  undefine ctx[c].idx;
  undefine ctx[c].lnode;
  undefine ctx[c].snode;
  undefine ctx[c].sib_left;
  undefine ctx[c].change;
  undefine ctx[c].step;
  undefine ctx[c].newa;
  undefine ctx[c].newb;
end;

procedure Complete(c: ctx_t; s: status_t; r: count_t);
begin
  ctx[c].status := s;
  ctx[c].result := r;
  ctx[c].phase := Done;
  undefine ctx[c].pass;
  ClearWork(c);
end;

-- end of an update, the slot and what is left of its reservations go back
procedure Finish(c: ctx_t; s: status_t; r: count_t);
begin
  assert !ctx[c].hold_anchor "update finished holding the anchor";
  for n: node_t do assert !ctx[c].held[n] "update finished holding a latch"; endfor;
  ctx[c].slot := false;
  ctx[c].reserve := 0;
  ctx[c].limbo_res := 0;
  Complete(c, s, r);
end;

procedure StartPassTwo(c: ctx_t);
begin
  ClearWork(c);
  ctx[c].target := TAnchor;
  ctx[c].phase := Acquire;
end;

procedure NoSpace(c: ctx_t; e: resv_t);
begin
  ReleaseAll(c);
  ctx[c].reserve := 0;
  if OtherReserved(c) > 0 | LimboCount() > 0 then
    ClearWork(c);
    ctx[c].phase := SpaceWait;
  else
    if FreeNodes() + LimboCount() >= e then error "NO_SPACE while the pool could hold the insert"; endif;
    Finish(c, StNoSpace, 0);
  endif;
end;


-- Pass two decisions

function Safe(c: ctx_t; nd: node_r): boolean;
begin
  if ctx[c].delta = 0 then return true; endif;
  if ctx[c].delta = 1 then
    if nd.level = 0 then return nd.fill < LEAF_MAX; endif;
    return nd.fill < INNER_MAX;
  endif;
  if ctx[c].atroot then
    if nd.level = 0 then return nd.fill >= 2; endif;
    return nd.fill >= 3;
  endif;
  if nd.level = 0 then return nd.fill > LEAF_MIN; endif;
  return nd.fill > INNER_MIN;
end;

-- the leaf is latched and valid
procedure AtLeaf(c: ctx_t; n: node_t);
var e: resv_t;
    p: node_t;
begin
  ctx[c].lnode := n;
  undefine ctx[c].cur;
  if ctx[c].delta = 0 | Safe(c, node[n]) then
    ctx[c].change := MLeaf;
    ctx[c].step := 0;
    ctx[c].phase := Modify;
  elsif ctx[c].delta = 1 then
    if ctx[c].atroot then
      assert ctx[c].hold_anchor "root split without the anchor";
      e := 2;
      ctx[c].change := MRootSplit;
    else
      assert ctx[c].held[ctx[c].pnode] "split without the parent latch";
      e := 1;
      ctx[c].change := MSplit;
    endif;
    if SetReserve(c, e) then
      ctx[c].step := 0;
      ctx[c].phase := Modify;
    else
      undefine ctx[c].change;
      NoSpace(c, e);
    endif;
  elsif ctx[c].atroot then
    assert ctx[c].hold_anchor "root leaf emptied without the anchor";
    ctx[c].change := MEmpty;
    ctx[c].step := 0;
    ctx[c].phase := Modify;
  else
    p := ctx[c].pnode;
    assert ctx[c].held[p] "underflow without the parent latch";
    if ctx[c].idx > 0 then
      ctx[c].snode := node[p].child[ctx[c].idx - 1];
      ctx[c].sib_left := true;
    else
      ctx[c].snode := node[p].child[ctx[c].idx + 1];
      ctx[c].sib_left := false;
    endif;
    ctx[c].target := TSibling;
    ctx[c].phase := Acquire;
  endif;
end;


-- Checks

-- contexts of a ring hold exactly the sequence numbers between tail and head
function RingConsistent(r: ring_t): boolean;
var n: 0..SEQS;
    found: boolean;
    q: seq_t;
begin
  n := (ring_head[r] - ring_tail[r] + SEQS) % SEQS;
  for j: 0..SEQS-1 do
    if j < n then
      q := (ring_tail[r] + j) % SEQS;
      found := false;
      for c: ctx_t do
        if ctx[c].busy then
          if ctx[c].ring = r & ctx[c].seq = q then
            if found then return false; endif;
            found := true;
          endif;
        endif;
      endfor;
      if !found then return false; endif;
    endif;
  endfor;
  for c: ctx_t do
    if ctx[c].busy then
      if ctx[c].ring = r & (ctx[c].seq - ring_tail[r] + SEQS) % SEQS >= n then return false; endif;
    endif;
  endfor;
  return true;
end;

-- ages are 0 to busy-1 and ring order agrees with age
function AgesConsistent(): boolean;
var b: 0..CTXS;
begin
  b := BusyCount();
  for c: ctx_t do
    if ctx[c].busy then
      if ctx[c].age >= b then return false; endif;
      for d: ctx_t do
        if d != c & ctx[d].busy then
          if ctx[d].age = ctx[c].age then return false; endif;
          if ctx[d].ring = ctx[c].ring & Older(d, c)
             & (ctx[d].seq - ring_tail[ctx[d].ring] + SEQS) % SEQS
               > (ctx[c].seq - ring_tail[ctx[c].ring] + SEQS) % SEQS then
            return false;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return true;
end;

function LeafMatches(nd: node_r; low: fence_t; high: fence_t): boolean;
begin
  if nd.dead | nd.level != 0 | nd.low != low | nd.high != high then return false; endif;
  if nd.fill < 1 | nd.fill > LEAF_MAX | nd.count != nd.fill then return false; endif;
  for i: entry_t do
    if i < nd.fill then
      if nd.key[i] < low | nd.key[i] >= high | nd.key[i] = 0 | nd.key[i] > KEYS then return false; endif;
      if i > 0 then if nd.key[i] <= nd.key[i - 1] then return false; endif; endif;
      if amap[nd.key[i]] != nd.val[i] then return false; endif;
    endif;
  endfor;
  return true;
end;

-- with nothing in flight the tree holds exactly the serial map
function TreeMatchesMap(): boolean;
var used: 0..NODES;
    keys: 0..KEYS+KEYS;
    nd: node_r;
    ch: node_r;
    high: fence_t;
begin
  used := 0;
  for n: node_t do
    if alloc[n] = NUsed then used := used + 1; endif;
    if alloc[n] != NUsed & !node[n].dead then return false; endif;
  endfor;
  if height = 0 then
    return isundefined(root) & used = 0 & Present() = 0;
  endif;
  if isundefined(root) then return false; endif;
  if alloc[root] != NUsed then return false; endif;
  nd := node[root];
  if !isundefined(nd.right) then return false; endif;
  if height = 1 then
    return used = 1 & LeafMatches(nd, 0, KEYS + 1) & nd.fill = Present();
  endif;
  if nd.dead | nd.level != 1 | nd.low != 0 | nd.high != KEYS + 1 then return false; endif;
  if nd.fill < 2 | used != nd.fill + 1 | nd.count != Present() | nd.key[0] != 0 then return false; endif;
  keys := 0;
  for i: entry_t do
    if i < nd.fill then
      if alloc[nd.child[i]] != NUsed then return false; endif;
      ch := node[nd.child[i]];
      if i + 1 < nd.fill then high := nd.key[i + 1]; else high := KEYS + 1; endif;
      if i > 0 then if nd.key[i] <= nd.key[i - 1] then return false; endif; endif;
      if !LeafMatches(ch, nd.key[i], high) then return false; endif;
      if nd.ccount[i] != ch.fill then return false; endif;
      if i + 1 < nd.fill then
        if isundefined(ch.right) then return false; endif;
        if ch.right != nd.child[i + 1] then return false; endif;
      else
        if !isundefined(ch.right) then return false; endif;
      endif;
      for j: entry_t do
        if j < i then if nd.child[j] = nd.child[i] then return false; endif; endif;
      endfor;
      keys := keys + ch.fill;
    endif;
  endfor;
  return keys = Present();
end;

function Idle(): boolean;
begin
  return BusyCount() = 0;
end;


-- Cover points of some start trees

function InRun(p: point_t): boolean;
begin
  switch p
  case LowFence: return COVER_LOW_FENCE;
  case RightLink: return COVER_RIGHT_LINK;
  case SpaceRetry: return COVER_SPACE_RETRY;
  case TreeGrew: return COVER_TREE_GREW;
  case ReserveFails: return COVER_RESERVE_FAILS;
  case LeafSplit: return COVER_LEAF_SPLIT;
  case RootSplit: return COVER_ROOT_SPLIT;
  case BorrowLeft: return COVER_BORROW_LEFT;
  case BorrowRight: return COVER_BORROW_RIGHT;
  endswitch;
end;

procedure Reached(p: point_t);
begin
  switch p
  case LowFence: cover "lookup restarts below the low fence" true;
  case RightLink: cover "lookup follows a right link" true;
  case SpaceRetry: cover "insert retries for space" true;
  case TreeGrew: cover "delete finds the tree grew" true;
  case ReserveFails: cover "reservation fails at a safe node" true;
  case LeafSplit: cover "leaf split" true;
  case RootSplit: cover "root split" true;
  case BorrowLeft: cover "borrow from the left" true;
  case BorrowRight: cover "borrow from the right" true;
  endswitch;
end;


-- Start trees

procedure MakeLeaf(n: node_t; low: fence_t; high: fence_t; k0: key_t; k1: 0..KEYS);
begin
  undefine node[n];
  alloc[n] := NUsed;
  node[n].dead := false;
  node[n].level := 0;
  node[n].low := low;
  node[n].high := high;
  node[n].key[0] := k0;
  node[n].val[0] := VALUES;
  node[n].fill := 1;
  if k1 != 0 then
    node[n].key[1] := k1;
    node[n].val[1] := VALUES;
    node[n].fill := 2;
  endif;
  node[n].count := node[n].fill;
  for k: key_t do
    if k = k0 | k = k1 then amap[k] := VALUES; endif;
  endfor;
end;

procedure MakeRoot(n: node_t; a: node_t; b: node_t; sep: key_t);
begin
  undefine node[n];
  alloc[n] := NUsed;
  node[n].dead := false;
  node[n].level := 1;
  node[n].low := 0;
  node[n].high := KEYS + 1;
  node[n].fill := 2;
  node[n].key[0] := 0;
  node[n].child[0] := a;
  node[n].ccount[0] := node[a].fill;
  node[n].key[1] := sep;
  node[n].child[1] := b;
  node[n].ccount[1] := node[b].fill;
  node[n].count := node[a].fill + node[b].fill;
  node[a].right := b;
  root := n;
  height := 2;
end;

-- trees at the start, values at VALUES so that an overwrite shows
procedure Init(shape: 0..SHAPES-1);
var n: array [0..NODES-1] of node_t;
    j: 0..NODES;
begin
  undefine node;
  j := 0;
  for i: node_t do
    node[i].dead := true;
    alloc[i] := NFree;
    n[j] := i;
    j := j + 1;
  endfor;
  undefine lmask;
  undefine owner;
  undefine anchor_owner;
  undefine parked_on;
  for c: ctx_t do parked_anchor[c] := false; endfor;
  undefine root;
  height := 0;
  undefine ctx;
  for c: ctx_t do ctx[c].busy := false; endfor;
  for r: ring_t do ring_head[r] := 0; ring_tail[r] := 0; endfor;
  ring_left[0] := RING0_OPS;
  ring_left[1] := RING1_OPS;
  for k: key_t do amap[k] := 0; endfor;

  switch shape
  case 0:
    -- empty
  case 1:
    -- full root leaf
    MakeLeaf(n[0], 0, KEYS + 1, 1, 2);
    root := n[0];
    height := 1;
  case 2:
    -- two leaves that borrow
    MakeLeaf(n[1], 0, 2, 1, 0);
    MakeLeaf(n[2], 2, KEYS + 1, 2, 3);
    MakeRoot(n[0], n[1], n[2], 2);
  case 3:
    -- a merge and a collapse either way
    MakeLeaf(n[1], 0, 3, 1, 0);
    MakeLeaf(n[2], 3, KEYS + 1, 3, 0);
    MakeRoot(n[0], n[1], n[2], 3);
  case 4:
    -- three leaves, the pool full
    MakeLeaf(n[1], 0, 2, 1, 0);
    MakeLeaf(n[2], 2, 3, 2, 0);
    MakeLeaf(n[3], 3, KEYS + 1, 3, 0);
    MakeRoot(n[0], n[1], n[2], 2);
    node[n[0]].fill := 3;
    node[n[0]].key[2] := 3;
    node[n[0]].child[2] := n[3];
    node[n[0]].ccount[2] := 1;
    node[n[0]].count := 3;
    node[n[2]].right := n[3];
  case 5:
    -- two leaves, the last free node held by another tree
    MakeLeaf(n[1], 0, 2, 1, 0);
    MakeLeaf(n[2], 2, KEYS + 1, 2, 0);
    MakeRoot(n[0], n[1], n[2], 2);
    alloc[n[3]] := NOther;
  case 6:
    -- full root leaf, one node free and one in limbo
    MakeLeaf(n[0], 0, KEYS + 1, 1, 2);
    root := n[0];
    height := 1;
    alloc[n[1]] := NLimbo;
    for c: ctx_t do lmask[n[1]][c] := false; endfor;
    alloc[n[3]] := NOther;
  endswitch;
end;


-- Start

ruleset shape: FIRST_SHAPE..LAST_SHAPE do
  startstate "start tree"
  begin
    Init(shape);

    -- a point that no tree of the run can reach counts here
    for p: point_t do
      if !InRun(p) then Reached(p); endif;
    endfor;
  end;
endruleset;

rule "rings drained, start again"
  Idle() & ring_left[0] = 0 & ring_left[1] = 0
==>
begin
  Init(FIRST_SHAPE);
end;


-- Dispatch and hazards

ruleset r: ring_t; o: op_t; k: key_t; c: ctx_t do
  rule "dispatch"
    !ctx[c].busy & ring_left[r] > 0 & (o != Count | k = 1)
  ==>
  var age: age_t;
  begin
    age := BusyCount();
    ctx[c].busy := true;
    ctx[c].ring := r;
    ctx[c].seq := ring_head[r];
    ring_head[r] := (ring_head[r] + 1) % SEQS;
    ring_left[r] := ring_left[r] - 1;
    ctx[c].age := age;
    ctx[c].op := o;
    if o != Count then ctx[c].key := k; endif;
    if o = Insert then ctx[c].val := 1; endif;
    ctx[c].phase := Wait;
    ctx[c].inpass := false;
    ctx[c].slot := false;
    ctx[c].reserve := 0;
    ctx[c].limbo_res := 0;
    for n: node_t do ctx[c].held[n] := false; endfor;
    ctx[c].hold_anchor := false;
  end;
endruleset;

ruleset c: ctx_t do
  rule "hazards clear"
    ctx[c].busy & ctx[c].phase = Wait
    & !exists d: ctx_t do d != c & ctx[d].busy & Older(d, c) & Conflict(c, d) endexists
  ==>
  begin
    ctx[c].phase := Look;
    if IsPoint(ctx[c].op) & Writes(ctx[c].op) then
      ctx[c].pass := PFirst;
    else
      ctx[c].pass := PLookup;
    endif;
  end;
endruleset;


-- Latch-free lookups

ruleset c: ctx_t do
  rule "read tree table"
    ctx[c].busy & ctx[c].phase = Look
  ==>
  begin
    ctx[c].inpass := true;
    if height = 0 then
      EndPass(c);
      if ctx[c].pass = PRefind then error "overwrite found an empty tree"; endif;
      if ctx[c].op = Insert then
        ctx[c].delta := 1;
        ctx[c].phase := SlotWait;
      elsif ctx[c].op = Count then
        Complete(c, StOk, 0);
      else
        Complete(c, StNotFound, 0);
      endif;
    else
      ctx[c].cur := root;
      ctx[c].level := height - 1;
      ctx[c].phase := Read;
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "read node"
    ctx[c].busy & ctx[c].phase = Read
  ==>
  var n: node_t;
      nd: node_r;
      i: -1..ENTRIES-1;
      k: key_t;
  begin
    n := ctx[c].cur;
    nd := node[n];
    if nd.dead | nd.level != ctx[c].level then
      cover "lookup restarts" true;
      undefine ctx[c].cur;
      undefine ctx[c].level;
      ctx[c].phase := Look;
    elsif ctx[c].op = Count then
      EndPass(c);
      Complete(c, StOk, nd.count);
    else
      k := ctx[c].key;
      if k < nd.low then
        Reached(LowFence);
        undefine ctx[c].cur;
        undefine ctx[c].level;
        ctx[c].phase := Look;
      elsif k >= nd.high then
        Reached(RightLink);
        if isundefined(nd.right) then error "key above the high fence at the right edge"; endif;
        ctx[c].cur := nd.right;
      elsif nd.level = 1 then
        ctx[c].cur := nd.child[ChildIndex(nd, k)];
        ctx[c].level := 0;
      else
        i := Find(nd, k);
        undefine ctx[c].cur;
        undefine ctx[c].level;
        switch ctx[c].pass
        case PLookup:
          EndPass(c);
          if i < 0 then Complete(c, StNotFound, 0); else Complete(c, StOk, nd.val[i]); endif;
        case PFirst:
          EndPass(c);
          if i < 0 then
            if ctx[c].op = Delete then
              Complete(c, StNotFound, 0);
            else
              ctx[c].delta := 1;
              ctx[c].phase := SlotWait;
            endif;
          else
            if ctx[c].op = Delete then
              ctx[c].delta := -1;
            else
              ctx[c].delta := 0;
            endif;
            ctx[c].phase := SlotWait;
          endif;
        case PRefind:
          if i < 0 then error "overwrite lost its key"; endif;
          ctx[c].lnode := n;
          ctx[c].cur := n;
          ctx[c].target := TLeaf;
          ctx[c].phase := Acquire;
        endswitch;
      endif;
    endif;
  end;
endruleset;


-- Update slots and limbo reservations

ruleset c: ctx_t do
  rule "take update slot"
    ctx[c].busy & ctx[c].phase = SlotWait & SlotsUsed() < SLOTS
  ==>
  begin
    ctx[c].slot := true;
    if ctx[c].delta = 0 then
      ctx[c].pass := PRefind;
      ctx[c].phase := Look;
    elsif ctx[c].delta = -1 then
      ctx[c].phase := LimboWait;
    else
      StartPassTwo(c);
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "reserve limbo"
    ctx[c].busy & ctx[c].phase = LimboWait
    & height > ctx[c].limbo_res
    & LimboCount() + LimboReserved() + height - ctx[c].limbo_res <= LIMBO
  ==>
  begin
    ctx[c].limbo_res := height;
    StartPassTwo(c);
  end;
endruleset;

ruleset c: ctx_t do
  rule "retry after reservations settle"
    ctx[c].busy & ctx[c].phase = SpaceWait
    & OtherReserved(c) = 0 & LimboCount() = 0
  ==>
  begin
    Reached(SpaceRetry);
    StartPassTwo(c);
  end;
endruleset;


-- Latched accesses

ruleset c: ctx_t do
  rule "request latch"
    ctx[c].busy & ctx[c].phase = Acquire
  ==>
  var n: node_t;
  begin
    if ctx[c].target = TAnchor then
      if isundefined(anchor_owner) then
        anchor_owner := c;
        ctx[c].hold_anchor := true;
        ctx[c].phase := Granted;
      else
        parked_anchor[c] := true;
        ctx[c].phase := Parked;
      endif;
    else
      if ctx[c].target = TSibling then n := ctx[c].snode; else n := ctx[c].cur; endif;
      if isundefined(owner[n]) then
        owner[n] := c;
        ctx[c].held[n] := true;
        ctx[c].phase := Granted;
      else
        cover "context parks on a node latch" true;
        parked_on[c] := n;
        ctx[c].phase := Parked;
      endif;
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "anchor granted"
    ctx[c].busy & ctx[c].phase = Granted & ctx[c].target = TAnchor
  ==>
  begin
    if ctx[c].delta = -1 & height > ctx[c].limbo_res then
      Reached(TreeGrew);
      ReleaseAnchor(c);
      ctx[c].phase := LimboWait;
    elsif height = 0 then
      if ctx[c].delta != 1 then error "update of an empty tree"; endif;
      if SetReserve(c, 1) then
        ctx[c].change := MRootLeaf;
        ctx[c].step := 0;
        ctx[c].phase := Modify;
      else
        NoSpace(c, 1);
      endif;
    else
      ctx[c].cur := root;
      ctx[c].level := height - 1;
      ctx[c].atroot := true;
      ctx[c].target := TNode;
      ctx[c].phase := Acquire;
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "node granted"
    ctx[c].busy & ctx[c].phase = Granted & ctx[c].target = TNode
  ==>
  var n: node_t;
      nd: node_r;
      k: key_t;
      worst: resv_t;
  begin
    n := ctx[c].cur;
    nd := node[n];
    k := ctx[c].key;
    if nd.dead | nd.level != ctx[c].level | k < nd.low | k >= nd.high then
      -- latch coupling from the anchor leaves no way here
      error "pass two found a changed node under its parent latch";
    else
      if Safe(c, nd) then
        if ctx[c].delta = 1 then worst := nd.level; else worst := 0; endif;
        if SetReserve(c, worst) then
          ReleaseAncestors(c, n);
        else
          Reached(ReserveFails);
        endif;
      endif;
      if nd.level = 1 then
        if !isundefined(ctx[c].pnode) then error "second internal level in a height-two tree"; endif;
        ctx[c].pnode := n;
        ctx[c].idx := ChildIndex(nd, k);
        ctx[c].cur := nd.child[ctx[c].idx];
        ctx[c].level := 0;
        ctx[c].atroot := false;
        ctx[c].phase := Acquire;
      else
        AtLeaf(c, n);
      endif;
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "overwrite leaf granted"
    ctx[c].busy & ctx[c].phase = Granted & ctx[c].target = TLeaf
  ==>
  var n: node_t;
      nd: node_r;
      i: -1..ENTRIES-1;
      k: key_t;
      old: val_t;
  begin
    n := ctx[c].lnode;
    nd := node[n];
    k := ctx[c].key;
    i := -1;
    if !nd.dead then
      if nd.level = 0 & nd.low <= k & k < nd.high then i := Find(nd, k); endif;
    endif;
    if i >= 0 then
      old := nd.val[i];
      nd.val[i] := ctx[c].val;
      WriteLatched(c, n, nd);
      Release(c, n);
      if ctx[c].inpass then EndPass(c); endif;
      Finish(c, StOk, old);
    else
      cover "overwrite falls back to pass two" true;
      Release(c, n);
      if ctx[c].inpass then EndPass(c); endif;
      StartPassTwo(c);
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "sibling granted"
    ctx[c].busy & ctx[c].phase = Granted & ctx[c].target = TSibling
  ==>
  var s: node_t;
  begin
    s := ctx[c].snode;
    if node[s].dead | node[s].level != 0 then error "sibling changed under its parent latch"; endif;
    if node[s].fill > LEAF_MIN then
      ctx[c].change := MBorrow;
    else
      ctx[c].change := MMerge;
    endif;
    ctx[c].step := 0;
    ctx[c].phase := Modify;
  end;
endruleset;


-- Modification

ruleset c: ctx_t; n: node_t do
  rule "allocate node"
    ctx[c].busy & ctx[c].phase = Modify & ctx[c].step = 0 & alloc[n] = NFree
    & ((ctx[c].change = MRootLeaf | ctx[c].change = MSplit | ctx[c].change = MRootSplit)
       & isundefined(ctx[c].newa)
     | ctx[c].change = MRootSplit & !isundefined(ctx[c].newa) & isundefined(ctx[c].newb))
  ==>
  begin
    Allocate(c, n);
    if isundefined(ctx[c].newa) then ctx[c].newa := n; else ctx[c].newb := n; endif;
  end;
endruleset;

function Allocated(c: ctx_t): boolean;
begin
  switch ctx[c].change
  case MRootLeaf, MSplit: return !isundefined(ctx[c].newa);
  case MRootSplit: return !isundefined(ctx[c].newb);
  else return true;
  endswitch;
end;

ruleset c: ctx_t do
  rule "modify"
    ctx[c].busy & ctx[c].phase = Modify & Allocated(c)
  ==>
  var x: node_t;
      s: node_t;
      p: node_t;
      y: node_t;
      top: node_t;
      nd: node_r;
      big: node_r;
      left: node_r;
      right: node_r;
      par: node_r;
      k: key_t;
      i: -1..ENTRIES-1;
      old: count_t;
  begin
    k := ctx[c].key;
    if !isundefined(ctx[c].lnode) then x := ctx[c].lnode; endif;
    switch ctx[c].change

    case MLeaf:
      nd := node[x];
      i := Find(nd, k);
      old := 0;
      if ctx[c].delta = 1 then
        assert i < 0 "insert of a present key";
        LeafPut(nd, k, ctx[c].val);
      elsif ctx[c].delta = 0 then
        assert i >= 0 "overwrite of a missing key";
        old := nd.val[i];
        nd.val[i] := ctx[c].val;
      else
        assert i >= 0 "delete of a missing key";
        old := nd.val[i];
        LeafDrop(nd, k);
      endif;
      WriteLatched(c, x, nd);
      ReleaseAll(c);
      Finish(c, StOk, old);

    case MRootLeaf:
      y := ctx[c].newa;
      undefine nd;
      nd.dead := false;
      nd.level := 0;
      nd.fill := 0;
      nd.low := 0;
      nd.high := KEYS + 1;
      LeafPut(nd, k, ctx[c].val);
      WriteNew(c, y, nd);
      root := y;
      height := 1;
      ReleaseAll(c);
      Finish(c, StOk, 0);

    case MSplit, MRootSplit:
      big := Inserted(node[x], k, ctx[c].val);
      y := ctx[c].newa;
      undefine right;
      right.dead := false;
      right.level := 0;
      right.fill := 1;
      CopyEntry(right, 0, big, 2);
      right.count := 1;
      right.low := big.key[2];
      right.high := big.high;
      if isundefined(big.right) then undefine right.right; else right.right := big.right; endif;
      if ctx[c].step = 0 then
        Reached(LeafSplit);
        WriteNew(c, y, right);
        ctx[c].step := 1;
      elsif ctx[c].step = 1 then
        if ctx[c].change = MSplit then
          p := ctx[c].pnode;
          par := node[p];
          OpenAt(par, ctx[c].idx + 1);
          par.key[ctx[c].idx + 1] := big.key[2];
          par.child[ctx[c].idx + 1] := y;
          par.ccount[ctx[c].idx + 1] := 1;
          par.ccount[ctx[c].idx] := 2;
          par.count := par.count + 1;
          WriteLatched(c, p, par);
        else
          Reached(RootSplit);
          top := ctx[c].newb;
          undefine par;
          par.dead := false;
          par.level := 1;
          par.fill := 2;
          par.low := 0;
          par.high := KEYS + 1;
          par.key[0] := 0;
          par.child[0] := x;
          par.ccount[0] := 2;
          par.key[1] := big.key[2];
          par.child[1] := y;
          par.ccount[1] := 1;
          par.count := 3;
          WriteNew(c, top, par);
          root := top;
          height := 2;
        endif;
        ctx[c].step := 2;
      else
        left := big;
        RemoveAt(left, 2);
        left.count := left.fill;
        left.high := big.key[2];
        left.right := y;
        WriteLatched(c, x, left);
        ReleaseAll(c);
        Finish(c, StOk, 0);
      endif;

    case MEmpty:
      if ctx[c].step = 0 then
        cover "tree emptied" true;
        undefine root;
        height := 0;
        ctx[c].step := 1;
      else
        i := Find(node[x], k);
        old := node[x].val[i];
        ToLimbo(c, x);
        ReleaseAll(c);
        Finish(c, StOk, old);
      endif;

    case MBorrow, MMerge:
      s := ctx[c].snode;
      p := ctx[c].pnode;
      i := ctx[c].idx;
      par := node[p];

      if ctx[c].step = 0 then
        -- receiver or merged node, from the images before the change
        ctx[c].result := node[x].val[Find(node[x], k)];
        nd := node[x];
        LeafDrop(nd, k);
        if ctx[c].sib_left then left := node[s]; right := nd; else left := nd; right := node[s]; endif;
        if ctx[c].change = MBorrow then
          if ctx[c].sib_left then
            Reached(BorrowLeft);
            CopyEntry(right, right.fill, left, left.fill - 1);
            right.fill := right.fill + 1;
            right.count := right.fill;
            right.low := left.key[left.fill - 1];
            WriteLatched(c, x, right);
          else
            Reached(BorrowRight);
            CopyEntry(left, left.fill, right, 0);
            left.fill := left.fill + 1;
            left.count := left.fill;
            left.high := right.key[1];
            WriteLatched(c, x, left);
          endif;
        else
          cover "merge" true;
          Append(left, right);
          left.high := right.high;
          if isundefined(right.right) then undefine left.right; else left.right := right.right; endif;
          if ctx[c].sib_left then WriteLatched(c, s, left); else WriteLatched(c, x, left); endif;
        endif;
        ctx[c].step := 1;

      elsif ctx[c].step = 1 then
        -- parent
        if ctx[c].change = MBorrow then
          if ctx[c].sib_left then
            par.key[i] := node[x].low;
            par.ccount[i] := node[x].fill;
            par.ccount[i - 1] := node[s].fill - 1;
          else
            par.key[i + 1] := node[x].high;
            par.ccount[i] := node[x].fill;
            par.ccount[i + 1] := node[s].fill - 1;
          endif;
        else
          if ctx[c].sib_left then
            par.ccount[i - 1] := node[s].fill;
            RemoveAt(par, i);
          else
            par.ccount[i] := node[x].fill;
            RemoveAt(par, i + 1);
          endif;
        endif;
        par.count := par.count - 1;
        WriteLatched(c, p, par);
        ctx[c].step := 2;

      elsif ctx[c].step = 2 & ctx[c].change = MBorrow then
        -- donor
        nd := node[s];
        if ctx[c].sib_left then
          RemoveAt(nd, nd.fill - 1);
          nd.high := node[x].low;
        else
          RemoveAt(nd, 0);
          nd.low := nd.key[0];
        endif;
        nd.count := nd.fill;
        WriteLatched(c, s, nd);
        ReleaseAll(c);
        Finish(c, StOk, ctx[c].result);

      elsif ctx[c].step = 2 then
        -- right node dies
        if ctx[c].sib_left then ToLimbo(c, x); else ToLimbo(c, s); endif;
        Release(c, x);
        Release(c, s);
        if node[p].fill = 1 then
          if !ctx[c].hold_anchor then error "root collapse without the anchor"; endif;
          ctx[c].step := 3;
        else
          ReleaseAll(c);
          Finish(c, StOk, ctx[c].result);
        endif;
      elsif ctx[c].step = 3 then
        cover "root collapse" true;
        root := node[p].child[0];
        height := 1;
        ctx[c].step := 4;
      else
        ToLimbo(c, p);
        ReleaseAll(c);
        Finish(c, StOk, ctx[c].result);
      endif;
    endswitch;
  end;
endruleset;


-- Reclaim

ruleset n: node_t do
  rule "node leaves limbo"
    alloc[n] = NLimbo & forall c: ctx_t do !lmask[n][c] endforall
  ==>
  begin
    if !isundefined(owner[n]) then error "node left limbo while latched"; endif;
    alloc[n] := NFree;
    undefine node[n];
    node[n].dead := true;
    undefine lmask[n];
  end;
endruleset;


-- Retirement

ruleset c: ctx_t do
  rule "retire"
    ctx[c].busy & ctx[c].phase = Done
    & !exists d: ctx_t do d != c & ctx[d].busy & ctx[d].ring = ctx[c].ring & Older(d, c) endexists
  ==>
  var k: key_t;
      r: ring_t;
      a: age_t;
  begin
    r := ctx[c].ring;
    if ctx[c].seq != ring_tail[r] then error "retirement out of ring order"; endif;
    ring_tail[r] := (ring_tail[r] + 1) % SEQS;

    if ctx[c].slot | ctx[c].reserve != 0 | ctx[c].limbo_res != 0 | ctx[c].inpass
       | ctx[c].hold_anchor | !isundefined(parked_on[c]) | parked_anchor[c] then
      error "context retired holding resources";
    endif;
    for n: node_t do
      if ctx[c].held[n] then error "context retired holding a latch"; endif;
      if alloc[n] = NLimbo then
        if lmask[n][c] then error "context retired with a limbo mask bit"; endif;
      endif;
    endfor;

    -- serial replay at the commit point
    switch ctx[c].op
    case Search:
      k := ctx[c].key;
      if amap[k] = 0 then
        if ctx[c].status != StNotFound then error "SEARCH differs from serial order"; endif;
      else
        if ctx[c].status != StOk | ctx[c].result != amap[k] then error "SEARCH differs from serial order"; endif;
      endif;
    case Insert:
      k := ctx[c].key;
      if ctx[c].status = StOk then
        if ctx[c].result != amap[k] then error "INSERT previous value differs from serial order"; endif;
        amap[k] := ctx[c].val;
      elsif ctx[c].status != StNoSpace then
        error "INSERT with an unexpected status";
      endif;
    case Delete:
      k := ctx[c].key;
      if amap[k] = 0 then
        if ctx[c].status != StNotFound then error "DELETE differs from serial order"; endif;
      else
        if ctx[c].status != StOk | ctx[c].result != amap[k] then error "DELETE differs from serial order"; endif;
        amap[k] := 0;
      endif;
    case Count:
      if ctx[c].status != StOk | ctx[c].result != Present() then error "COUNT differs from serial order"; endif;
    endswitch;

    a := ctx[c].age;
    undefine ctx[c];
    ctx[c].busy := false;
    for d: ctx_t do
      if ctx[d].busy then
        if ctx[d].age > a then ctx[d].age := ctx[d].age - 1; endif;
      endif;
    endfor;
  end;
endruleset;


-- Properties

invariant "exclusive latch ownership"
  forall n: node_t do
    forall c: ctx_t do
      ctx[c].busy -> (ctx[c].held[n] = (!isundefined(owner[n]) & owner[n] = c))
    endforall
  endforall
  & forall c: ctx_t do
      ctx[c].busy -> (ctx[c].hold_anchor = (!isundefined(anchor_owner) & anchor_owner = c))
    endforall;

invariant "latches owned by live contexts"
  forall n: node_t do
    !isundefined(owner[n]) -> ctx[owner[n]].busy
  endforall
  & (!isundefined(anchor_owner) -> ctx[anchor_owner].busy);

invariant "contexts accounted per ring"
  forall r: ring_t do RingConsistent(r) endforall
  & AgesConsistent();

invariant "slots within budget"
  SlotsUsed() <= SLOTS;

invariant "reservations covered"
  Reserved() <= FreeNodes()
  & LimboCount() + LimboReserved() <= LIMBO;

invariant "idle tree equals the serial map"
  Idle() -> TreeMatchesMap();
