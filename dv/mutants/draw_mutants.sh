#!/usr/bin/env bash
# Draws one-line RTL faults into the mutant table. Later draws only add rows.
set -euo pipefail
cd "$(dirname "$0")/../.."

seed_name=${1:?seed name}
count=${2:-30}
# Files drawn from, all units by default
files=${3:-rtl/units/*.v}
table=dv/mutants/mutants.tsv
work=build/mutants
mkdir -p "$work"

python3 dv/mutants/mutant_ops.py $files > "$work/lines.tsv"
# Lines already in the table are not drawn again
if [ -f "$table" ]; then
  awk -F'\t' 'NR == FNR { if ($1 ~ /^M[0-9]/) drawn[$3 FS $4] = 1; next } !(($2 FS $3) in drawn)' \
    "$table" "$work/lines.tsv" > "$work/candidates.tsv"
else
  cp "$work/lines.tsv" "$work/candidates.tsv"
fi
seed_file="$work/seed.$seed_name"
head -c 65536 < <(yes "$seed_name") > "$seed_file"

if [ ! -f "$table" ]; then
  echo "# Deliberate test bugs: each row is a one-line fault that is applied to a copy of the RTL, never to the product, to show that the named test catches it." > "$table"
  printf 'id\tclass\tfile\tline\tunit\told\tnew\ttest\n' >> "$table"
fi
next=$(( $(grep -cv '^#' "$table") ))
for class in control data; do
  grep "^$class"$'\t' "$work/candidates.tsv" | shuf -n $(( count / 2 )) --random-source="$seed_file"
done | sort -t$'\t' -k2,2 -k3,3n | while IFS=$'\t' read -r class file line unit old new; do
  test=$(python3 -c "import sys; sys.path.insert(0, 'dv/mutants'); import mutant_ops; print(mutant_ops.UNIT_TESTS['$unit'])")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$class" "$file" "$line" "$unit" "$old" "$new" "$test" >> "$table"
  next=$(( next + 1 ))
done
echo "table: $table, $(( $(grep -cv '^#' "$table") - 1 )) rows"
