#!/usr/bin/env bash
# Runs the equivalence proofs of surviving faults: equiv.sh [ID...], all proofs by default
set -uo pipefail
table=${MUTANT_TABLE:-dv/hj/mutants.tsv}
build=${EQUIV_BUILD:-build/hj/mutants/equiv}
here=dv/hj/mutants/equiv
jobs=${EQUIV_JOBS:-3}

ids=("$@")
if [[ ${#ids[@]} -eq 0 ]]; then
  for config in "$here"/M*.eqy; do
    ids+=("$(basename "$config" .eqy)")
  done
fi
if [[ ${#ids[@]} -eq 0 ]]; then
  echo "no equivalence proofs found in $here"
  exit 1
fi

prove_one() {
  local id=$1
  local dir="$build/$id"
  local config="$here/$id.eqy"
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate" "$dir/stubs"
  if [[ ! -f "$config" ]]; then
    echo "$id has no proof"
    return 1
  fi

  local row
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
  if [[ -z "$row" ]]; then
    echo "$id is not in $table"
    return 1
  fi
  local file line old new
  file=$(cut -f4 <<< "$row")
  line=$(cut -f5 <<< "$row")
  old=$(cut -f6 <<< "$row")
  new=$(cut -f7 <<< "$row")

  # Gold and gate trees, the fault planted in the gate copy
  cp -r rtl "$dir/gold/"
  cp -r rtl "$dir/gate/"
  cp -r "$here" "$dir/equiv"
  local found
  found=$(awk -v old="$old" -v want="$line" '
    { text = $0; sub(/^ */, "", text) }
    text == old { distance = FNR - want; if (distance < 0) distance = -distance; print distance "\t" FNR }
  ' "$dir/gate/$file" | sort -n | head -1 | cut -f2)
  if [[ -z "$found" ]]; then
    echo "$id line gone"
    return 1
  fi
  local indent
  indent=$(sed -n "${found}p" "$dir/gate/$file" | sed 's/[^ ].*//')
  awk -v n="$found" -v text="$indent$new" 'FNR == n { print text; next } { print }' \
    "$dir/gate/$file" > "$dir/gate/$file.new"
  mv "$dir/gate/$file.new" "$dir/gate/$file"
  if cmp -s "$dir/gold/$file" "$dir/gate/$file"; then
    echo "$id fault not applied"
    return 1
  fi

  # Port-only copies of the hash-join modules, for the parts a proof leaves out
  local source
  for source in rtl/hj/fx_hj_*.sv; do
    awk '/^module/ { print "(* blackbox *)"; keep = 1 } keep { print } keep && /^\);/ { print "endmodule"; exit }' \
      "$source" > "$dir/stubs/$(basename "$source")"
  done

  (cd "$dir" && timeout 2400 eqy -f -j 2 -d work "equiv/$id.eqy" > eqy.log 2>&1)
  local status=$?
  if [[ $status -eq 0 ]] && grep -q "DONE (PASS" "$dir/eqy.log" &&
     grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
    echo "$id proved equivalent"
    return 0
  fi
  echo "$id not proved (see $dir/eqy.log)"
  return 1
}
export -f prove_one
export table build here

printf '%s\0' "${ids[@]}" | xargs -0 -n 1 -P "$jobs" bash -c 'prove_one "$1"' _ > "$build.results" 2>&1
sort "$build.results"
proved=$(grep -c ' proved equivalent$' "$build.results" || true)
echo "equivalence: $proved of ${#ids[@]} proved"
[[ $proved -eq ${#ids[@]} ]]
