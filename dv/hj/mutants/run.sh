#!/usr/bin/env bash
# Runs the hash-join faults, then settles each survivor by its proof or waiver
set -uo pipefail
table=${MUTANT_TABLE:?}
build=${MUTANT_BUILD:?}
proofs=dv/hj/mutants/equiv
max_waivers=2

mkdir -p "$build"
rm -f "$build/results.txt"
# The shared runner fails on any survivor, so its status is replaced by the count below
bash dv/mutants/run.sh "$@" |
  sed -E 's/^mutants: ([0-9]+) passed, ([0-9]+) failed$/shared runner: \1 caught, \2 left to proofs and waivers/'
results="$build/results.txt"
if [[ ! -s "$results" ]]; then
  echo "hj mutants: no results in $results"
  exit 1
fi

waived_rows=$(awk -F '\t' '$1 ~ /^M[0-9]+$/ && $9 != ""' "$table" | wc -l)
if [[ $waived_rows -gt $max_waivers ]]; then
  echo "hj mutants: $waived_rows rows waived, at most $max_waivers allowed"
  exit 1
fi

# A survivor needs a proof of its own or a waiver, anything else fails
killed=0
waived=0
failed=0
to_prove=()
while read -r id status; do
  waiver=$(awk -F '\t' -v id="$id" '$1 == id { print $9 }' "$table")
  if [[ $status == killed ]]; then
    killed=$((killed + 1))
  elif [[ $status == survived && -f "$proofs/$id.eqy" ]]; then
    to_prove+=("$id")
  elif [[ $status == survived && -n $waiver ]]; then
    echo "$id waived: $waiver"
    waived=$((waived + 1))
  else
    echo "$id $status with no proof or waiver"
    failed=$((failed + 1))
  fi
done < <(sort "$results")

proved=0
if [[ ${#to_prove[@]} -gt 0 ]]; then
  EQUIV_BUILD="$build/equiv" bash dv/hj/mutants/equiv.sh "${to_prove[@]}"
  proved=$(grep -c ' proved equivalent$' "$build/equiv.results" || true)
  failed=$((failed + ${#to_prove[@]} - proved))
fi

echo "hj mutants: $killed killed, $proved proved equivalent, $waived waived, $failed failed"
[[ $failed -eq 0 ]]
