-- Local mode of the tree latch on a tree of three levels, message level

const
  CMDS: 3;
  KEYS: 9;
  NODES: 8;
  PARENT_MAX: 4;
  LEAF_MAX: 2;

type
  ctx_t: 0..CMDS-1;
  node_t: 0..NODES-1;
  key_t: 1..KEYS;
  fence_t: 0..KEYS+1;
  entry_t: 0..PARENT_MAX-1;
  fill_t: 0..PARENT_MAX;
  count_t: 0..KEYS;
  level_t: 0..2;
  add_t: 0..1;

  cmd_t: enum { Insert2, Insert6, Insert9, Rebalance, Lookup };
  mode_t: enum { Shared, Exclusive, Local };
  phase_t: enum { LatchWait, Granted, LeafWait, LeafHeld, LeafEdited, AddWait,
                  LocalPlan, LocalWrite, ExclusiveWrite, Look, Done };
  step_t: 0..3;

  node_r: record
    used: boolean;
    level: level_t;
    low: fence_t;
    high: fence_t;
    right: node_t;
    fill: fill_t;
    count: count_t;
    has: array [key_t] of boolean;
    sep: array [entry_t] of fence_t;
    child: array [entry_t] of node_t;
    ccount: array [entry_t] of count_t;
  end;

  add_r: record
    valid: boolean;
    node: node_t;
    idx: entry_t;
  end;

  ctx_r: record
    busy: boolean;
    age: 0..CMDS-1;
    cmd: cmd_t;
    key: key_t;
    phase: phase_t;

    -- the tree latch
    want: mode_t;
    want_parent: node_t;
    hold: mode_t;
    hold_parent: node_t;

    -- the path of the slot's own shared descent, and whether a write has
    -- met its parent or its leaf since
    parent: node_t;
    pidx: entry_t;
    idx: entry_t;
    leaf: node_t;
    pfill: fill_t;
    parent_written: boolean;
    leaf_written: boolean;

    leaf_held: boolean;
    image: node_r;
    adds: array [add_t] of add_r;

    -- planned node writes of a change, in order
    steps: step_t;
    step: step_t;
    target: array [0..2] of node_t;
    plan: array [0..2] of node_r;
    marked: boolean;

    -- lookups
    cur: node_t;
    level: level_t;
  end;

var
  node: array [node_t] of node_r;
  root: node_t;
  claim: array [node_t] of ctx_t;
  leaf_owner: array [node_t] of ctx_t;
  changes: 0..CMDS;
  ctx: array [ctx_t] of ctx_r;
  issued: array [cmd_t] of boolean;
  count: 0..CMDS;
  serial: array [key_t] of boolean;


-- Start tree: the root has parents P0 and P1, P0 has leaves A [1] and
-- C [4 5], P1 has leaf B [7 8]. Node ids: 0 root, 1 P0, 2 P1, 3 A, 4 C,
-- 5 B, 6 and 7 free.

procedure Leaf(n: node_t; low: fence_t; high: fence_t; k0: key_t; k1: 0..KEYS);
begin
  undefine node[n];
  node[n].used := true;
  node[n].level := 0;
  node[n].low := low;
  node[n].high := high;
  node[n].fill := 0;
  for k: key_t do node[n].has[k] := false; endfor;
  node[n].has[k0] := true;
  serial[k0] := true;
  node[n].fill := 1;
  if k1 != 0 then
    node[n].has[k1] := true;
    serial[k1] := true;
    node[n].fill := 2;
  endif;
  node[n].count := node[n].fill;
end;

procedure Inner(n: node_t; level: level_t; low: fence_t; high: fence_t);
begin
  undefine node[n];
  node[n].used := true;
  node[n].level := level;
  node[n].low := low;
  node[n].high := high;
  node[n].fill := 0;
  node[n].count := 0;
end;

procedure AddEntry(n: node_t; sep: fence_t; c: node_t);
var i: entry_t;
begin
  i := node[n].fill;
  node[n].sep[i] := sep;
  node[n].child[i] := c;
  node[n].ccount[i] := node[c].count;
  node[n].count := node[n].count + node[c].count;
  node[n].fill := i + 1;
end;

procedure Init();
begin
  undefine node;
  for n: node_t do node[n].used := false; endfor;
  for k: key_t do serial[k] := false; endfor;
  Leaf(3, 0, 4, 1, 0);
  Leaf(4, 4, 7, 4, 5);
  Leaf(5, 7, KEYS + 1, 7, 8);
  node[3].right := 4;
  node[4].right := 5;
  Inner(1, 1, 0, 7);
  AddEntry(1, 0, 3);
  AddEntry(1, 4, 4);
  node[1].right := 2;
  Inner(2, 1, 7, KEYS + 1);
  AddEntry(2, 7, 5);
  Inner(0, 2, 0, KEYS + 1);
  AddEntry(0, 0, 1);
  AddEntry(0, 7, 2);
  root := 0;
  undefine claim;
  undefine leaf_owner;
  changes := 0;
  undefine ctx;
  for c: ctx_t do ctx[c].busy := false; endfor;
  for m: cmd_t do issued[m] := false; endfor;
  count := 0;
end;


-- Node images

function ChildIndex(nd: node_r; k: key_t): entry_t;
var pick: entry_t;
begin
  pick := 0;
  for i: entry_t do
    if i < nd.fill then
      if nd.sep[i] <= k then pick := i; endif;
    endif;
  endfor;
  return pick;
end;

function Full(nd: node_r): boolean;
begin
  return nd.fill >= LEAF_MAX;
end;

-- a write claims its node for the slot until the slot releases its latch
procedure Claim(c: ctx_t; n: node_t);
begin
  if !isundefined(claim[n]) then
    if claim[n] != c then error "two changes write one node at once"; endif;
  endif;
  claim[n] := c;
end;

procedure WriteNode(c: ctx_t; n: node_t; nd: node_r);
begin
  Claim(c, n);
  node[n] := nd;
  for d: ctx_t do
    if ctx[d].busy & d != c & !isundefined(ctx[d].parent) then
      if n = root | ctx[d].parent = n then ctx[d].parent_written := true; endif;
      if ctx[d].leaf = n then ctx[d].leaf_written := true; endif;
    endif;
  endfor;
end;

procedure Unclaim(c: ctx_t);
begin
  for n: node_t do
    if !isundefined(claim[n]) then
      if claim[n] = c then undefine claim[n]; endif;
    endif;
  endfor;
end;


-- Tree latch

function Holds(c: ctx_t): boolean;
begin
  return ctx[c].busy & !isundefined(ctx[c].hold);
end;

function Waits(c: ctx_t): boolean;
begin
  return ctx[c].busy & ctx[c].phase = LatchWait;
end;

function Older(a: ctx_t; b: ctx_t): boolean;
begin
  return ctx[a].age < ctx[b].age;
end;

-- requests that cannot be held together
function Clash(m: mode_t; p: node_t; n: mode_t; q: node_t): boolean;
begin
  if m = Exclusive | n = Exclusive then return true; endif;
  if m = Shared & n = Shared then return false; endif;
  if m = Local & n = Local then return p = q; endif;
  return true;
end;

function Grantable(c: ctx_t): boolean;
var m: mode_t;
    p: node_t;
begin
  if !Waits(c) then return false; endif;
  m := ctx[c].want;
  p := ctx[c].want_parent;
  switch m
  case Shared:
    return !exists d: ctx_t do d != c &
      ((Holds(d) & (ctx[d].hold = Exclusive | ctx[d].hold = Local))
       | (Waits(d) & Older(d, c) & (ctx[d].want = Exclusive | ctx[d].want = Local)))
    endexists;
  case Exclusive:
    return !exists d: ctx_t do d != c & (Holds(d) | (Waits(d) & Older(d, c))) endexists;
  case Local:
    return !exists d: ctx_t do d != c &
      ((Holds(d) & (ctx[d].hold = Shared | ctx[d].hold = Exclusive
         | (ctx[d].hold = Local & ctx[d].hold_parent = p)))
       | (Waits(d) & Older(d, c) & (ctx[d].want = Shared | ctx[d].want = Exclusive
         | (ctx[d].want = Local & ctx[d].want_parent = p))))
    endexists;
  endswitch;
end;

procedure Request(c: ctx_t; m: mode_t; p: node_t);
begin
  -- the parent is named only in local mode, and is the root otherwise
  ctx[c].want := m;
  ctx[c].want_parent := p;
  ctx[c].phase := LatchWait;
end;

procedure Release(c: ctx_t);
begin
  if isundefined(ctx[c].hold) then error "release of a tree latch that is not held"; endif;
  for i: add_t do
    if ctx[c].adds[i].valid then error "latch released with a count-add on its way"; endif;
  endfor;
  undefine ctx[c].hold;
  undefine ctx[c].hold_parent;
  Unclaim(c);
end;


-- Dispatch. Every command of the run is taken once, in age order, and a
-- lookup reads a key of the start tree.

ruleset m: cmd_t; k: key_t; c: ctx_t do
  rule "dispatch"
    !ctx[c].busy & count < CMDS & !issued[m]
    & (m = Lookup -> serial[k] & (k = 1 | k = 4 | k = 5 | k = 7 | k = 8))
    & (m = Insert2 -> k = 2) & (m = Insert6 -> k = 6) & (m = Insert9 -> k = 9)
    & (m = Rebalance -> k = 1)
  ==>
  begin
    undefine ctx[c];
    ctx[c].busy := true;
    ctx[c].age := count;
    count := count + 1;
    issued[m] := true;
    ctx[c].cmd := m;
    ctx[c].key := k;
    ctx[c].leaf_held := false;
    ctx[c].marked := false;
    for i: add_t do ctx[c].adds[i].valid := false; endfor;
    if m = Lookup then
      ctx[c].phase := Look;
      ctx[c].cur := root;
      ctx[c].level := 2;
    else
      Request(c, Shared, 0);
    endif;
  end;
endruleset;


-- One grant decision grants every waiter that passes its rule

rule "tree latch grant"
  exists c: ctx_t do Grantable(c) endexists
==>
var granted: array [ctx_t] of boolean;
begin
  for c: ctx_t do granted[c] := Grantable(c); endfor;
  for c: ctx_t do
    if granted[c] then
      for d: ctx_t do
        if d != c & Waits(d) & !granted[d] & Older(d, c) then
          if Clash(ctx[c].want, ctx[c].want_parent, ctx[d].want, ctx[d].want_parent) then
            error "latch granted past an older waiter";
          endif;
        endif;
      endfor;
      ctx[c].hold := ctx[c].want;
      ctx[c].hold_parent := ctx[c].want_parent;
      if ctx[c].want = Local then
        cover "local latch granted" true;
      endif;
      undefine ctx[c].want;
      undefine ctx[c].want_parent;
      ctx[c].phase := Granted;
    endif;
  endfor;
  if exists c: ctx_t do exists d: ctx_t do c != d & granted[c] & granted[d]
     & ctx[c].hold = Local & ctx[d].hold = Local endexists endexists then
    cover "two local latches granted together" true;
  endif;
end;


-- Shared descent, leaf latch and leaf edit

-- The change that moves a leaf stands for a DELETE whose leaf edit turned
-- structural, so it asks for the exclusive latch after a shared attempt
ruleset c: ctx_t do
  rule "shared attempt turns structural"
    ctx[c].busy & ctx[c].phase = Granted & ctx[c].hold = Shared & ctx[c].cmd = Rebalance
  ==>
  begin
    Release(c);
    Request(c, Exclusive, 0);
  end;
endruleset;

ruleset c: ctx_t do
  rule "shared descent"
    ctx[c].busy & ctx[c].phase = Granted & ctx[c].hold = Shared & ctx[c].cmd != Rebalance
  ==>
  var k: key_t;
      p: node_t;
  begin
    k := ctx[c].key;
    ctx[c].pidx := ChildIndex(node[root], k);
    p := node[root].child[ctx[c].pidx];
    ctx[c].parent := p;
    ctx[c].idx := ChildIndex(node[p], k);
    ctx[c].leaf := node[p].child[ctx[c].idx];
    ctx[c].pfill := node[p].fill;
    ctx[c].parent_written := false;
    ctx[c].leaf_written := false;
    if isundefined(leaf_owner[ctx[c].leaf]) then
      leaf_owner[ctx[c].leaf] := c;
      ctx[c].leaf_held := true;
      ctx[c].phase := LeafHeld;
    else
      ctx[c].phase := LeafWait;
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "leaf latch handed over"
    ctx[c].busy & ctx[c].phase = LeafWait & isundefined(leaf_owner[ctx[c].leaf])
  ==>
  begin
    leaf_owner[ctx[c].leaf] := c;
    ctx[c].leaf_held := true;
    ctx[c].phase := LeafHeld;
  end;
endruleset;

procedure ReleaseLeaf(c: ctx_t);
begin
  undefine leaf_owner[ctx[c].leaf];
  ctx[c].leaf_held := false;
end;

ruleset c: ctx_t do
  rule "leaf read"
    ctx[c].busy & ctx[c].phase = LeafHeld
  ==>
  var n: node_t;
  begin
    n := ctx[c].leaf;
    if node[n].level != 0 | ctx[c].key < node[n].low | ctx[c].key >= node[n].high then
      error "leaf check failed under the shared latch";
    endif;
    if !Full(node[n]) then
      ctx[c].image := node[n];
      ctx[c].image.has[ctx[c].key] := true;
      ctx[c].image.fill := node[n].fill + 1;
      ctx[c].image.count := node[n].count + 1;
      ctx[c].phase := LeafEdited;
    else
      -- a split: local when the parent has room and is not the root
      ReleaseLeaf(c);
      Release(c);
      if ctx[c].pfill < PARENT_MAX & ctx[c].parent != root then
        Request(c, Local, ctx[c].parent);
      else
        error "split of a full parent, which the model leaves out";
      endif;
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "leaf write"
    ctx[c].busy & ctx[c].phase = LeafEdited
  ==>
  begin
    cover "leaf edit under the shared latch" true;
    WriteNode(c, ctx[c].leaf, ctx[c].image);
    undefine ctx[c].image;
    ReleaseLeaf(c);
    ctx[c].adds[0].valid := true;
    ctx[c].adds[0].node := ctx[c].parent;
    ctx[c].adds[0].idx := ctx[c].idx;
    ctx[c].adds[1].valid := true;
    ctx[c].adds[1].node := root;
    ctx[c].adds[1].idx := ctx[c].pidx;
    ctx[c].phase := AddWait;
  end;
endruleset;

-- a count-add from its issue to its line
ruleset c: ctx_t; i: add_t do
  rule "count-add applied"
    ctx[c].busy & ctx[c].adds[i].valid
  ==>
  var n: node_t;
      e: entry_t;
  begin
    n := ctx[c].adds[i].node;
    e := ctx[c].adds[i].idx;
    if !node[n].used | node[n].level = 0 | e >= node[n].fill then error "count-add to a missing entry"; endif;
    node[n].count := node[n].count + 1;
    node[n].ccount[e] := node[n].ccount[e] + 1;
    undefine ctx[c].adds[i];
    ctx[c].adds[i].valid := false;
  end;
endruleset;

procedure Retire(c: ctx_t);
begin
  if ctx[c].cmd != Lookup & ctx[c].cmd != Rebalance then serial[ctx[c].key] := true; endif;
  undefine ctx[c];
  ctx[c].busy := false;
  ctx[c].phase := Done;
end;

ruleset c: ctx_t do
  rule "latch released after the count-adds"
    ctx[c].busy & ctx[c].phase = AddWait
    & forall i: add_t do !ctx[c].adds[i].valid endforall
  ==>
  begin
    if ctx[c].marked then
      changes := changes - 1;
      ctx[c].marked := false;
    endif;
    Release(c);
    Retire(c);
  end;
endruleset;


-- Local split. The slot checks its path: with no write on its parent or
-- leaf it keeps what its shared descent read, otherwise it reads the parent
-- and the leaf again. A path that no longer holds sends it back to a shared
-- descent.

ruleset c: ctx_t do
  rule "local latch granted"
    ctx[c].busy & ctx[c].phase = Granted & ctx[c].hold = Local
  ==>
  var p: node_t;
      n: node_t;
      good: boolean;
  begin
    p := ctx[c].parent;
    if ctx[c].hold_parent != p then error "local latch of another parent"; endif;
    if ctx[c].parent_written | ctx[c].leaf_written then
      cover "local attempt reads its path again" true;
      good := node[root].child[ctx[c].pidx] = p
        & node[p].used & node[p].level = 1
        & ctx[c].key >= node[p].low & ctx[c].key < node[p].high
        & node[p].fill < PARENT_MAX;
      if good then
        ctx[c].idx := ChildIndex(node[p], ctx[c].key);
        good := node[p].child[ctx[c].idx] = ctx[c].leaf & Full(node[ctx[c].leaf]);
      endif;
    else
      cover "local attempt reads no node of its path" true;
      good := true;
    endif;
    if !good then
      cover "local attempt finds its path changed" true;
      Release(c);
      undefine ctx[c].parent;
      undefine ctx[c].leaf;
      Request(c, Shared, 0);
    else
      -- reserve one node
      undefine n;
      for m: node_t do
        if !node[m].used & isundefined(n) then n := m; endif;
      endfor;
      if isundefined(n) then error "no free node"; endif;
      node[n].used := true;
      ctx[c].target[0] := n;
      ctx[c].phase := LocalPlan;
    endif;
  end;
endruleset;

-- the three keys of the full leaf and the new one: the leaf keeps the
-- lowest, the new right node takes the upper two
ruleset c: ctx_t do
  rule "local split planned"
    ctx[c].busy & ctx[c].phase = LocalPlan
  ==>
  var l: node_r;
      r: node_r;
      pn: node_r;
      x: node_t;
      p: node_t;
      n: node_t;
      lowest: key_t;
      found: boolean;
      i: entry_t;
  begin
    x := ctx[c].leaf;
    p := ctx[c].parent;
    n := ctx[c].target[0];
    l := node[x];
    l.has[ctx[c].key] := true;
    found := false;
    for k: key_t do
      if l.has[k] & !found then lowest := k; found := true; endif;
    endfor;
    r := l;
    r.has[lowest] := false;
    r.fill := 2;
    r.count := 2;
    found := false;
    for k: key_t do
      if r.has[k] & !found then r.low := k; found := true; endif;
    endfor;
    for k: key_t do
      if k != lowest then l.has[k] := false; endif;
    endfor;
    l.fill := 1;
    l.count := 1;
    l.high := r.low;
    l.right := n;

    -- parent with the new entry after the leaf's
    pn := node[p];
    i := ctx[c].idx;
    for j: entry_t do
      if j > i + 1 & j <= pn.fill then
        pn.sep[j] := node[p].sep[j - 1];
        pn.child[j] := node[p].child[j - 1];
        pn.ccount[j] := node[p].ccount[j - 1];
      endif;
    endfor;
    pn.sep[i + 1] := r.low;
    pn.child[i + 1] := n;
    pn.ccount[i + 1] := 2;
    pn.ccount[i] := 1;
    pn.fill := pn.fill + 1;
    pn.count := pn.count + 1;

    changes := changes + 1;
    ctx[c].marked := true;
    ctx[c].steps := 3;
    ctx[c].step := 0;
    ctx[c].target[0] := n;
    ctx[c].plan[0] := r;
    ctx[c].target[1] := p;
    ctx[c].plan[1] := pn;
    ctx[c].target[2] := x;
    ctx[c].plan[2] := l;
    ctx[c].phase := LocalWrite;
  end;
endruleset;

ruleset c: ctx_t do
  rule "change writes a node"
    ctx[c].busy & (ctx[c].phase = LocalWrite | ctx[c].phase = ExclusiveWrite)
    & ctx[c].step < ctx[c].steps
  ==>
  var s: step_t;
  begin
    s := ctx[c].step;
    WriteNode(c, ctx[c].target[s], ctx[c].plan[s]);
    undefine ctx[c].plan[s];
    ctx[c].step := s + 1;
  end;
endruleset;

ruleset c: ctx_t do
  rule "local split written"
    ctx[c].busy & ctx[c].phase = LocalWrite & ctx[c].step = ctx[c].steps
  ==>
  begin
    cover "local split" true;
    -- the count-add to the parent's entry in the root
    ctx[c].adds[0].valid := true;
    ctx[c].adds[0].node := root;
    ctx[c].adds[0].idx := ctx[c].pidx;
    ctx[c].phase := AddWait;
  end;
endruleset;


-- Exclusive change: the last leaf of P0 moves to the front of P1, which
-- rewrites both parents and the root's separator

ruleset c: ctx_t do
  rule "exclusive latch granted"
    ctx[c].busy & ctx[c].phase = Granted & ctx[c].hold = Exclusive
  ==>
  var a: node_r;
      b: node_r;
      r: node_r;
      last: entry_t;
      moved: node_t;
  begin
    if node[1].fill < 2 then
      Release(c);
      Retire(c);
    else
      a := node[1];
      b := node[2];
      r := node[root];
      last := a.fill - 1;
      moved := a.child[last];
      for j: entry_t do
        if j >= 1 & j <= b.fill then
          b.sep[j] := node[2].sep[j - 1];
          b.child[j] := node[2].child[j - 1];
          b.ccount[j] := node[2].ccount[j - 1];
        endif;
      endfor;
      b.sep[0] := a.sep[last];
      b.child[0] := moved;
      b.ccount[0] := a.ccount[last];
      b.fill := b.fill + 1;
      b.count := b.count + a.ccount[last];
      b.low := a.sep[last];
      b.sep[1] := node[2].sep[0];
      a.count := a.count - a.ccount[last];
      a.high := a.sep[last];
      undefine a.sep[last];
      undefine a.child[last];
      undefine a.ccount[last];
      a.fill := last;
      r.sep[1] := b.low;
      r.ccount[0] := a.count;
      r.ccount[1] := b.count;
      changes := changes + 1;
      ctx[c].marked := true;
      ctx[c].steps := 3;
      ctx[c].step := 0;
      ctx[c].target[0] := 2;
      ctx[c].plan[0] := b;
      ctx[c].target[1] := 1;
      ctx[c].plan[1] := a;
      ctx[c].target[2] := root;
      ctx[c].plan[2] := r;
      ctx[c].phase := ExclusiveWrite;
    endif;
  end;
endruleset;

ruleset c: ctx_t do
  rule "exclusive change written"
    ctx[c].busy & ctx[c].phase = ExclusiveWrite & ctx[c].step = ctx[c].steps
  ==>
  begin
    cover "leaf moved to the other parent" true;
    ctx[c].phase := AddWait;
  end;
endruleset;


-- Latch-free lookups

ruleset c: ctx_t do
  rule "lookup reads a node"
    ctx[c].busy & ctx[c].phase = Look
  ==>
  var nd: node_r;
      k: key_t;
  begin
    nd := node[ctx[c].cur];
    k := ctx[c].key;
    if !nd.used then error "lookup reads a free node"; endif;
    if nd.level != ctx[c].level | k < nd.low then
      ctx[c].cur := root;
      ctx[c].level := 2;
    elsif k >= nd.high then
      cover "lookup follows a right link" true;
      ctx[c].cur := nd.right;
    elsif nd.level > 0 then
      ctx[c].cur := nd.child[ChildIndex(nd, k)];
      ctx[c].level := nd.level - 1;
    else
      if !nd.has[k] then error "lookup misses a committed key"; endif;
      Retire(c);
    endif;
  end;
endruleset;


-- Start again once every command has retired

rule "every command retired, start again"
  count = CMDS & forall c: ctx_t do !ctx[c].busy endforall
==>
begin
  Init();
end;

startstate "start tree"
begin
  Init();
end;


-- Invariants

function Compatible(): boolean;
begin
  return forall c: ctx_t do forall d: ctx_t do
    (c = d | !Holds(c) | !Holds(d)) | !Clash(ctx[c].hold, ctx[c].hold_parent, ctx[d].hold, ctx[d].hold_parent)
  endforall endforall;
end;

invariant "tree latch holders compatible"
  Compatible();

function LeafCount(n: node_t): count_t;
var total: count_t;
begin
  total := 0;
  for k: key_t do
    if node[n].has[k] then total := total + 1; endif;
  endfor;
  return total;
end;

-- keys, fences, right links and counts of the whole tree against the
-- serial map, with no change in flight
function TreeExact(): boolean;
var keys: count_t;
    prev: node_t;
    high: fence_t;
    p: node_t;
    l: node_t;
    phigh: fence_t;
    total: count_t;
begin
  if changes != 0 then return false; endif;
  keys := 0;
  undefine prev;
  for i: 0..1 do
    p := node[root].child[i];
    if i = 0 then phigh := node[root].sep[1]; else phigh := KEYS + 1; endif;
    if node[p].low != node[root].sep[i] | node[p].high != phigh then return false; endif;
    if node[p].level != 1 then return false; endif;
    total := 0;
    for e: entry_t do
      if e < node[p].fill then
        l := node[p].child[e];
        if e + 1 < node[p].fill then high := node[p].sep[e + 1]; else high := node[p].high; endif;
        if node[l].level != 0 | node[l].low != node[p].sep[e] | node[l].high != high then return false; endif;
        if node[l].fill != LeafCount(l) | node[l].count != node[l].fill then return false; endif;
        if node[p].ccount[e] != node[l].count then return false; endif;
        for k: key_t do
          if node[l].has[k] != (serial[k] & k >= node[l].low & k < node[l].high) then return false; endif;
        endfor;
        if !isundefined(prev) then
          if node[prev].right != l then return false; endif;
        endif;
        prev := l;
        total := total + node[l].count;
        keys := keys + node[l].count;
      endif;
    endfor;
    if node[p].count != total | node[root].ccount[i] != total then return false; endif;
  endfor;
  return node[root].count = keys;
end;

invariant "tree exact once every command has retired"
  exists c: ctx_t do ctx[c].busy endexists | TreeExact();
