#!/usr/bin/env python3
"""Build and run the Murphi models with rumur, one run per entry of RUNS."""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

# Run name, model file and the constants changed for the run. A cover point
# that no start tree of a run can reach is switched off for that run.
RUNS = [
    ("fx_protocol", "model/fx_protocol.m", {}),
    ("fx_protocol_three_slots", "model/fx_protocol.m", {"SLOTS": 3, "READS": 0}),
    ("fx_dispatch_pipe", "model/fx_dispatch_pipe.m", {}),
    ("fx_dispatch_pipe_keys", "model/fx_dispatch_pipe.m", {"NumContexts": 3, "NumKeys": 2}),
    ("fx_dispatch_pipe_points", "model/fx_dispatch_pipe.m", {"NumKeys": 2, "TreeOps": 0}),
    ("fx_dispatch_pipe_pool", "model/fx_dispatch_pipe.m",
     {"NumContexts": 3, "TreeOps": 0, "PoolOrder": 1}),
    ("fx_local_latch", "model/fx_local_latch.m", {}),
]

CFLAGS = ["-O2", "-mcx16"]


def set_constants(text, constants):
    for name, value in constants.items():
        if isinstance(value, bool):
            value = "true" if value else "false"
        pattern = re.compile(r"^(\s*%s:\s*)(\d+|true|false);" % re.escape(name), re.MULTILINE)
        text, count = pattern.subn(lambda match: "%s%s;" % (match.group(1), value), text)
        if count != 1:
            raise SystemExit("constant %s found %d times" % (name, count))
    return text


def check_cover_switches():
    """Stop unless every cover switch of a model is left on in at least one of its runs."""
    for path in sorted({run[1] for run in RUNS}):
        switches = re.findall(r"^\s*(COVER_\w+):\s*(true|false);", Path(path).read_text(),
                              re.MULTILINE)
        for switch, default in switches:
            if all(not constants.get(switch, default == "true") for _, model, constants in RUNS
                   if model == path):
                raise SystemExit("cover %s of %s is off in every run" % (switch, path))


def build_and_run(name, text, folder, threads):
    """Write, generate, compile and run one model.

    Returns whether it passed, its states, wall seconds, peak memory in MB and its output.
    """
    folder.mkdir(parents=True, exist_ok=True)
    spec = folder / (name + ".m")
    source = folder / (name + ".c")
    binary = folder / name
    log = folder / (name + ".log")
    spec.write_text(text)

    # Verifier generation and build. Packed states only save memory, which
    # these models do not need.
    subprocess.run(["rumur", "--threads", str(threads), "--pack-state", "off",
                    "--output", str(source), str(spec)], check=True)
    subprocess.run(["cc", *CFLAGS, "-o", str(binary), str(source), "-lpthread"], check=True)

    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen([str(binary)], stdout=out, stderr=subprocess.STDOUT)
        _, wait_status, usage = os.wait4(process.pid, 0)
    seconds = time.monotonic() - start
    status = os.waitstatus_to_exitcode(wait_status)
    megabytes = usage.ru_maxrss / 1024

    output = log.read_text()
    match = re.search(r"(\d+) states, (\d+) rules fired", output)
    states = int(match.group(1)) if match else None
    passed = status == 0 and "No error found." in output and states is not None
    return passed, states, seconds, megabytes, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/model")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--only", help="run name")
    args = parser.parse_args()

    runs = [run for run in RUNS if args.only in (None, run[0])]
    if not runs:
        raise SystemExit("no model run named %s" % args.only)
    check_cover_switches()

    failed = []
    for name, path, constants in runs:
        text = set_constants(Path(path).read_text(), constants)
        passed, states, seconds, megabytes, output = build_and_run(
            name, text, Path(args.build), args.threads)
        sizes = ", ".join("%s %d" % item for item in constants.items()
                          if not isinstance(item[1], bool))
        print("model %s%s: %s states, %.0f s wall on %d threads, %.0f MB, %s"
              % (name, " (%s)" % sizes if sizes else "",
                 "{:,}".format(states) if states is not None else "unknown",
                 seconds, args.threads, megabytes, "passed" if passed else "FAILED"),
              flush=True)
        if not passed:
            print("\n".join(output.splitlines()[-40:]))
            failed.append(name)

    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
