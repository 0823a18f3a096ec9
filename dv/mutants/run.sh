#!/usr/bin/env bash
# Apply each mutant of mutants.tsv to a copy of the tree and run its test.
# Usage: run.sh [unit ...]   (default: every unit named in MUTANT_UNITS or all rows)
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=$root/build/mutants
limit=${MUTANT_TIMEOUT:-1200}
mkdir -p "$work"
units=" ${*:-${MUTANT_UNITS:-}} "
results=$work/results.tsv
printf 'id\tunit\ttest\toutcome\n' > "$results"
survivors=0

while IFS=$'\t' read -r id unit file line kind old new test expected; do
  [ "$id" = id ] && continue
  if [ "$units" != "  " ] && [[ "$units" != *" $unit "* ]]; then
    continue
  fi
  if [[ "$expected" == waived* ]]; then
    printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$expected" >> "$results"
    continue
  fi
  if [ -z "$test" ]; then
    printf '%s\t%s\t-\tno test\n' "$id" "$unit" >> "$results"
    survivors=$((survivors + 1))
    continue
  fi
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$(echo "$current" | sed 's/^ *//')" != "$old" ]; then
    printf '%s\t%s\t%s\tline changed\n' "$id" "$unit" "$test" >> "$results"
    continue
  fi
  MUTANT_OLD="$old" MUTANT_NEW="$new" python3 - "$copy/$file" "$line" <<'PY'
import os, sys
path, number = sys.argv[1], int(sys.argv[2])
lines = open(path).read().split('\n')
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + os.environ['MUTANT_NEW']
open(path, 'w').write('\n'.join(lines))
PY
  timeout "$limit" make -C "$copy" "$test" BUILD=small SEED=11 > "$copy/run.log" 2>&1
  status=$?
  log=$(ls "$copy"/build/small/unit/*/sim.log "$copy"/build/small/tests/*/sim.log 2>/dev/null | head -n 1)
  if [ "$status" -eq 124 ]; then
    outcome="wall-clock time-out (not a kill)"
    survivors=$((survivors + 1))
  elif [ -z "$log" ]; then
    outcome="build error (not a kill, row to be removed)"
  elif grep -q '^PASS' "$log" && [ "$status" -eq 0 ]; then
    outcome="survived"
    survivors=$((survivors + 1))
  else
    outcome="killed"
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$outcome" >> "$results"
  echo "$id $unit $test: $outcome"
done < "$table"

column -t -s $'\t' "$results"
[ "$survivors" -eq 0 ]
