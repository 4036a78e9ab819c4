-- Cycle-level model of the dispatcher pipeline: hazard compare, matrix row write, release and replay

-- Sizes of the run. make model runs this file as it stands, with three
-- contexts and two keys, with two keys and no tree ops, and with the pool
-- order.
const
  NumContexts: 4;
  NumRings: 2;
  NumKeys: 1;
  -- Tree ops taken from the front end, 1 or 0
  TreeOps: 1;
  -- INSERT, DELETE and set operations with the pool order in place of the
  -- other ops, 1 or 0
  PoolOrder: 0;
  -- Nodes of the pool, the earmark of an INSERT (its worst need) and the
  -- saturation of the free count that the dispatcher sees
  PoolNodes: 2;
  EarmarkNodes: 1;
  PoolFreeMax: 3;
  -- Nodes that one DELETE can free
  DeleteNodes: 1;

type
  ctx_t: scalarset(NumContexts);
  ring_t: scalarset(NumRings);
  key_t: scalarset(NumKeys);
  slot_t: 0..NumContexts-1;
  count_t: 0..NumContexts;
  rank_t: 0..NumRings-1;
  ring_count_t: 0..NumRings;
  class_t: enum { PointRead, PointWrite, TreeRead, TreeWrite, PoolOnly };
  pool_t: enum { NoPool, Insert, Delete, SetPool };
  outcome_t: enum { Ok, NoSpace };
  need_t: 0..1;
  nodes_t: 0..PoolNodes;
  pool_free_t: 0..PoolFreeMax;
  serial_t: 0..PoolNodes+NumContexts;
  ctx_set_t: array [ctx_t] of boolean;

  stage_t: record
    valid: boolean;
    ctx: ctx_t;
  end;

  compare_stage_t: record
    valid: boolean;
    ctx: ctx_t;
    conflict: ctx_set_t;
  end;

  ring_queue_t: record
    count: count_t;
    entries: array [slot_t] of ctx_t;
  end;

var
  -- Context table
  ctx_valid: ctx_set_t;
  ctx_class: array [ctx_t] of class_t;
  ctx_key: array [ctx_t] of key_t;
  ctx_ring: array [ctx_t] of ring_t;
  ctx_hold: ctx_set_t;
  ctx_started: ctx_set_t;
  ctx_done: ctx_set_t;

  -- Pool order: the op, its need, and the flags of the dispatcher's rule.
  -- Matrix-scarce ops conflict with every other pool user in the matrix,
  -- the others wait in the gate until they are let go.
  ctx_pool: array [ctx_t] of pool_t;
  ctx_need: array [ctx_t] of need_t;
  ctx_scarce: ctx_set_t;
  ctx_gate: ctx_set_t;
  ctx_mark: ctx_set_t;
  ctx_alone: ctx_set_t;
  -- Second pass: the reservation or free has been made, and its outcome
  ctx_stepped: ctx_set_t;
  ctx_outcome: array [ctx_t] of outcome_t;
  ctx_freed: array [ctx_t] of need_t;

  -- Allocator: free nodes and freed nodes in limbo, with the registered
  -- free count and pool-quiet bit of the previous cycle
  pool_avail: nodes_t;
  pool_limbo: nodes_t;
  pool_free_q: pool_free_t;
  pool_quiet_q: boolean;

  -- Free nodes of a serial execution in retirement order
  serial_free: serial_t;

  -- older[i][j]: context j was taken before context i
  older: array [ctx_t] of ctx_set_t;

  -- Dependency matrix, row i holds the contexts that i waits for
  row: array [ctx_t] of ctx_set_t;

  -- Dispatch pipeline
  compare_stage: stage_t;
  write_stage: compare_stage_t;

  -- Registered start offer, held until the engine takes it
  offer: stage_t;

  -- Ring order and retirement pipeline
  ring_queue: array [ring_t] of ring_queue_t;
  select_stage: stage_t;
  output_stage: stage_t;

  -- Inputs of the current cycle, undefined between cycles
  in_op_valid: boolean;
  in_op_class: class_t;
  in_op_key: key_t;
  in_op_ring: ring_t;
  in_result_valid: boolean;
  in_result_ctx: ctx_t;
  in_select_rank: rank_t;
  in_retire_ready: boolean;
  in_start_ready: boolean;
  in_op_pool: pool_t;
  in_op_need: need_t;

function is_key_class(c: class_t): boolean;
begin
  return c = PointRead | c = PointWrite;
end;

-- Pool users conflict when either is matrix-scarce
function pool_conflicts(a: ctx_t; a_scarce: boolean; b: ctx_t): boolean;
begin
  return ctx_pool[a] != NoPool & ctx_pool[b] != NoPool & (a_scarce | ctx_scarce[b]);
end;

function key_conflicts(a: ctx_t; b: ctx_t): boolean;
begin
  if ctx_class[a] = PoolOnly | ctx_class[b] = PoolOnly then
    return false;
  endif;
  if ctx_class[a] = TreeWrite | ctx_class[b] = TreeWrite then
    return true;
  endif;
  if ctx_class[a] = TreeRead then
    return ctx_class[b] = PointWrite;
  endif;
  if ctx_class[b] = TreeRead then
    return ctx_class[a] = PointWrite;
  endif;
  return ctx_key[a] = ctx_key[b] & (ctx_class[a] = PointWrite | ctx_class[b] = PointWrite);
end;

function ctx_conflicts(a: ctx_t; b: ctx_t): boolean;
begin
  return key_conflicts(a, b) | pool_conflicts(a, ctx_scarce[a], b);
end;

function free_context(): boolean;
begin
  return exists c: ctx_t do !ctx_valid[c] endexists;
end;

function row_empty(c: ctx_t): boolean;
begin
  return forall d: ctx_t do !row[c][d] endforall;
end;

function running(c: ctx_t): boolean;
begin
  return ctx_valid[c] & ctx_started[c] & !ctx_done[c];
end;

function pool_user(c: ctx_t): boolean;
begin
  return ctx_valid[c] & ctx_pool[c] != NoPool;
end;

function marks(): count_t;
var
  count: count_t;
begin
  count := 0;
  for c: ctx_t do
    if ctx_mark[c] then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function used_nodes(): nodes_t;
begin
  return PoolNodes - pool_avail - pool_limbo;
end;

-- DELETEs let go and not retired, whose freed nodes can be in the free
-- count although a serial execution does not have them yet
function deletes_let_go(): count_t;
var
  count: count_t;
begin
  count := 0;
  for c: ctx_t do
    if ctx_hold[c] & ctx_pool[c] = Delete & !ctx_gate[c] then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- Nodes still to be taken by earmarked INSERTs
function open_earmark_need(): count_t;
var
  count: count_t;
begin
  count := 0;
  for c: ctx_t do
    if ctx_mark[c] & !ctx_stepped[c] & ctx_pool[c] = Insert then
      count := count + ctx_need[c];
    endif;
  endfor;
  return count;
end;

-- The second pass of c can take its step: a DELETE frees, an INSERT or a
-- set operation reserves. An INSERT refused while limbo holds nodes waits
-- and tries again, so it has no step until either changes.
function can_step(c: ctx_t): boolean;
begin
  if !(running(c) & ctx_pool[c] != NoPool & !ctx_stepped[c]) then
    return false;
  endif;
  if ctx_pool[c] = Insert then
    return ctx_need[c] <= pool_avail | pool_limbo = 0 | ctx_mark[c];
  endif;
  return true;
end;

-- The oldest op of ring r has finished and the select stage can take it
function can_select(r: ring_t; output_free: boolean): boolean;
begin
  return ring_queue[r].count > 0 & ctx_done[ring_queue[r].entries[0]]
    & (!select_stage.valid | output_free);
end;

-- Rings that can retire and whose oldest op is older than that of ring r
function select_rank(r: ring_t; output_free: boolean): ring_count_t;
var
  rank: ring_count_t;
begin
  rank := 0;
  for s: ring_t do
    if s != r & can_select(s, output_free)
      & older[ring_queue[r].entries[0]][ring_queue[s].entries[0]] then
      rank := rank + 1;
    endif;
  endfor;
  return rank;
end;

function select_choices(output_free: boolean): ring_count_t;
var
  count: ring_count_t;
begin
  count := 0;
  for r: ring_t do
    if can_select(r, output_free) then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- Each set of inputs is offered once. A ready input that is not read is held
-- low, and rank 0 alone stands for no select.
function inputs_distinct(retire_ready: boolean; start_ready: boolean; rank: rank_t): boolean;
begin
  return (output_stage.valid | !retire_ready) & (offer.valid | !start_ready)
    & (rank = 0 | rank < select_choices(!output_stage.valid | retire_ready));
end;

-- One clock cycle on the inputs held in the in_ variables
procedure clock_cycle();
var
  accept: boolean;
  found: boolean;
  alloc: ctx_t;
  compare_conflict: ctx_set_t;
  release: boolean;
  release_ctx: ctx_t;
  row_next: ctx_set_t;
  start_fire: boolean;
  hold_next: ctx_set_t;
  started_next: boolean;
  row_empty_next: boolean;
  bypass: boolean;
  offer_next: boolean;
  offer_ctx_next: ctx_t;
  candidate: ctx_set_t;
  oldest: boolean;
  select_load: boolean;
  select_ring: ring_t;
  output_free: boolean;
  head: ctx_t;
  compare_scarce: boolean;
  compare_gate: boolean;
  letgo: boolean;
  letgo_ctx: ctx_t;
  letgo_mark: boolean;
  letgo_alone: boolean;
  gate_next: boolean;
  quiet_next: boolean;
begin
  -- Lowest free context
  accept := in_op_valid;
  if accept then
    found := false;
    for c: ctx_t do
      if !found & !ctx_valid[c] then
        found := true;
        alloc := c;
      endif;
    endfor;
  endif;

  -- Release at the retire handshake
  release := output_stage.valid & in_retire_ready;
  if release then
    release_ctx := output_stage.ctx;
  endif;

  -- Compare stage against held hazards and the op one stage ahead. A
  -- consumer is matrix-scarce when it is a set operation or a set operation
  -- holds hazards or is in the row write stage. Other pool users enter the
  -- gate.
  if compare_stage.valid then
    compare_scarce := ctx_pool[compare_stage.ctx] = SetPool
      | (ctx_pool[compare_stage.ctx] = Insert
        & ((exists d: ctx_t do ctx_hold[d] & ctx_pool[d] = SetPool endexists)
          | (write_stage.valid & ctx_pool[write_stage.ctx] = SetPool)));
    compare_gate := ctx_pool[compare_stage.ctx] != NoPool & !compare_scarce;
    for c: ctx_t do
      compare_conflict[c] := ctx_hold[c]
        & (key_conflicts(compare_stage.ctx, c) | pool_conflicts(compare_stage.ctx, compare_scarce, c));
    endfor;
    if write_stage.valid then
      if key_conflicts(compare_stage.ctx, write_stage.ctx)
        | pool_conflicts(compare_stage.ctx, compare_scarce, write_stage.ctx) then
        compare_conflict[write_stage.ctx] := true;
      endif;
    endif;
  endif;

  -- Let-go from registers: the oldest gated op, unless an older
  -- matrix-scarce op or an op that runs alone is unretired. A DELETE goes,
  -- an INSERT goes with an earmark while the free count covers it, every
  -- earmark held and the nodes that the DELETEs let go may have freed, and
  -- otherwise alone once no older pool user is left.
  letgo := false;
  letgo_mark := false;
  letgo_alone := false;
  for g: ctx_t do
    if ctx_gate[g] & forall d: ctx_t do !(ctx_gate[d] & older[g][d]) endforall
      & !exists d: ctx_t do
        ctx_valid[d] & (ctx_alone[d] | (ctx_scarce[d] & older[g][d]))
      endexists then
      if ctx_pool[g] = Delete then
        letgo := true;
      elsif pool_free_q >= EarmarkNodes * (marks() + 1) + DeleteNodes * deletes_let_go() then
        letgo := true;
        letgo_mark := true;
      elsif !exists d: ctx_t do ctx_hold[d] & ctx_pool[d] != NoPool & older[g][d] endexists then
        letgo := true;
        letgo_alone := true;
      endif;
      if letgo then
        letgo_ctx := g;
      endif;
    endif;
  endfor;
  cover "INSERT let go with an earmark" PoolOrder = 0 | letgo_mark;
  cover "INSERT let go alone" PoolOrder = 0 | letgo_alone;
  cover "earmarked INSERT has reserved its node" PoolOrder = 0
    | exists c: ctx_t do ctx_mark[c] & ctx_stepped[c] & ctx_need[c] = 1 endexists;
  cover "INSERT completes NO_SPACE" PoolOrder = 0
    | exists c: ctx_t do ctx_valid[c] & ctx_pool[c] = Insert & ctx_stepped[c]
      & ctx_outcome[c] = NoSpace endexists;
  cover "let-go waits for the pool" PoolOrder = 0
    | (!letgo & exists g: ctx_t do ctx_gate[g] & ctx_pool[g] = Insert
      & !exists d: ctx_t do ctx_valid[d] & (ctx_alone[d] | ctx_scarce[d]) endexists endexists);

  -- Row write stage
  if write_stage.valid then
    for c: ctx_t do
      row_next[c] := write_stage.conflict[c] & ctx_hold[c] & !(release & release_ctx = c);
    endfor;
  endif;

  -- Start handshake of the registered offer
  start_fire := offer.valid & in_start_ready;
  if start_fire then
    assert ctx_valid[offer.ctx] "offer of a free context";
    assert !ctx_started[offer.ctx] "context started twice";
    assert !ctx_gate[offer.ctx] "second pass started before its let-go";
    assert ctx_pool[offer.ctx] != SetPool | pool_quiet_q "set operation started on a pool that is not quiet";
    for d: ctx_t do
      assert !(ctx_valid[d] & older[offer.ctx][d] & ctx_conflicts(offer.ctx, d))
        "op started before an older conflicting op retired";
    endfor;
  endif;

  -- Candidates of the next cycle. A row that holds only the retiring context
  -- empties at the retire handshake, and the row written now is the new row.
  -- A gated op waits for its let-go, and a set operation for the
  -- registered pool-quiet bit.
  quiet_next := pool_limbo = 0;
  for c: ctx_t do
    hold_next[c] := (ctx_hold[c] | (write_stage.valid & write_stage.ctx = c))
      & !(release & release_ctx = c);
    started_next := ctx_started[c] | (start_fire & offer.ctx = c);
    if write_stage.valid & write_stage.ctx = c then
      row_empty_next := forall d: ctx_t do !row_next[d] endforall;
    else
      row_empty_next := forall d: ctx_t do !row[c][d] | (release & release_ctx = d) endforall;
    endif;
    gate_next := ctx_gate[c] & !(letgo & letgo_ctx = c);
    candidate[c] := hold_next[c] & !started_next & row_empty_next & !gate_next
      & (ctx_pool[c] != SetPool | quiet_next);
  endfor;

  -- The op in the compare stage, if it enters the row write stage ready
  bypass := false;
  if compare_stage.valid then
    bypass := forall c: ctx_t do !(compare_conflict[c] & hold_next[c]) endforall
      & !compare_gate & (ctx_pool[compare_stage.ctx] != SetPool | quiet_next);
  endif;

  -- Next offer: the held one, else the oldest candidate, else the bypass
  offer_next := false;
  if offer.valid & !in_start_ready then
    offer_next := true;
    offer_ctx_next := offer.ctx;
  else
    for c: ctx_t do
      oldest := candidate[c] & forall d: ctx_t do !(candidate[d] & older[c][d]) endforall;
      if oldest then
        offer_next := true;
        offer_ctx_next := c;
      endif;
    endfor;
    if !offer_next & bypass then
      offer_next := true;
      offer_ctx_next := compare_stage.ctx;
    endif;
  endif;

  -- Retire select. The round robin becomes a free choice among the rings
  -- that can retire, named by the age rank of their oldest ops.
  output_free := !output_stage.valid | in_retire_ready;
  select_load := false;
  for r: ring_t do
    if can_select(r, output_free) & select_rank(r, output_free) = in_select_rank then
      select_load := true;
      select_ring := r;
      head := ring_queue[r].entries[0];
    endif;
  endfor;

  -- Release checks
  if release then
    assert ctx_valid[release_ctx] "context freed twice";
    assert ctx_done[release_ctx] "context retired before its result";
    for d: ctx_t do
      assert !(ctx_valid[d] & ctx_ring[d] = ctx_ring[release_ctx] & older[release_ctx][d])
        "retirement out of ring order";
    endfor;
  endif;

  -- Serial execution in retirement order
  if release then
    if ctx_pool[release_ctx] != NoPool then
      if ctx_pool[release_ctx] = Delete then
        serial_free := serial_free + ctx_freed[release_ctx];
      else
        assert (ctx_outcome[release_ctx] = Ok) = (ctx_need[release_ctx] <= serial_free)
          "pool outcome differs from a serial execution in retirement order";
        if ctx_outcome[release_ctx] = Ok then
          serial_free := serial_free - ctx_need[release_ctx];
        endif;
      endif;
    endif;
  endif;

  -- State update

  if start_fire then
    ctx_started[offer.ctx] := true;
  endif;

  if offer_next then
    offer.valid := true;
    offer.ctx := offer_ctx_next;
  else
    offer.valid := false;
    undefine offer.ctx;
  endif;

  if in_result_valid then
    ctx_done[in_result_ctx] := true;
    -- the earmark ends at the update result
    if ctx_pool[in_result_ctx] != NoPool then
      ctx_mark[in_result_ctx] := false;
    endif;
  endif;

  -- The allocator's registers take the values of this cycle
  pool_free_q := pool_avail < PoolFreeMax ? pool_avail : PoolFreeMax;
  pool_quiet_q := pool_limbo = 0;

  -- Let-go
  if letgo then
    ctx_gate[letgo_ctx] := false;
    ctx_mark[letgo_ctx] := letgo_mark;
    ctx_alone[letgo_ctx] := letgo_alone;
  endif;

  -- Row write of the op one stage ahead wins over the column clear
  for i: ctx_t do
    if release then
      row[i][release_ctx] := false;
    endif;
  endfor;
  if write_stage.valid then
    row[write_stage.ctx] := row_next;
    ctx_hold[write_stage.ctx] := true;
  endif;

  -- Retirement pipeline
  if output_free then
    if select_stage.valid then
      output_stage := select_stage;
    else
      output_stage.valid := false;
      undefine output_stage.ctx;
    endif;
  endif;
  if select_load then
    select_stage.valid := true;
    select_stage.ctx := head;
    for s: slot_t do
      if s + 1 < ring_queue[select_ring].count then
        ring_queue[select_ring].entries[s] := ring_queue[select_ring].entries[s + 1];
      endif;
    endfor;
    undefine ring_queue[select_ring].entries[ring_queue[select_ring].count - 1];
    ring_queue[select_ring].count := ring_queue[select_ring].count - 1;
  elsif output_free then
    select_stage.valid := false;
    undefine select_stage.ctx;
  endif;

  -- Free the context
  if release then
    ctx_valid[release_ctx] := false;
    ctx_hold[release_ctx] := false;
    ctx_started[release_ctx] := false;
    ctx_done[release_ctx] := false;
    ctx_scarce[release_ctx] := false;
    ctx_gate[release_ctx] := false;
    ctx_mark[release_ctx] := false;
    ctx_alone[release_ctx] := false;
    ctx_stepped[release_ctx] := false;
    undefine ctx_pool[release_ctx];
    undefine ctx_need[release_ctx];
    undefine ctx_outcome[release_ctx];
    undefine ctx_freed[release_ctx];
    undefine ctx_class[release_ctx];
    undefine ctx_key[release_ctx];
    undefine ctx_ring[release_ctx];
    for d: ctx_t do
      row[release_ctx][d] := false;
      older[release_ctx][d] := false;
      older[d][release_ctx] := false;
    endfor;
  endif;

  -- Dispatch pipeline advance
  if compare_stage.valid then
    ctx_scarce[compare_stage.ctx] := compare_scarce;
    ctx_gate[compare_stage.ctx] := compare_gate;
    write_stage.valid := true;
    write_stage.ctx := compare_stage.ctx;
    write_stage.conflict := compare_conflict;
  else
    write_stage.valid := false;
    undefine write_stage.ctx;
    undefine write_stage.conflict;
  endif;

  if accept then
    ctx_valid[alloc] := true;
    ctx_class[alloc] := in_op_class;
    if is_key_class(in_op_class) then
      ctx_key[alloc] := in_op_key;
    endif;
    ctx_ring[alloc] := in_op_ring;
    ctx_pool[alloc] := in_op_pool;
    if in_op_pool = Insert | in_op_pool = SetPool then
      ctx_need[alloc] := in_op_need;
    endif;
    for d: ctx_t do
      older[alloc][d] := ctx_valid[d] & !(release & release_ctx = d);
      older[d][alloc] := false;
    endfor;
    ring_queue[in_op_ring].entries[ring_queue[in_op_ring].count] := alloc;
    ring_queue[in_op_ring].count := ring_queue[in_op_ring].count + 1;
    compare_stage.valid := true;
    compare_stage.ctx := alloc;
  else
    compare_stage.valid := false;
    undefine compare_stage.ctx;
  endif;
end;

procedure clear_inputs();
begin
  undefine in_op_valid;
  undefine in_op_class;
  undefine in_op_key;
  undefine in_op_ring;
  undefine in_result_valid;
  undefine in_result_ctx;
  undefine in_select_rank;
  undefine in_retire_ready;
  undefine in_start_ready;
  undefine in_op_pool;
  undefine in_op_need;
end;

-- Every number of free nodes at the start, the others in use
ruleset free: nodes_t do
startstate
begin
  for c: ctx_t do
    ctx_valid[c] := false;
    ctx_hold[c] := false;
    ctx_started[c] := false;
    ctx_done[c] := false;
    for d: ctx_t do
      row[c][d] := false;
      older[c][d] := false;
    endfor;
    undefine ctx_class[c];
    undefine ctx_key[c];
    undefine ctx_ring[c];
    ctx_scarce[c] := false;
    ctx_gate[c] := false;
    ctx_mark[c] := false;
    ctx_alone[c] := false;
    ctx_stepped[c] := false;
    undefine ctx_pool[c];
    undefine ctx_need[c];
    undefine ctx_outcome[c];
    undefine ctx_freed[c];
  endfor;
  compare_stage.valid := false;
  undefine compare_stage.ctx;
  write_stage.valid := false;
  undefine write_stage.ctx;
  undefine write_stage.conflict;
  offer.valid := false;
  undefine offer.ctx;
  for r: ring_t do
    ring_queue[r].count := 0;
    undefine ring_queue[r].entries;
  endfor;
  select_stage.valid := false;
  undefine select_stage.ctx;
  output_stage.valid := false;
  undefine output_stage.ctx;
  pool_avail := PoolOrder = 1 ? free : 0;
  pool_limbo := 0;
  pool_free_q := pool_avail;
  pool_quiet_q := true;
  serial_free := pool_avail;
  clear_inputs();
end;
end;

-- Inputs of one cycle
procedure point_op(write: boolean; key: key_t; ring: ring_t);
begin
  in_op_valid := true;
  in_op_class := write ? PointWrite : PointRead;
  in_op_key := key;
  in_op_ring := ring;
  in_op_pool := NoPool;
end;

procedure tree_op(write: boolean; ring: ring_t);
begin
  in_op_valid := true;
  in_op_class := write ? TreeWrite : TreeRead;
  in_op_ring := ring;
  in_op_pool := NoPool;
end;

-- Pool users of the pool order runs stand for INSERTs and DELETEs of
-- different keys or trees and set operations with trees of their own, so
-- only the pool rule orders them
procedure pool_op(kind: pool_t; ring: ring_t; need: need_t);
begin
  in_op_valid := true;
  in_op_class := PoolOnly;
  in_op_pool := kind;
  in_op_ring := ring;
  if kind != Delete then
    in_op_need := need;
  endif;
end;


procedure no_op();
begin
  in_op_valid := false;
end;

procedure result(c: ctx_t);
begin
  in_result_valid := true;
  in_result_ctx := c;
end;

procedure no_result();
begin
  in_result_valid := false;
end;

procedure cycle(retire_ready: boolean; start_ready: boolean; rank: rank_t);
begin
  in_retire_ready := retire_ready;
  in_start_ready := start_ready;
  in_select_rank := rank;
  clock_cycle();
  clear_inputs();
end;

-- The front end, the engine and the retire port are free inputs. Free
-- contexts hold no data, so taking the lowest one loses no behaviour under
-- the context symmetry.
ruleset retire_ready: boolean; start_ready: boolean; rank: rank_t do

  ruleset write: boolean; key: key_t; ring: ring_t do
    ruleset c: ctx_t do
      rule "point op and result"
        PoolOrder = 0 & inputs_distinct(retire_ready, start_ready, rank) & free_context()
          & running(c)
      ==>
      begin
        point_op(write, key, ring);
        result(c);
        cycle(retire_ready, start_ready, rank);
      end;
    end;

    rule "point op"
      PoolOrder = 0 & inputs_distinct(retire_ready, start_ready, rank) & free_context()
    ==>
    begin
      point_op(write, key, ring);
      no_result();
      cycle(retire_ready, start_ready, rank);
    end;
  end;

  ruleset write: boolean; ring: ring_t do
    ruleset c: ctx_t do
      rule "tree op and result"
        PoolOrder = 0 & TreeOps = 1 & inputs_distinct(retire_ready, start_ready, rank)
          & free_context() & running(c)
      ==>
      begin
        tree_op(write, ring);
        result(c);
        cycle(retire_ready, start_ready, rank);
      end;
    end;

    rule "tree op"
      PoolOrder = 0 & TreeOps = 1 & inputs_distinct(retire_ready, start_ready, rank)
        & free_context()
    ==>
    begin
      tree_op(write, ring);
      no_result();
      cycle(retire_ready, start_ready, rank);
    end;
  end;

  ruleset c: ctx_t do
    rule "result"
      PoolOrder = 0 & inputs_distinct(retire_ready, start_ready, rank) & running(c)
    ==>
    begin
      no_op();
      result(c);
      cycle(retire_ready, start_ready, rank);
    end;
  end;

  rule "idle"
    PoolOrder = 0 & inputs_distinct(retire_ready, start_ready, rank)
  ==>
  begin
    no_op();
    no_result();
    cycle(retire_ready, start_ready, rank);
  end;
end;

-- Pool order runs: INSERT, DELETE and set operations. The engine's
-- reservation or free and a node leaving limbo are steps of their own
-- between two cycles, which stands for the end of the cycle before, after
-- the allocator's registers have taken their values.
function pool_op_distinct(kind: pool_t; need: need_t): boolean;
begin
  return kind != NoPool & (kind != Delete | need = 0);
end;

-- The update result of a second pass comes after its step
function pool_result(c: ctx_t): boolean;
begin
  return running(c) & ctx_stepped[c];
end;

ruleset retire_ready: boolean; start_ready: boolean; rank: rank_t do

  ruleset kind: pool_t; need: need_t; ring: ring_t do
    rule "pool op"
      PoolOrder = 1 & pool_op_distinct(kind, need) & free_context()
        & inputs_distinct(retire_ready, start_ready, rank)
    ==>
    begin
      pool_op(kind, ring, need);
      no_result();
      cycle(retire_ready, start_ready, rank);
    end;

    ruleset c: ctx_t do
      rule "pool op and result"
        PoolOrder = 1 & pool_op_distinct(kind, need) & pool_result(c) & free_context()
          & inputs_distinct(retire_ready, start_ready, rank)
      ==>
      begin
        pool_op(kind, ring, need);
        result(c);
        cycle(retire_ready, start_ready, rank);
      end;
    end;
  end;

  ruleset c: ctx_t do
    rule "pool result"
      PoolOrder = 1 & pool_result(c) & inputs_distinct(retire_ready, start_ready, rank)
    ==>
    begin
      no_op();
      result(c);
      cycle(retire_ready, start_ready, rank);
    end;
  end;

  rule "pool idle"
    PoolOrder = 1 & inputs_distinct(retire_ready, start_ready, rank)
  ==>
  begin
    no_op();
    no_result();
    cycle(retire_ready, start_ready, rank);
  end;
end;

-- The second pass reserves its need, or a DELETE frees 0 or 1 nodes
ruleset c: ctx_t; free: need_t do
  rule "pool step"
    PoolOrder = 1 & can_step(c) & (free = 0 | (ctx_pool[c] = Delete & used_nodes() > 0))
  ==>
  var
    take: boolean;
  begin
    ctx_stepped[c] := true;
    if ctx_pool[c] = Delete then
      ctx_outcome[c] := Ok;
      ctx_freed[c] := free;
      pool_limbo := pool_limbo + free;
    else
      take := ctx_need[c] <= pool_avail;
      if ctx_pool[c] = Insert & ctx_mark[c] then
        assert take "earmarked INSERT refused";
      endif;
      if take then
        ctx_outcome[c] := Ok;
        pool_avail := pool_avail - ctx_need[c];
      else
        ctx_outcome[c] := NoSpace;
      endif;
    endif;
  end;
end;

rule "node leaves limbo"
  PoolOrder = 1 & pool_limbo > 0
==>
begin
  pool_limbo := pool_limbo - 1;
  pool_avail := pool_avail + 1;
end;

-- Every context in use is owned exactly once by a ring queue or a retire stage
invariant "context accounting"
  forall c: ctx_t do
    (ctx_valid[c] ->
      ((exists r: ring_t do exists s: slot_t do
          s < ring_queue[r].count & ring_queue[r].entries[s] = c endexists endexists)
        | (select_stage.valid & select_stage.ctx = c)
        | (output_stage.valid & output_stage.ctx = c)))
    &
    (!ctx_valid[c] ->
      (!ctx_hold[c] & !ctx_scarce[c] & !ctx_gate[c] & !ctx_mark[c] & !ctx_alone[c]
        & !(select_stage.valid & select_stage.ctx = c)
        & !(output_stage.valid & output_stage.ctx = c)
        & !(compare_stage.valid & compare_stage.ctx = c)
        & !(write_stage.valid & write_stage.ctx = c)
        & !(offer.valid & offer.ctx = c)))
  endforall;

invariant "ring queue entries distinct"
  forall r: ring_t do forall s: slot_t do forall r2: ring_t do forall s2: slot_t do
    (s < ring_queue[r].count & s2 < ring_queue[r2].count & !(r = r2 & s = s2))
      -> ring_queue[r].entries[s] != ring_queue[r2].entries[s2]
  endforall endforall endforall endforall;

invariant "no row bit names a free context"
  forall i: ctx_t do forall j: ctx_t do
    row[i][j] -> (ctx_valid[i] & ctx_hold[j] & older[i][j])
  endforall endforall;

invariant "conflicting ops never run together"
  forall i: ctx_t do forall j: ctx_t do
    (i != j & running(i) & running(j)) -> !ctx_conflicts(i, j)
  endforall endforall;

-- The oldest op that waits is never held back by its row, and some op is
-- offered to the engine unless that op waits for its let-go or is a set
-- operation that waits for a quiet pool
invariant "oldest op can proceed"
  forall i: ctx_t do
    (ctx_hold[i] & !ctx_started[i]
      & forall d: ctx_t do !(ctx_valid[d] & older[i][d]) endforall)
      -> (row_empty(i)
        & (offer.valid | ctx_gate[i] | (ctx_pool[i] = SetPool & !pool_quiet_q)))
  endforall;

-- A waiting op knows every older conflicting op that still holds hazards
invariant "every older conflict is recorded"
  forall i: ctx_t do forall j: ctx_t do
    (ctx_hold[i] & ctx_hold[j] & older[i][j] & ctx_conflicts(i, j) & !ctx_started[i])
      -> row[i][j]
  endforall endforall;

-- A held offer names an op that has not started and still has an empty row
invariant "offer stays startable"
  offer.valid ->
    (!ctx_started[offer.ctx] & !ctx_gate[offer.ctx]
      & ((ctx_hold[offer.ctx] & row_empty(offer.ctx))
        | (write_stage.valid & write_stage.ctx = offer.ctx)))

-- Pool order

invariant "second passes let go in the order taken"
  forall i: ctx_t do forall j: ctx_t do
    !(ctx_hold[i] & ctx_pool[i] != NoPool & !ctx_scarce[i] & !ctx_gate[i]
      & ctx_gate[j] & older[i][j])
  endforall endforall;

-- Beside an op that runs alone, or a matrix-scarce op that has started, no
-- older pool user is unretired and no younger one is let go or started
invariant "an op that runs alone has the pool to itself"
  forall a: ctx_t do
    (ctx_alone[a] | (ctx_scarce[a] & ctx_started[a])) ->
      forall d: ctx_t do
        (d = a | !pool_user(d))
        | (older[d][a] & !ctx_started[d]
          & !(ctx_hold[d] & !ctx_scarce[d] & !ctx_gate[d]))
      endforall
  endforall;

-- The free nodes cover every earmarked INSERT that has not reserved
invariant "free nodes cover the open earmarks"
  PoolOrder = 0 | pool_avail >= open_earmark_need();

invariant "serial pool equals the pool once every pool user has retired"
  (exists c: ctx_t do pool_user(c) endexists) | serial_free = pool_avail + pool_limbo;
