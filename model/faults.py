#!/usr/bin/env python3
"""Plant faults in copies of the Murphi models and check that rumur reports each one."""

import argparse
import sys
from pathlib import Path

from run import RUNS, build_and_run, set_constants

# Name, the run whose model and sizes the copy takes, the (text, replacement)
# pairs planted in the copy, and the report expected
FAULTS = [
    (
        "ring_push_lost",
        "fx_dispatch_pipe",
        [(
            "    ring_queue[in_op_ring].count := ring_queue[in_op_ring].count + 1;\n",
            "",
        )],
        'invariant "context accounting" failed',
    ),
    (
        "context_taken_twice",
        "fx_dispatch_pipe",
        [(
            "      if !found & !ctx_valid[c] then",
            "      if !ctx_hold[c] then",
        )],
        'invariant "ring queue entries distinct" failed',
    ),
    (
        "row_write_unmasked",
        "fx_dispatch_pipe",
        [(
            "      row_next[c] := write_stage.conflict[c] & ctx_hold[c] & !(release & release_ctx = c);",
            "      row_next[c] := write_stage.conflict[c];",
        )],
        'invariant "no row bit names a free context" failed',
    ),
    (
        "tree_read_one_sided",
        "fx_dispatch_pipe",
        [(
            "  if ctx_class[a] = TreeRead then\n    return ctx_class[b] = PointWrite;",
            "  if ctx_class[a] = TreeRead then\n    return false;",
        )],
        'invariant "conflicting ops never run together" failed',
    ),
    (
        "candidate_misses_release",
        "fx_dispatch_pipe",
        [(
            "      row_empty_next := forall d: ctx_t do !row[c][d] | (release & release_ctx = d) endforall;",
            "      row_empty_next := forall d: ctx_t do !row[c][d] endforall;",
        )],
        'invariant "oldest op can proceed" failed',
    ),
    (
        "no_row_write_bypass",
        "fx_dispatch_pipe",
        [(
            "    if write_stage.valid then\n      if key_conflicts(compare_stage.ctx, write_stage.ctx)",
            "    if false then\n      if key_conflicts(compare_stage.ctx, write_stage.ctx)",
        )],
        'invariant "every older conflict is recorded" failed',
    ),
    (
        "candidate_misses_start",
        "fx_dispatch_pipe",
        [(
            "    started_next := ctx_started[c] | (start_fire & offer.ctx = c);",
            "    started_next := ctx_started[c];",
        )],
        'invariant "offer stays startable" failed',
    ),
    (
        "select_before_result",
        "fx_dispatch_pipe",
        [(
            "  return ring_queue[r].count > 0 & ctx_done[ring_queue[r].entries[0]]",
            "  return ring_queue[r].count > 0",
        )],
        "context retired before its result",
    ),
    (
        "start_never_fires",
        "fx_dispatch_pipe",
        [(
            "  start_fire := offer.valid & in_start_ready;",
            "  start_fire := false;",
        )],
        "deadlock",
    ),
    (
        "shared_and_exclusive_together",
        "fx_protocol",
        [(
            "    d != c & (Holds(d, Shared) | Holds(d, Exclusive) | Waits(d) & Older(d, c))",
            "    d != c & (Holds(d, Shared) | Holds(d, Exclusive)"
            " | Waits(d) & Older(d, c) & ctx[d].want = Exclusive)",
        )],
        'invariant "tree latch exclusive per mode" failed',
    ),
    (
        "exclusive_waits_for_younger",
        "fx_protocol",
        [(
            "    d != c & (Holds(d, Shared) | Holds(d, Exclusive) | Waits(d) & Older(d, c))",
            "    d != c & (Holds(d, Shared) | Holds(d, Exclusive) | Waits(d))",
        )],
        "deadlock",
    ),
    (
        "release_before_count_add",
        "fx_protocol",
        [(
            "    ctx[c].busy & ctx[c].phase = CountWait & !adds[c].valid",
            "    ctx[c].busy & ctx[c].phase = CountWait",
        )],
        'invariant "tree equals the serial map once every update has retired" failed',
    ),
    (
        "leaf_latch_released_at_read",
        "fx_protocol",
        [(
            "      ctx[c].image := Edited(c, node[n]);\n",
            "      ctx[c].image := Edited(c, node[n]);\n      ReleaseLeaf(c);\n",
        ), (
            "    undefine ctx[c].image;\n    ReleaseLeaf(c);\n",
            "    undefine ctx[c].image;\n",
        )],
        'invariant "tree equals the serial map once every update has retired" failed',
    ),
    (
        "lookup_ignores_high_fence",
        "fx_protocol",
        [(
            "      elsif k >= nd.high then\n        Reached(RightLink);",
            "      elsif false then\n        Reached(RightLink);",
        )],
        "lookup misses a committed key",
    ),
    (
        "mark_before_reserve",
        "fx_protocol",
        [(
            "    -- reserve first, and mark nothing when the reservation fails\n",
            "    if ctx[c].change != CEdit & !ctx[c].marked then Mark(c); endif;\n",
        ), (
            "    if s = 0 & ctx[c].change != CEdit then Mark(c); endif;",
            "    if s = 0 & ctx[c].change != CEdit & !ctx[c].marked then Mark(c); endif;",
        )],
        "NO_SPACE left the tree changed",
    ),
    (
        "no_space_without_retry",
        "fx_protocol",
        [(
            "      if LimboCount() > 0 then\n        Reached(SpaceWaitPoint);",
            "      if false then\n        Reached(SpaceWaitPoint);",
        )],
        "NO_SPACE while the pool could hold the insert",
    ),
    (
        "leaf_fill_not_checked",
        "fx_protocol",
        [(
            "    if Safe(c, node[n].fill) then\n      ctx[c].image := Edited(c, node[n]);",
            "    if true then\n      ctx[c].image := Edited(c, node[n]);",
        )],
        "leaf overflow",
    ),
    (
        "path_reused_after_change",
        "fx_protocol",
        [(
            "  if !ctx[c].stale & !isundefined(ctx[c].leaf) then",
            "  if !isundefined(ctx[c].leaf) then",
        )],
        "a reused path names a freed node",
    ),
    (
        "own_leaf_write_unseen",
        "fx_protocol",
        [(
            "        if ctx[d].leaf = n then ctx[d].leaf_moved := true; endif;\n",
            "",
        )],
        'invariant "tree equals the serial map once every update has retired" failed',
    ),
    (
        "own_parent_write_unseen",
        "fx_protocol",
        [(
            "        if ctx[d].parent = n then ctx[d].stale := true; endif;\n",
            "",
        )],
        "a reused path names a freed node",
    ),
    (
        "local_beside_local_same_parent",
        "fx_local_latch",
        [(
            "      ((Holds(d) & (ctx[d].hold = Shared | ctx[d].hold = Exclusive\n"
            "         | (ctx[d].hold = Local & ctx[d].hold_parent = p)))",
            "      ((Holds(d) & (ctx[d].hold = Shared | ctx[d].hold = Exclusive))",
        ), (
            "  if m = Local & n = Local then return p = q; endif;",
            "  if m = Local & n = Local then return false; endif;",
        )],
        "two changes write one node at once",
    ),
    (
        "local_beside_shared",
        "fx_local_latch",
        [(
            "      ((Holds(d) & (ctx[d].hold = Shared | ctx[d].hold = Exclusive\n",
            "      ((Holds(d) & (ctx[d].hold = Exclusive\n",
        ), (
            "  if m = Shared & n = Shared then return false; endif;",
            "  if m != Exclusive & n != Exclusive & (m != Local | n != Local) then return false; endif;",
        )],
        'invariant "tree exact once every command has retired" failed',
    ),
    (
        "local_path_write_unseen",
        "fx_local_latch",
        [(
            "      if n = root | ctx[d].parent = n then ctx[d].parent_written := true; endif;",
            "      if false then ctx[d].parent_written := true; endif;",
        )],
        "read of undefined value",
    ),
    (
        "local_past_older_exclusive",
        "fx_local_latch",
        [(
            "       | (Waits(d) & Older(d, c) & (ctx[d].want = Shared | ctx[d].want = Exclusive\n",
            "       | (Waits(d) & Older(d, c) & (ctx[d].want = Shared\n",
        )],
        'invariant "tree latch holders compatible" failed',
    ),
    (
        "shared_past_older_local",
        "fx_local_latch",
        [(
            "       | (Waits(d) & Older(d, c) & (ctx[d].want = Exclusive | ctx[d].want = Local)))",
            "       | (Waits(d) & Older(d, c) & ctx[d].want = Exclusive))",
        )],
        'invariant "tree latch holders compatible" failed',
    ),
    (
        "local_waits_for_younger",
        "fx_local_latch",
        [(
            "       | (Waits(d) & Older(d, c) & (ctx[d].want = Shared | ctx[d].want = Exclusive\n",
            "       | (Waits(d) & (ctx[d].want = Shared | ctx[d].want = Exclusive\n",
        )],
        "deadlock",
    ),
    (
        "let_go_youngest_first",
        "fx_dispatch_pipe_pool",
        [(
            "    if ctx_gate[g] & forall d: ctx_t do !(ctx_gate[d] & older[g][d]) endforall",
            "    if ctx_gate[g] & forall d: ctx_t do !(ctx_gate[d] & older[d][g]) endforall",
        )],
        'invariant "second passes let go in the order taken" failed',
    ),
    (
        "earmark_not_counted",
        "fx_dispatch_pipe_pool",
        [(
            "pool_free_q >= EarmarkNodes * (marks() + 1) + DeleteNodes",
            "pool_free_q >= EarmarkNodes + DeleteNodes",
        )],
        'invariant "free nodes cover the open earmarks" failed',
    ),
    (
        "earmark_dropped_at_reserve",
        "fx_dispatch_pipe_pool",
        [(
            "        ctx_outcome[c] := Ok;\n        pool_avail := pool_avail - ctx_need[c];\n",
            "        ctx_outcome[c] := Ok;\n        pool_avail := pool_avail - ctx_need[c];\n"
            "        ctx_mark[c] := false;\n",
        )],
        'invariant "free nodes cover the open earmarks" failed',
    ),
    (
        "alone_beside_older_pool_user",
        "fx_dispatch_pipe_pool",
        [(
            "      elsif !exists d: ctx_t do ctx_hold[d] & ctx_pool[d] != NoPool & older[g][d] endexists then",
            "      elsif true then",
        )],
        'invariant "an op that runs alone has the pool to itself" failed',
    ),
    (
        "delete_past_waiting_insert",
        "fx_dispatch_pipe_pool",
        [(
            "    if ctx_gate[g] & forall d: ctx_t do !(ctx_gate[d] & older[g][d]) endforall",
            "    if ctx_gate[g] & (ctx_pool[g] = Delete | forall d: ctx_t do !(ctx_gate[d] & older[g][d]) endforall)",
        )],
        'invariant "second passes let go in the order taken" failed',
    ),
    (
        "deletes_not_counted",
        "fx_dispatch_pipe_pool",
        [(
            "pool_free_q >= EarmarkNodes * (marks() + 1) + DeleteNodes * deletes_let_go()",
            "pool_free_q >= EarmarkNodes * (marks() + 1)",
        )],
        "pool outcome differs from a serial execution in retirement order",
    ),
]


def plant(text, old, new):
    if text.count(old) != 1:
        raise SystemExit("fault text found %d times: %r" % (text.count(old), old))
    return text.replace(old, new)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/model/faults")
    # One thread keeps the search breadth first, so the report is the same on every run
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--only", help="fault name")
    args = parser.parse_args()

    faults = [fault for fault in FAULTS if args.only in (None, fault[0])]
    if not faults:
        raise SystemExit("no fault named %s" % args.only)

    runs = {name: (path, constants) for name, path, constants in RUNS}
    missed = []
    for name, run, changes, expected in faults:
        path, constants = runs[run]
        copy = set_constants(Path(path).read_text(), constants)
        for old, new in changes:
            copy = plant(copy, old, new)
        passed, states, seconds, _, output = build_and_run(name, copy, Path(args.build), args.threads)
        caught = not passed and expected in output
        print("fault %s in %s: %s after %s states, %.0f s, %s"
              % (name, run, expected,
                 "{:,}".format(states) if states is not None else "unknown",
                 seconds, "reported" if caught else "NOT REPORTED"),
              flush=True)
        if not caught:
            errors = [line for line in output.splitlines() if "failed" in line or "rror" in line]
            print("\n".join(errors[:5]))
            missed.append(name)

    sys.exit(1 if missed else 0)


if __name__ == "__main__":
    main()
