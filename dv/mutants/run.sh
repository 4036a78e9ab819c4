#!/usr/bin/env bash
# Runs the planted faults of the named units, each on its own copy of the tree
set -uo pipefail
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
build=${MUTANT_BUILD:-build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
: "${SIM_BUILD_ERROR:?}"
mkdir -p "$build"

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir="$build/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv tools Makefile "$dir"/
  # The faulted text may have moved since the draw: take its nearest copy in
  # the drawn file, and look in the unit's other files only when that has none.
  # Common lines such as a reset branch would otherwise wander to another file.
  local found
  found=$(for candidate in "$file" $(ls rtl/fx_"$unit"*.sv rtl/hj/fx_"$unit"*.sv 2>/dev/null | grep -vx "$file"); do
      awk -v old="$old" -v file="$candidate" -v want="$line" -v other="$([[ $candidate == "$file" ]] && echo 0 || echo 1)" '
        { text = $0; sub(/^ */, "", text) }
        text == old { distance = FNR - want; if (distance < 0) distance = -distance; print other "\t" distance "\t" file "\t" FNR }
      ' "$dir/$candidate"
    done | sort -k1,1n -k2,2n | head -1 | cut -f2-)
  if [[ -z "$found" ]]; then
    echo "$id line gone"
    return
  fi
  file=$(echo "$found" | cut -f2)
  line=$(echo "$found" | cut -f3)
  local indent
  indent=$(sed -n "${line}p" "$dir/$file" | sed 's/[^ ].*//')
  awk -v n="$line" -v text="$indent$new" 'FNR == n { print text; next } { print }' "$dir/$file" > "$dir/$file.new"
  mv "$dir/$file.new" "$dir/$file"
  # A fault can make a testbench report every cycle, so logs are capped at 1 GiB
  (ulimit -f 2097152; timeout 900 make -C "$dir" "$test" SEEDS=1 > "$dir/run.log" 2>&1)
  local status=$?
  if [[ $status -eq 0 ]]; then
    echo "$id survived"
  elif [[ $status -eq 124 ]]; then
    echo "$id timed out"
  elif find "$dir/build" -name "seed1.log" -exec grep -Eq -- "$SIM_BUILD_ERROR" {} + 2>/dev/null; then
    echo "$id build error"
  else
    echo "$id killed"
  fi
}
export -f run_one
export build

units=" $* "
awk -F '\t' -v units="$units" '$1 ~ /^M[0-9]+$/ && index(units, " " $2 " ") > 0' "$table" |
  while IFS=$'\t' read -r id unit class file line old new test waiver; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
  done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ > "$build/results.txt"

sort "$build/results.txt"
killed=$(grep -c ' killed$' "$build/results.txt" || true)
other=$(grep -vc ' killed$' "$build/results.txt" || true)
waived=$(awk -F '\t' '$1 ~ /^M[0-9]+$/ && $9 != ""' "$table" | cut -f1 | grep -cFf - <(grep -v ' killed$' "$build/results.txt" | cut -d' ' -f1) || true)
echo "mutants: $killed passed, $((other - waived)) failed"
[[ $((other - waived)) -eq 0 ]]
