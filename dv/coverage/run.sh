#!/usr/bin/env bash
# Line and branch coverage of the RTL with Verilator, merged over unit and top-level tests
set -u -o pipefail

cd "$(dirname "$0")/../.."

out=${COVERAGE_BUILD:-build/coverage}
jobs=${COVERAGE_JOBS:-$(nproc)}
units=${UNIT_TESTS:-frontend dispatch nodecache search memory update_datapath update scanset}
unit_seeds=${COVERAGE_SEEDS:-1}
top_tests=${COVERAGE_TOP_TESTS:-${TOP_TESTS:-smoke}}
top_seeds=${COVERAGE_TOP_SEEDS:-1}
top_files=${TOP_FILES:--f rtl/fx.f -f dv/macros/macros.f -f dv/tb/tb.f}
top_module=${COVERAGE_TOP_MODULE:-tb_fx_top}
unit_dir=${COVERAGE_UNIT_DIR:-dv/units}
unit_top_prefix=${COVERAGE_UNIT_TOP_PREFIX:-tb_fx_}
report_units=${COVERAGE_REPORT_UNITS:-$units}
rtl_prefix=${COVERAGE_RTL:-rtl/}
file_prefix=${COVERAGE_FILE_PREFIX:-fx_}
exclusions=${COVERAGE_EXCLUSIONS:-dv/coverage/exclusions.tsv}
known_failing=${KNOWN_FAILING:-}
run_limit=${COVERAGE_RUN_LIMIT:-900}

# Compile at -O1 rather than the default -Os, because each of the large
# evaluation functions of the top level takes minutes at -Os
verilate=(verilator --binary --timing --assert --coverage-line --coverage-user
          -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN
          -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1")

rm -rf "$out"
mkdir -p "$out/runs"
status=0

# Builds, all at once
build() {
  local name=$1 top=$2 build_jobs=$3
  shift 3
  local dir=$out/$name
  mkdir -p "$dir"
  if "${verilate[@]}" -j "$build_jobs" --top-module "$top" "$@" --Mdir "$dir/obj" -o sim \
       > "$dir/build.log" 2>&1 && [ -x "$dir/obj/sim" ]; then
    echo "build $name passed"
  else
    echo "build $name FAILED, see $dir/build.log"
    grep -m 10 '%Error' "$dir/build.log"
    return 1
  fi
}

start=$(date +%s)
pids=()
if [ -n "$top_tests" ]; then
  # shellcheck disable=SC2086
  build top "$top_module" "$jobs" $top_files & pids+=($!)
fi
for unit in $units; do
  build "unit_$unit" "$unit_top_prefix$unit" 2 -f "$unit_dir/$unit/tb.f" & pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
echo "builds took $(( $(date +%s) - start )) s"

# Runs, one per core
run_one() {
  local name=$1 test=$2 seed=$3
  local dir=$out/runs/$name.$test.seed$seed
  local plus=()
  [ "$name" = top ] && plus=("+TEST=$test")
  mkdir -p "$dir"
  if [ ! -x "$out/$name/obj/sim" ]; then
    echo "NOTBUILT $name $test $seed 0" > "$dir/result"
    return
  fi
  local began=$(date +%s)
  (cd "$dir" && timeout "$run_limit" "../../$name/obj/sim" "${plus[@]}" "+verilator+seed+$seed" \
     "+verilator+coverage+file+coverage.dat" > log 2>&1)
  local code=$?
  local verdict=FAILED
  if [ $code -eq 0 ] && grep -q '^PASSED' "$dir/log"; then
    verdict=PASSED
  elif [ $code -eq 124 ]; then
    verdict=TIMEOUT
  fi
  echo "$verdict $name $test $seed $(( $(date +%s) - began ))" > "$dir/result"
}
export -f run_one
export out run_limit

start=$(date +%s)
{
  for unit in $units; do
    for seed in $unit_seeds; do echo "unit_$unit $unit $seed"; done
  done
  for test in $top_tests; do
    for seed in $top_seeds; do echo "top $test $seed"; done
  done
} > "$out/runs.txt"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$out/runs.txt"
echo "runs took $(( $(date +%s) - start )) s"

# Verdicts; only passing runs count towards coverage
dats=()
while read -r name test seed; do
  dir=$out/runs/$name.$test.seed$seed
  if [ ! -f "$dir/result" ]; then
    echo "$name $test seed $seed FAILED, no result"
    status=1
    continue
  fi
  read -r verdict _ _ _ seconds < "$dir/result"
  if [ "$verdict" = PASSED ]; then
    echo "$name $test seed $seed passed (${seconds} s)"
    if [ -s "$dir/coverage.dat" ]; then
      dats+=("$dir/coverage.dat")
    else
      echo "$name $test seed $seed wrote no coverage data"
      status=1
    fi
  elif echo " $known_failing " | grep -q " $name:$test "; then
    echo "$name $test seed $seed known issue, $verdict, not merged, see $dir/log"
  else
    echo "$name $test seed $seed $verdict, see $dir/log"
    tail -5 "$dir/log" 2>/dev/null
    status=1
  fi
done < "$out/runs.txt"

if [ ${#dats[@]} -eq 0 ]; then
  echo "no coverage data to merge"
  exit 1
fi

# Merge, lcov file and annotated sources
verilator_coverage -write "$out/merged.dat" "${dats[@]}" > "$out/merge.log" 2>&1 || {
  echo "merge FAILED, see $out/merge.log"; exit 1; }
verilator_coverage -write-info "$out/coverage.info" "$out/merged.dat" >> "$out/merge.log" 2>&1 || {
  echo "lcov export FAILED, see $out/merge.log"; exit 1; }
verilator_coverage -annotate "$out/annotated" -annotate-min 1 "$out/merged.dat" \
  >> "$out/merge.log" 2>&1 || { echo "annotation FAILED, see $out/merge.log"; exit 1; }

cover_points=()
[ -n "$top_tests" ] && cover_points=(--cover-points)
echo
python3 dv/coverage/report.py "$out/merged.dat" --exclusions "$exclusions" \
  --units "$report_units" --rtl "$rtl_prefix" --file-prefix "$file_prefix" \
  --uncovered "$out/uncovered.txt" "${cover_points[@]}" | tee "$out/report.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1

tree=$(git rev-parse --short HEAD 2>/dev/null || echo unknown)
git diff --quiet HEAD -- rtl dv 2>/dev/null || tree="$tree with local changes"
echo "measured $(date -u '+%Y-%m-%d %H:%M UTC') on $tree" | tee -a "$out/report.txt"
if [ $status -ne 0 ]; then
  echo "coverage FAILED"
else
  echo "coverage passed"
fi
exit $status
