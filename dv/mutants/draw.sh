#!/usr/bin/env bash
# Draws planted-fault lines of one unit: draw.sh UNIT COUNT SEED FIRST_ID [FILE...]
# MUTANT_TEST names the make target of the test that runs each fault, unit-UNIT by default
set -euo pipefail
unit=$1
count=$2
seed=$3
first_id=$4
shift 4
files=("$@")
if [[ ${#files[@]} -eq 0 ]]; then
  files=(rtl/fx_"$unit"*.sv)
fi
here=$(dirname "$0")
operators="$here/operators.tsv"
tab=$'\t'
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Candidate lines: RTL statements holding one of the operators
for file in "${files[@]}"; do
  awk -v file="$file" -v ops="$operators" '
    BEGIN { while ((getline line < ops) > 0) { split(line, pair, "\t"); old[++n] = pair[1] } }
    /^[ \t]*\/\// { next }
    /assert|cover|\$error|\$fatal|localparam|parameter|typedef/ { next }
    { for (i = 1; i <= n; i++) if (index($0, old[i]) > 0) { print file "\t" FNR; next } }
  ' "$file"
done > "$work/all"

# Control lines steer state, handshakes or branches, the rest move data
while IFS="$tab" read -r file line; do
  text=$(sed -n "${line}p" "$file")
  if [[ $text =~ if\ \(|valid|ready|state|grant|busy|full|empty|stall|halt|case ]]; then
    echo "$file${tab}$line${tab}control"
  else
    echo "$file${tab}$line${tab}data"
  fi
done < "$work/all" > "$work/classed"

control=$((count / 2 + count % 2))
data=$((count / 2))
{
  grep "${tab}control$" "$work/classed" | shuf -n "$control" --random-source=<(yes "$seed") || true
  grep "${tab}data$" "$work/classed" | shuf -n "$data" --random-source=<(yes "$seed") || true
} > "$work/drawn"

# One fault per line, the first operator of the fixed list that applies
id=$first_id
while IFS="$tab" read -r file line class; do
  text=$(sed -n "${line}p" "$file")
  fault=$(awk -v text="$text" 'BEGIN { FS = "\t" } index(text, $1) > 0 { print $1 "\t" $2; exit }' "$operators")
  old=${fault%%"$tab"*}
  new=${fault#*"$tab"}
  trimmed=$(echo "$text" | sed 's/^ *//')
  mutated=${trimmed/"$old"/"$new"}
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$file" "$line" "$trimmed" "$mutated" "${MUTANT_TEST:-unit-$unit}"
  id=$((id + 1))
done < "$work/drawn"
