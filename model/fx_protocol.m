-- Forssa-IDX update protocol with the tree latch, message level

const
  CTXS: 3;
  SLOTS: 2;
  READS: 1;
  NODES: 3;
  KEYS: 3;
  VALUES: 2;
  ENTRIES: 2;
  LEAF_MAX: 2;
  STEPS: 5;
  SHAPES: 7;
  FIRST_SHAPE: 0;
  LAST_SHAPE: 6;

  -- cover points that some start trees cannot reach, false in a run of such trees
  COVER_SWITCH: true;
  COVER_ROOT_SPLIT: true;
  COVER_BORROW: true;
  COVER_MERGE: true;
  COVER_EMPTY_TREE: true;
  COVER_EMPTY_INSERT: true;
  COVER_NO_SPACE: true;
  COVER_SPACE_WAIT: true;
  COVER_RIGHT_LINK: true;
  COVER_REDESCENT: true;
  COVER_OWN_PATH: true;

type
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
  delta_t: -1..1;
  step_t: 0..STEPS;

  op_t: enum { Search, Count, Insert, Delete };
  status_t: enum { StOk, StNotFound, StNoSpace };
  alloc_t: enum { NFree, NUsed, NLimbo, NOther };
  phase_t: enum { Wait, Look, Read, SlotWait, LatchWait, Granted, LeafWait, LeafHeld,
                  LeafEdited, CountWait, Modify, SpaceWait };
  mode_t: enum { Shared, Exclusive };
  change_t: enum { CEdit, CEmptyInsert, CRootSplit, CEmptyTree, CBorrow, CMerge };
  action_t: enum { AWrite, AFree, ATable };
  point_t: enum { SwitchPath, RootSplit, Borrow, Merge, EmptyTree, EmptyInsert, NoSpace,
                  SpaceWaitPoint, RightLink, Redescent, OwnPath };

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

  -- a count-add, held by the cache's miss slot until its line fills
  add_r: record
    valid: boolean;
    node: node_t;
    idx: entry_t;
    delta: delta_t;
  end;

  -- one step of a structural change, planned when the latch is granted
  step_r: record
    action: action_t;
    node: node_t;
    image: node_r;
  end;

  ctx_r: record
    busy: boolean;
    age: age_t;
    op: op_t;
    key: key_t;
    phase: phase_t;
    passone: boolean;
    inpass: boolean;
    cur: node_t;
    level: level_t;
    result: 0..KEYS;
    status: status_t;

    -- pass one's path and whether a structure change has been marked since.
    -- A path of the slot's own descent goes stale when its parent is
    -- written or the root moves, and its leaf fill when the leaf is written.
    delta: delta_t;
    parent: node_t;
    idx: entry_t;
    leaf: node_t;
    fill: fill_t;
    stale: boolean;
    own: boolean;
    leaf_moved: boolean;

    slot: boolean;
    want: mode_t;
    hold: mode_t;
    leaf_held: boolean;
    image: node_r;

    change: change_t;
    marked: boolean;
    steps: 0..STEPS;
    step: step_t;
    plan: array [0..STEPS-1] of step_r;
    new_root: node_t;
    new_height: height_t;
  end;

var
  node: array [node_t] of node_r;
  alloc: array [node_t] of alloc_t;
  lmask: array [node_t] of array [ctx_t] of boolean;
  leaf_owner: array [node_t] of ctx_t;
  parked_on: array [ctx_t] of node_t;
  root: node_t;
  height: height_t;
  in_progress: boolean;
  ctx: array [ctx_t] of ctx_r;
  adds: array [ctx_t] of add_r;
  amap: array [key_t] of 0..VALUES;
  issued: 0..CTXS;
  reads: 0..READS;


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

function Writes(o: op_t): boolean;
begin
  return o = Insert | o = Delete;
end;

function UpdatesInFlight(): boolean;
begin
  return exists c: ctx_t do ctx[c].busy & Writes(ctx[c].op) endexists;
end;


-- Hazards of the dispatcher

function Conflict(a: ctx_t; b: ctx_t): boolean;
begin
  if ctx[a].op = Count | ctx[b].op = Count then
    return Writes(ctx[a].op) | Writes(ctx[b].op);
  endif;
  return ctx[a].key = ctx[b].key & (Writes(ctx[a].op) | Writes(ctx[b].op));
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

function EmptyLeaf(low: fence_t; high: fence_t): node_r;
var nd: node_r;
begin
  undefine nd;
  nd.dead := false;
  nd.level := 0;
  nd.fill := 0;
  nd.count := 0;
  nd.low := low;
  nd.high := high;
  return nd;
end;

-- leaf image with k set to v, added when missing
function LeafPut(nd: node_r; k: key_t; v: val_t): node_r;
var r: node_r;
    p: 0..ENTRIES;
    i: -1..ENTRIES-1;
begin
  r := nd;
  i := Find(r, k);
  if i >= 0 then
    r.val[i] := v;
    return r;
  endif;
  if r.fill = ENTRIES then error "leaf overflow"; endif;
  p := 0;
  for j: entry_t do
    if j < r.fill then
      if r.key[j] < k then p := j + 1; endif;
    endif;
  endfor;
  if p = 0 & r.fill = 1 then
    r.key[1] := r.key[0];
    r.val[1] := r.val[0];
  endif;
  r.key[p] := k;
  r.val[p] := v;
  r.fill := r.fill + 1;
  r.count := r.fill;
  return r;
end;

function LeafDrop(nd: node_r; k: key_t): node_r;
var r: node_r;
    i: -1..ENTRIES-1;
begin
  r := nd;
  i := Find(r, k);
  if i < 0 then error "delete of a key missing from its leaf"; endif;
  if i = 0 & r.fill = 2 then
    r.key[0] := r.key[1];
    r.val[0] := r.val[1];
  endif;
  undefine r.key[r.fill - 1];
  undefine r.val[r.fill - 1];
  r.fill := r.fill - 1;
  r.count := r.fill;
  return r;
end;

function Edited(c: ctx_t; nd: node_r): node_r;
begin
  if ctx[c].delta = -1 then
    return LeafDrop(nd, ctx[c].key);
  endif;
  return LeafPut(nd, ctx[c].key, 1);
end;

-- a leaf edit keeps the leaf between one entry and full
function Safe(c: ctx_t; fill: fill_t): boolean;
begin
  switch ctx[c].delta
  case 0: return true;
  case 1: return fill < LEAF_MAX;
  else return fill >= 2;
  endswitch;
end;

-- the checks of a latched leaf: tree, level, dead flag, fences and key presence
function LeafValid(c: ctx_t; n: node_t): boolean;
var nd: node_r;
    k: key_t;
begin
  if alloc[n] != NUsed then return false; endif;
  nd := node[n];
  k := ctx[c].key;
  if nd.dead | nd.level != 0 | k < nd.low | k >= nd.high then return false; endif;
  return (Find(nd, k) >= 0) = (ctx[c].delta != 1);
end;


-- Cover points of some start trees

function InRun(p: point_t): boolean;
begin
  switch p
  case SwitchPath: return COVER_SWITCH;
  case RootSplit: return COVER_ROOT_SPLIT;
  case Borrow: return COVER_BORROW;
  case Merge: return COVER_MERGE;
  case EmptyTree: return COVER_EMPTY_TREE;
  case EmptyInsert: return COVER_EMPTY_INSERT;
  case NoSpace: return COVER_NO_SPACE;
  case SpaceWaitPoint: return COVER_SPACE_WAIT;
  case RightLink: return COVER_RIGHT_LINK;
  case Redescent: return COVER_REDESCENT;
  case OwnPath: return COVER_OWN_PATH;
  endswitch;
end;

procedure Reached(p: point_t);
begin
  switch p
  case SwitchPath: cover "leaf edit switches to the structural path" true;
  case RootSplit: cover "root split" true;
  case Borrow: cover "borrow" true;
  case Merge: cover "merge and root collapse" true;
  case EmptyTree: cover "tree emptied" true;
  case EmptyInsert: cover "insert into an empty tree" true;
  case NoSpace: cover "NO_SPACE" true;
  case SpaceWaitPoint: cover "wait for a quiet pool" true;
  case RightLink: cover "lookup follows a right link" true;
  case Redescent: cover "leaf edit descends again" true;
  case OwnPath: cover "exclusive attempt reads no node of its own path" true;
  endswitch;
end;


-- Tree latch

function Holds(c: ctx_t; m: mode_t): boolean;
begin
  if !ctx[c].busy | isundefined(ctx[c].hold) then return false; endif;
  return ctx[c].hold = m;
end;

function Waits(c: ctx_t): boolean;
begin
  return ctx[c].busy & ctx[c].phase = LatchWait;
end;

-- the grant rule of one waiter, from the holders and the older waiters
function Grantable(c: ctx_t): boolean;
begin
  if !Waits(c) then return false; endif;
  if ctx[c].want = Shared then
    return !exists d: ctx_t do
      d != c & (Holds(d, Exclusive) | Waits(d) & Older(d, c) & ctx[d].want = Exclusive)
    endexists;
  endif;
  return !exists d: ctx_t do
    d != c & (Holds(d, Shared) | Holds(d, Exclusive) | Waits(d) & Older(d, c))
  endexists;
end;

procedure GrantTree(c: ctx_t);
begin
  if ctx[c].phase != LatchWait | !isundefined(ctx[c].hold) then
    error "tree latch granted to a slot that is not waiting";
  endif;
  ctx[c].hold := ctx[c].want;
  undefine ctx[c].want;
  ctx[c].phase := Granted;
end;

procedure ReleaseTree(c: ctx_t; m: mode_t);
begin
  if isundefined(ctx[c].hold) then error "release of a tree latch that is not held"; endif;
  if ctx[c].hold != m then error "tree latch released in the wrong mode"; endif;
  undefine ctx[c].hold;
end;

procedure RequestTree(c: ctx_t; m: mode_t);
begin
  ctx[c].want := m;
  ctx[c].phase := LatchWait;
end;


-- Leaf latch

procedure GrantLeaf(c: ctx_t; n: node_t);
begin
  if ctx[c].phase != LeafWait then error "leaf latch handed to a slot that is not parked"; endif;
  if parked_on[c] != n | ctx[c].leaf != n then error "leaf latch handed over for the wrong node"; endif;
  undefine parked_on[c];
  leaf_owner[n] := c;
  ctx[c].leaf_held := true;
  ctx[c].phase := LeafHeld;
end;

procedure RequestLeaf(c: ctx_t);
var n: node_t;
begin
  n := ctx[c].leaf;
  if isundefined(leaf_owner[n]) then
    leaf_owner[n] := c;
    ctx[c].leaf_held := true;
    ctx[c].phase := LeafHeld;
  else
    cover "leaf edit parks on the leaf latch" true;
    parked_on[c] := n;
    ctx[c].phase := LeafWait;
  endif;
end;

-- release and hand the latch to the oldest parked slot
procedure ReleaseLeaf(c: ctx_t);
var n: node_t;
    next: ctx_t;
begin
  n := ctx[c].leaf;
  if !ctx[c].leaf_held | isundefined(leaf_owner[n]) then error "release of a leaf latch that is not held"; endif;
  if leaf_owner[n] != c then error "release of a leaf latch held by another slot"; endif;
  ctx[c].leaf_held := false;
  undefine leaf_owner[n];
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
  if !isundefined(next) then GrantLeaf(next, n); endif;
end;


-- Allocation and reclaim

procedure Allocate(c: ctx_t; n: node_t);
begin
  if alloc[n] != NFree then error "allocation of a node that is not free"; endif;
  for d: ctx_t do
    if ctx[d].busy & ctx[d].phase = Read then
      if ctx[d].cur = n then error "free node reused while a lookup still reads it"; endif;
    endif;
  endfor;
  alloc[n] := NUsed;
  undefine node[n];
  node[n].dead := false;
end;

procedure ToLimbo(n: node_t);
begin
  if alloc[n] != NUsed then error "node freed twice"; endif;
  node[n].dead := true;
  alloc[n] := NLimbo;
  for d: ctx_t do
    lmask[n][d] := ctx[d].busy & ctx[d].inpass;
  endfor;
end;

procedure EndPass(c: ctx_t);
begin
  ctx[c].inpass := false;
  for n: node_t do
    if alloc[n] = NLimbo then lmask[n][c] := false; endif;
  endfor;
end;

procedure WriteNode(n: node_t; nd: node_r);
begin
  if alloc[n] != NUsed then error "write into a node that is not in use"; endif;
  if node[n].dead then error "write into a dead node"; endif;
  node[n] := nd;
  for d: ctx_t do
    if ctx[d].busy & !isundefined(ctx[d].own) then
      if ctx[d].own & !isundefined(ctx[d].parent) then
        if ctx[d].parent = n then ctx[d].stale := true; endif;
      endif;
      if ctx[d].own & !isundefined(ctx[d].leaf) then
        if ctx[d].leaf = n then ctx[d].leaf_moved := true; endif;
      endif;
    endif;
  endfor;
end;

-- a root or height change ends every own path
procedure RootMoved();
begin
  for d: ctx_t do
    if ctx[d].busy & !isundefined(ctx[d].own) then
      if ctx[d].own then ctx[d].stale := true; endif;
    endif;
  endfor;
end;


-- Structure version and the change in progress

-- every path of pass one read before this point stops being reusable
procedure BumpVersion();
begin
  for d: ctx_t do
    if ctx[d].busy & !isundefined(ctx[d].stale) & !isundefined(ctx[d].own) then
      if !ctx[d].own then ctx[d].stale := true; endif;
    endif;
  endfor;
end;

procedure Mark(c: ctx_t);
begin
  if in_progress then error "two structure changes in progress on one tree"; endif;
  in_progress := true;
  ctx[c].marked := true;
  BumpVersion();
end;

procedure Unmark(c: ctx_t);
begin
  if !in_progress | !ctx[c].marked then error "unmark of a tree that this slot did not mark"; endif;
  in_progress := false;
  ctx[c].marked := false;
  BumpVersion();
end;


-- Tree image against the serial map

function LeafMatches(nd: node_r; low: fence_t; high: fence_t): boolean;
begin
  if nd.dead | nd.level != 0 | nd.low != low | nd.high != high then return false; endif;
  if nd.fill < 1 | nd.count != nd.fill then return false; endif;
  for i: entry_t do
    if i < nd.fill then
      if nd.key[i] < low | nd.key[i] >= high | nd.key[i] = 0 | nd.key[i] > KEYS then return false; endif;
      if i > 0 then if nd.key[i] <= nd.key[i - 1] then return false; endif; endif;
      if amap[nd.key[i]] != nd.val[i] then return false; endif;
    endif;
  endfor;
  return true;
end;

-- keys, values, fences, links, counts and the pool, with no change in flight
function TreeMatchesMap(): boolean;
var used: 0..NODES;
    keys: 0..KEYS+KEYS;
    nd: node_r;
    ch: node_r;
    high: fence_t;
begin
  if in_progress then return false; endif;
  used := 0;
  for n: node_t do
    if alloc[n] = NUsed then used := used + 1; endif;
    if alloc[n] = NUsed & node[n].dead then return false; endif;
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
  if nd.fill != 2 | used != 3 | nd.count != Present() | nd.key[0] != 0 then return false; endif;
  keys := 0;
  for i: entry_t do
    if alloc[nd.child[i]] != NUsed then return false; endif;
    ch := node[nd.child[i]];
    if i + 1 < nd.fill then high := nd.key[i + 1]; else high := KEYS + 1; endif;
    if !LeafMatches(ch, nd.key[i], high) then return false; endif;
    if nd.ccount[i] != ch.fill then return false; endif;
    if i = 0 then
      if isundefined(ch.right) then return false; endif;
      if ch.right != nd.child[1] then return false; endif;
    else
      if !isundefined(ch.right) then return false; endif;
    endif;
    keys := keys + ch.fill;
  endfor;
  return keys = Present() & nd.child[0] != nd.child[1];
end;


-- Retirement

procedure Retire(c: ctx_t);
var k: key_t;
begin
  if ctx[c].slot & !isundefined(ctx[c].hold) then error "retired holding the tree latch"; endif;
  if ctx[c].leaf_held | ctx[c].marked then
    error "retired holding a leaf latch or a mark";
  endif;
  if ctx[c].inpass then EndPass(c); endif;
  if ctx[c].op != Count then k := ctx[c].key; endif;
  switch ctx[c].op
  case Search:
    if ctx[c].status = StOk then
      if amap[k] != ctx[c].result then error "lookup returns a wrong value"; endif;
    elsif amap[k] != 0 then
      error "lookup misses a committed key";
    endif;
  case Count:
    if ctx[c].result != Present() then error "COUNT differs from the serial map"; endif;
  case Insert:
    if ctx[c].status = StOk then amap[k] := 1; endif;
  case Delete:
    if ctx[c].status = StOk then
      if amap[k] = 0 then error "delete of a key that the serial map lacks"; endif;
      amap[k] := 0;
    elsif amap[k] != 0 then
      error "NOT_FOUND for a committed key";
    endif;
  endswitch;
  undefine ctx[c];
  ctx[c].busy := false;
end;


-- the path and pass one's findings are not read again
procedure DropPath(c: ctx_t);
begin
  undefine ctx[c].parent;
  undefine ctx[c].idx;
  undefine ctx[c].leaf;
  undefine ctx[c].fill;
  undefine ctx[c].stale;
  undefine ctx[c].own;
  undefine ctx[c].leaf_moved;
  undefine ctx[c].delta;
end;


-- Structural change plan, from the images as the change reads them

procedure AddStep(c: ctx_t; a: action_t; n: node_t; nd: node_r);
var s: 0..STEPS-1;
begin
  s := ctx[c].steps;
  ctx[c].plan[s].action := a;
  ctx[c].plan[s].node := n;
  if a = AWrite then ctx[c].plan[s].image := nd; endif;
  ctx[c].steps := s + 1;
end;

procedure AddTable(c: ctx_t; n: node_t; h: height_t);
var s: 0..STEPS-1;
begin
  s := ctx[c].steps;
  ctx[c].plan[s].action := ATable;
  ctx[c].new_root := n;
  ctx[c].new_height := h;
  ctx[c].steps := s + 1;
end;

function FreeNode(skip: node_t): node_t;
var pick: node_t;
begin
  undefine pick;
  for n: node_t do
    if alloc[n] = NFree & isundefined(pick) then
      if isundefined(skip) then pick := n; elsif n != skip then pick := n; endif;
    endif;
  endfor;
  return pick;
end;

-- nodes the change needs from the allocator
function Need(c: ctx_t): 0..2;
begin
  switch ctx[c].change
  case CEmptyInsert: return 1;
  case CRootSplit: return 2;
  else return 0;
  endswitch;
end;

-- the fill that the shared attempt read, while no write has met the leaf
function LeafFill(c: ctx_t): fill_t;
begin
  if !isundefined(ctx[c].own) & !isundefined(ctx[c].fill) then
    if ctx[c].own & !ctx[c].leaf_moved then return ctx[c].fill; endif;
  endif;
  return node[ctx[c].leaf].fill;
end;

-- classify at the leaf of the current path
procedure Classify(c: ctx_t);
var sib: node_t;
begin
  if height = 0 then
    if ctx[c].delta != 1 then error "update of a key in an empty tree"; endif;
    ctx[c].change := CEmptyInsert;
  elsif Safe(c, LeafFill(c)) then
    ctx[c].change := CEdit;
  elsif ctx[c].delta = 1 then
    if height = 2 then error "leaf split below the root"; endif;
    ctx[c].change := CRootSplit;
  elsif height = 1 then
    ctx[c].change := CEmptyTree;
  else
    sib := node[ctx[c].parent].child[1 - ctx[c].idx];
    if node[sib].fill >= 2 then
      ctx[c].change := CBorrow;
    else
      ctx[c].change := CMerge;
    endif;
  endif;
end;

procedure Plan(c: ctx_t; a: node_t; b: node_t);
var x: node_t;
    p: node_t;
    s: node_t;
    i: entry_t;
    leaf: node_r;
    sib: node_r;
    par: node_r;
    big: array [0..2] of key_t;
    vals: array [0..2] of val_t;
    j: 0..3;
    nd: node_r;
    k: key_t;
begin
  ctx[c].steps := 0;
  ctx[c].step := 0;
  k := ctx[c].key;
  if height > 0 then
    x := ctx[c].leaf;
    leaf := node[x];
  endif;
  if height = 2 then
    p := ctx[c].parent;
    i := ctx[c].idx;
    par := node[p];
    s := par.child[1 - i];
    sib := node[s];
  endif;
  undefine nd;
  switch ctx[c].change

  case CEdit:
    AddStep(c, AWrite, x, Edited(c, leaf));
    if height = 2 & ctx[c].delta != 0 then
      par.count := par.count + ctx[c].delta;
      par.ccount[i] := par.ccount[i] + ctx[c].delta;
      AddStep(c, AWrite, p, par);
    endif;

  case CEmptyInsert:
    AddStep(c, AWrite, a, LeafPut(EmptyLeaf(0, KEYS + 1), k, 1));
    AddTable(c, a, 1);

  case CRootSplit:
    -- three keys: the old root keeps the lowest, the new right leaf the other two
    j := 0;
    for e: entry_t do
      if j = e & k < leaf.key[e] then
        big[j] := k;
        vals[j] := 1;
        j := j + 1;
      endif;
      big[j] := leaf.key[e];
      vals[j] := leaf.val[e];
      j := j + 1;
    endfor;
    if j = 2 then
      big[2] := k;
      vals[2] := 1;
    endif;
    nd := EmptyLeaf(big[1], KEYS + 1);
    nd.key[0] := big[1];
    nd.val[0] := vals[1];
    nd.key[1] := big[2];
    nd.val[1] := vals[2];
    nd.fill := 2;
    nd.count := 2;
    AddStep(c, AWrite, a, nd);
    undefine nd;
    nd.dead := false;
    nd.level := 1;
    nd.low := 0;
    nd.high := KEYS + 1;
    nd.fill := 2;
    nd.count := 3;
    nd.key[0] := 0;
    nd.child[0] := x;
    nd.ccount[0] := 1;
    nd.key[1] := big[1];
    nd.child[1] := a;
    nd.ccount[1] := 2;
    AddStep(c, AWrite, b, nd);
    AddTable(c, b, 2);
    nd := EmptyLeaf(0, big[1]);
    nd.key[0] := big[0];
    nd.val[0] := vals[0];
    nd.fill := 1;
    nd.count := 1;
    nd.right := a;
    AddStep(c, AWrite, x, nd);

  case CEmptyTree:
    AddTable(c, x, 0);
    AddStep(c, AFree, x, nd);

  case CBorrow:
    leaf := LeafDrop(leaf, k);
    if i = 0 then
      -- the right sibling gives its lowest key
      leaf.key[0] := sib.key[0];
      leaf.val[0] := sib.val[0];
      leaf.fill := 1;
      leaf.count := 1;
      leaf.high := sib.key[1];
      sib := LeafDrop(sib, sib.key[0]);
      sib.low := leaf.high;
      par.key[1] := leaf.high;
    else
      -- the left sibling gives its highest key
      leaf.key[0] := sib.key[1];
      leaf.val[0] := sib.val[1];
      leaf.fill := 1;
      leaf.count := 1;
      leaf.low := sib.key[1];
      sib := LeafDrop(sib, sib.key[1]);
      sib.high := leaf.low;
      par.key[1] := leaf.low;
    endif;
    par.ccount[0] := 1;
    par.ccount[1] := 1;
    par.count := 2;
    AddStep(c, AWrite, x, leaf);
    AddStep(c, AWrite, p, par);
    AddStep(c, AWrite, s, sib);

  case CMerge:
    -- the left node keeps every entry and becomes the root leaf
    if i = 0 then
      nd := sib;
      nd.low := 0;
      AddStep(c, AWrite, x, nd);
      undefine nd;
      par.fill := 1;
      par.count := 1;
      par.ccount[0] := 1;
      undefine par.key[1];
      undefine par.child[1];
      undefine par.ccount[1];
      AddStep(c, AWrite, p, par);
      AddStep(c, AFree, s, nd);
      AddTable(c, x, 1);
    else
      nd := sib;
      nd.high := KEYS + 1;
      undefine nd.right;
      AddStep(c, AWrite, s, nd);
      undefine nd;
      par.fill := 1;
      par.count := 1;
      undefine par.key[1];
      undefine par.child[1];
      undefine par.ccount[1];
      AddStep(c, AWrite, p, par);
      AddStep(c, AFree, x, nd);
      AddTable(c, s, 1);
    endif;
    AddStep(c, AFree, p, nd);
  endswitch;
end;


-- Start trees

procedure MakeLeaf(n: node_t; low: fence_t; high: fence_t; k0: key_t; k1: 0..KEYS);
begin
  alloc[n] := NUsed;
  node[n] := EmptyLeaf(low, high);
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

-- values at VALUES, so that an overwrite shows
procedure Init(shape: 0..SHAPES-1);
var n: array [0..NODES-1] of node_t;
    j: 0..NODES;
begin
  undefine node;
  j := 0;
  for i: node_t do
    alloc[i] := NFree;
    n[j] := i;
    j := j + 1;
  endfor;
  undefine lmask;
  undefine leaf_owner;
  undefine parked_on;
  undefine root;
  height := 0;
  in_progress := false;
  undefine ctx;
  for c: ctx_t do ctx[c].busy := false; endfor;
  undefine adds;
  for c: ctx_t do adds[c].valid := false; endfor;
  for k: key_t do amap[k] := 0; endfor;
  issued := 0;
  reads := 0;

  switch shape
  case 0:
    -- empty
  case 1:
    -- root leaf with one key
    MakeLeaf(n[0], 0, KEYS + 1, 2, 0);
    root := n[0];
    height := 1;
  case 2:
    -- full root leaf
    MakeLeaf(n[0], 0, KEYS + 1, 1, 2);
    root := n[0];
    height := 1;
  case 3:
    -- two leaves that borrow
    MakeLeaf(n[1], 0, 2, 1, 0);
    MakeLeaf(n[2], 2, KEYS + 1, 2, 3);
    MakeRoot(n[0], n[1], n[2], 2);
  case 4:
    -- two leaves that merge
    MakeLeaf(n[1], 0, 3, 1, 0);
    MakeLeaf(n[2], 3, KEYS + 1, 3, 0);
    MakeRoot(n[0], n[1], n[2], 3);
  case 5:
    -- full root leaf, one node free and one in limbo
    MakeLeaf(n[0], 0, KEYS + 1, 1, 2);
    root := n[0];
    height := 1;
    alloc[n[1]] := NLimbo;
    for c: ctx_t do lmask[n[1]][c] := false; endfor;
  case 6:
    -- full root leaf, one node free and one held by another tree
    MakeLeaf(n[0], 0, KEYS + 1, 1, 2);
    root := n[0];
    height := 1;
    alloc[n[1]] := NOther;
  endswitch;
end;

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

rule "every command retired, start again"
  issued = CTXS & BusyCount() = 0 & forall c: ctx_t do !adds[c].valid endforall
==>
begin
  Init(FIRST_SHAPE);
end;


-- Dispatch and hazards

ruleset o: op_t; k: key_t; c: ctx_t do
  rule "dispatch"
    !ctx[c].busy & issued < CTXS & (o != Count | k = 1)
    & (Writes(o) | reads < READS)
  ==>
  begin
    undefine ctx[c];
    ctx[c].busy := true;
    ctx[c].age := issued;
    issued := issued + 1;
    if !Writes(o) then reads := reads + 1; endif;
    ctx[c].op := o;
    if o != Count then ctx[c].key := k; endif;
    ctx[c].phase := Wait;
    ctx[c].inpass := false;
    ctx[c].slot := false;
    ctx[c].leaf_held := false;
    ctx[c].marked := false;
  end;
endruleset;

ruleset c: ctx_t do
  rule "hazards clear"
    ctx[c].busy & ctx[c].phase = Wait
    & !exists d: ctx_t do d != c & ctx[d].busy & Older(d, c) & Conflict(c, d) endexists
  ==>
  begin
    ctx[c].passone := Writes(ctx[c].op);
    ctx[c].phase := Look;
  end;
endruleset;


-- Latch-free lookups and pass one

ruleset c: ctx_t do
  rule "read tree table"
    ctx[c].busy & ctx[c].phase = Look
  ==>
  begin
    ctx[c].inpass := true;
    if ctx[c].passone then
      ctx[c].stale := in_progress;
      ctx[c].own := false;
      ctx[c].leaf_moved := false;
      undefine ctx[c].parent;
      undefine ctx[c].idx;
    endif;
    if height = 0 then
      EndPass(c);
      if ctx[c].op = Insert then
        ctx[c].delta := 1;
        undefine ctx[c].leaf;
        ctx[c].phase := SlotWait;
      else
        ctx[c].status := StNotFound;
        ctx[c].result := 0;
        Retire(c);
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
    if alloc[n] = NFree | alloc[n] = NOther then error "lookup reads a node that was freed under it"; endif;
    nd := node[n];
    if nd.dead | nd.level != ctx[c].level then
      cover "lookup restarts" true;
      undefine ctx[c].cur;
      undefine ctx[c].level;
      ctx[c].phase := Look;
    elsif ctx[c].op = Count then
      ctx[c].status := StOk;
      ctx[c].result := nd.count;
      Retire(c);
    else
      k := ctx[c].key;
      if k < nd.low then
        cover "lookup restarts below the low fence" true;
        undefine ctx[c].cur;
        undefine ctx[c].level;
        ctx[c].phase := Look;
      elsif k >= nd.high then
        Reached(RightLink);
        if isundefined(nd.right) then error "key above the high fence at the right edge"; endif;
        ctx[c].cur := nd.right;
      elsif nd.level = 1 then
        if ctx[c].passone then
          ctx[c].parent := n;
          ctx[c].idx := ChildIndex(nd, k);
        endif;
        ctx[c].cur := nd.child[ChildIndex(nd, k)];
        ctx[c].level := 0;
      else
        i := Find(nd, k);
        undefine ctx[c].cur;
        undefine ctx[c].level;
        EndPass(c);
        if !ctx[c].passone then
          if i < 0 then
            ctx[c].status := StNotFound;
            ctx[c].result := 0;
          else
            ctx[c].status := StOk;
            ctx[c].result := nd.val[i];
          endif;
          Retire(c);
        elsif ctx[c].op = Delete & i < 0 then
          ctx[c].status := StNotFound;
          Retire(c);
        else
          if ctx[c].op = Delete then
            ctx[c].delta := -1;
          elsif i < 0 then
            ctx[c].delta := 1;
          else
            ctx[c].delta := 0;
          endif;
          ctx[c].leaf := n;
          ctx[c].fill := nd.fill;
          ctx[c].phase := SlotWait;
        endif;
      endif;
    endif;
  end;
endruleset;


-- Update slot and tree latch

ruleset c: ctx_t do
  rule "take update slot"
    ctx[c].busy & ctx[c].phase = SlotWait & SlotsUsed() < SLOTS
  ==>
  begin
    ctx[c].slot := true;
    if isundefined(ctx[c].leaf) then
      RequestTree(c, Exclusive);
    elsif Safe(c, ctx[c].fill) then
      RequestTree(c, Shared);
    else
      RequestTree(c, Exclusive);
    endif;
  end;
endruleset;

-- one decision per cycle: every waiter that passes its rule is granted together
rule "tree latch grant"
  exists c: ctx_t do Grantable(c) endexists
==>
var granted: array [ctx_t] of boolean;
    together: 0..CTXS;
begin
  together := 0;
  for c: ctx_t do
    granted[c] := Grantable(c);
    if granted[c] then together := together + 1; endif;
  endfor;
  if together > 1 then cover "shared latch granted to two slots together" true; endif;
  for c: ctx_t do
    if granted[c] then GrantTree(c); endif;
  endfor;
end;

-- the path is pass one's when no change was marked since pass one read the
-- tree table, or the slot's own while no write has met its parent or moved
-- the root, otherwise a descent under the latch, where nothing moves
procedure TakePath(c: ctx_t);
var nd: node_r;
    k: key_t;
begin
  if !ctx[c].stale & !isundefined(ctx[c].leaf) then
    if alloc[ctx[c].leaf] != NUsed | node[ctx[c].leaf].dead then
      error "a reused path names a freed node";
    endif;
    return;
  endif;
  if ctx[c].hold = Shared then Reached(Redescent); endif;
  k := ctx[c].key;
  undefine ctx[c].parent;
  undefine ctx[c].idx;
  undefine ctx[c].leaf;
  if height = 2 then
    nd := node[root];
    ctx[c].parent := root;
    ctx[c].idx := ChildIndex(nd, k);
    ctx[c].leaf := nd.child[ctx[c].idx];
  elsif height = 1 then
    ctx[c].leaf := root;
  endif;
  ctx[c].stale := false;
  ctx[c].own := true;
  ctx[c].leaf_moved := false;
  undefine ctx[c].fill;
end;


-- Leaf edit under the shared latch

ruleset c: ctx_t do
  rule "shared latch granted"
    ctx[c].busy & ctx[c].phase = Granted & ctx[c].hold = Shared
  ==>
  begin
    TakePath(c);
    if isundefined(ctx[c].leaf) then
      -- another insert's tree was emptied since pass one
      Reached(SwitchPath);
      ReleaseTree(c, Shared);
      RequestTree(c, Exclusive);
    else
      RequestLeaf(c);
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "leaf read"
    ctx[c].busy & ctx[c].phase = LeafHeld
  ==>
  var n: node_t;
  begin
    n := ctx[c].leaf;
    if !LeafValid(c, n) then error "leaf check failed under the shared latch"; endif;
    if Safe(c, node[n].fill) then
      ctx[c].image := Edited(c, node[n]);
      ctx[c].phase := LeafEdited;
    else
      Reached(SwitchPath);
      ReleaseLeaf(c);
      ReleaseTree(c, Shared);
      ctx[c].fill := node[n].fill;
      ctx[c].leaf_moved := false;
      RequestTree(c, Exclusive);
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "leaf write"
    ctx[c].busy & ctx[c].phase = LeafEdited
  ==>
  begin
    WriteNode(ctx[c].leaf, ctx[c].image);
    undefine ctx[c].image;
    ReleaseLeaf(c);
    if !isundefined(ctx[c].parent) & ctx[c].delta != 0 then
      if adds[c].valid then error "second count-add of one slot"; endif;
      adds[c].valid := true;
      adds[c].node := ctx[c].parent;
      adds[c].idx := ctx[c].idx;
      adds[c].delta := ctx[c].delta;
    endif;
    DropPath(c);
    ctx[c].phase := CountWait;
  end;
endruleset;

-- a count-add from its issue to its line, through a miss slot if it misses
ruleset c: ctx_t do
  rule "count-add applied"
    adds[c].valid
  ==>
  var n: node_t;
      i: entry_t;
  begin
    n := adds[c].node;
    i := adds[c].idx;
    if alloc[n] != NUsed | node[n].dead then error "count-add to a freed node"; endif;
    if node[n].level != 1 | i >= node[n].fill then error "count-add to a missing entry"; endif;
    node[n].count := node[n].count + adds[c].delta;
    node[n].ccount[i] := node[n].ccount[i] + adds[c].delta;
    undefine adds[c];
    adds[c].valid := false;
  end;
endruleset;

ruleset c: ctx_t do
  rule "shared latch released"
    ctx[c].busy & ctx[c].phase = CountWait & !adds[c].valid
  ==>
  begin
    ReleaseTree(c, Shared);
    ctx[c].slot := false;
    ctx[c].status := StOk;
    Retire(c);
  end;
endruleset;


-- Structural change under the exclusive latch

ruleset c: ctx_t do
  rule "exclusive latch granted"
    ctx[c].busy & ctx[c].phase = Granted & ctx[c].hold = Exclusive
  ==>
  var a: node_t;
      b: node_t;
      need: 0..2;
  begin
    TakePath(c);
    if !isundefined(ctx[c].own) & !isundefined(ctx[c].fill) & height != 0 then
      if ctx[c].own & !ctx[c].leaf_moved then Reached(OwnPath); endif;
    endif;
    Classify(c);
    need := Need(c);
    undefine a;
    undefine b;

    -- reserve first, and mark nothing when the reservation fails
    if FreeNodes() < need then
      ReleaseTree(c, Exclusive);
      undefine ctx[c].change;
      if LimboCount() > 0 then
        Reached(SpaceWaitPoint);
        ctx[c].phase := SpaceWait;
      else
        Reached(NoSpace);
        if FreeNodes() + LimboCount() >= need then error "NO_SPACE while the pool could hold the insert"; endif;
        if !TreeMatchesMap() then error "NO_SPACE left the tree changed"; endif;
        ctx[c].slot := false;
        ctx[c].status := StNoSpace;
        Retire(c);
      endif;
    else
      if need > 0 then
        a := FreeNode(b);
        Allocate(c, a);
      endif;
      if need > 1 then
        b := FreeNode(a);
        Allocate(c, b);
      endif;
      Plan(c, a, b);
      DropPath(c);
      ctx[c].phase := Modify;
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "wait for a quiet pool"
    ctx[c].busy & ctx[c].phase = SpaceWait & LimboCount() = 0
  ==>
  begin
    RequestTree(c, Exclusive);
  end;
endruleset;

ruleset c: ctx_t do
  rule "structural step"
    ctx[c].busy & ctx[c].phase = Modify & ctx[c].step < ctx[c].steps
  ==>
  var s: step_t;
  begin
    s := ctx[c].step;
    if s = 0 & ctx[c].change != CEdit then Mark(c); endif;
    switch ctx[c].plan[s].action
    case AWrite:
      WriteNode(ctx[c].plan[s].node, ctx[c].plan[s].image);
    case AFree:
      ToLimbo(ctx[c].plan[s].node);
    case ATable:
      if ctx[c].new_height = 0 then undefine root; else root := ctx[c].new_root; endif;
      height := ctx[c].new_height;
    endswitch;
    undefine ctx[c].plan[s];
    ctx[c].step := s + 1;
  end;
endruleset;

ruleset c: ctx_t do
  rule "structural change done"
    ctx[c].busy & ctx[c].phase = Modify & ctx[c].step = ctx[c].steps
  ==>
  begin
    switch ctx[c].change
    case CRootSplit: Reached(RootSplit);
    case CBorrow: Reached(Borrow);
    case CMerge: Reached(Merge);
    case CEmptyTree: Reached(EmptyTree);
    case CEmptyInsert: Reached(EmptyInsert);
    else
    endswitch;
    if ctx[c].marked then Unmark(c); endif;
    ReleaseTree(c, Exclusive);
    ctx[c].slot := false;
    ctx[c].status := StOk;
    Retire(c);
  end;
endruleset;


-- Reclaim

ruleset n: node_t do
  rule "node leaves limbo"
    alloc[n] = NLimbo & forall d: ctx_t do !lmask[n][d] endforall
  ==>
  begin
    alloc[n] := NFree;
    undefine node[n];
    undefine lmask[n];
  end;
endruleset;


-- Invariants

invariant "tree latch exclusive per mode"
  forall c: ctx_t do
    Holds(c, Exclusive) -> forall d: ctx_t do d = c | !Holds(d, Shared) & !Holds(d, Exclusive) endforall
  endforall;

invariant "leaf latch exclusive"
  forall n: node_t do
    isundefined(leaf_owner[n])
    | ctx[leaf_owner[n]].busy & ctx[leaf_owner[n]].leaf_held & ctx[leaf_owner[n]].leaf = n
  endforall
  & forall c: ctx_t do
    ctx[c].busy & ctx[c].leaf_held
    -> !isundefined(leaf_owner[ctx[c].leaf]) & leaf_owner[ctx[c].leaf] = c & Holds(c, Shared)
  endforall;

invariant "tree latch holders have slots"
  forall c: ctx_t do
    ctx[c].busy & !isundefined(ctx[c].hold) -> ctx[c].slot
  endforall
  & SlotsUsed() <= SLOTS;

invariant "tree equals the serial map once every update has retired"
  UpdatesInFlight() | TreeMatchesMap();
