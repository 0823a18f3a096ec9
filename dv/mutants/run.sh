#!/usr/bin/env bash
# Run the mutants of mutants.tsv, each on its own copy of the tree, against the test in its row.
# Usage: run.sh [unit ...]   Only rows of the named units run, all rows without arguments.
# MUTANT_IDS, if set, limits the run to the listed rows.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=$root/build/mutants
jobs=${MUTANT_JOBS:-4}
mkdir -p "$work"
units=" $* "

run_one() {
  [ "$#" -eq 8 ] && [ -n "$2" ] && [ -n "$8" ] || return 0
  local rank=$1 id=$2 unit=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git -C "$root" archive HEAD | tar -x -C "$copy"

  # The row's line number may have moved, so the old text is looked up when it no longer matches
  local target
  target=$(MUTANT_OLD="$old" python3 - "$copy/$file" "$line" <<'PY'
import os, sys
path, number = sys.argv[1], int(sys.argv[2])
old = os.environ['MUTANT_OLD']
lines = open(path).read().split('\n')
if number <= len(lines) and lines[number - 1].strip() == old:
    print(number)
else:
    hits = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    print(hits[0] if len(hits) == 1 else 0)
PY
)
  if [ "$target" = 0 ]; then
    echo "$id $unit $test line gone"
    return
  fi
  MUTANT_NEW="$new" python3 - "$copy/$file" "$target" <<'PY'
import os, sys
path, number = sys.argv[1], int(sys.argv[2])
lines = open(path).read().split('\n')
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + os.environ['MUTANT_NEW']
open(path, 'w').write('\n'.join(lines))
PY
  # The first row of a test fills the compiler cache, and the other rows of that test wait for it
  # rather than compile the same testbench at the same time
  local lock=-s
  [ "$rank" -eq 0 ] && lock=-x
  flock "$lock" "$work/$test.lock" timeout "${MUTANT_TIMEOUT:-1800}" make -C "$copy" "$test" \
    BUILD=small SEED=11 JOBS=2 > "$copy/run.log" 2>&1
  local status=$?
  local log
  log=$(ls "$copy"/build/small/unit/*/sim.log "$copy"/build/small/tests/*/sim.log 2>/dev/null \
    | head -n 1)
  if [ "$status" -eq 124 ]; then
    echo "$id $unit $test wall-clock time-out"
  elif [ -z "$log" ]; then
    echo "$id $unit $test build error"
  elif [ "$status" -eq 0 ] && grep -q '^PASS' "$log"; then
    echo "$id $unit $test survived"
  else
    echo "$id $unit $test killed"
  fi
}
export -f run_one
export work root
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}

# Rows run one of each test first and the top-level rows last, so that the top-level copies find
# the top-level testbench's objects in the compiler cache, filled by make test
grep -v -e "^#" -e "^id	" "$table" | while IFS=$'\t' read -r id unit file line kind old new test result; do
  if [ "$units" != "  " ] && [[ "$units" != *" $unit "* ]]; then
    continue
  fi
  if [ -n "${MUTANT_IDS:-}" ] && [[ " $MUTANT_IDS " != *" $id "* ]]; then
    continue
  fi
  if [[ "$result" == waived* ]]; then
    echo "$id $unit $test waived" >&2
    continue
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done \
  | awk -F'\t' '{ print ($7 ~ /^top-/) "\t" seen[$7]++ "\t" $0 }' | sort -s -n -k1,1 -k2,2 | cut -f2- \
  | tr '\t\n' '\0\0' | xargs -0 -n 8 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$work/results.txt"

# Anything but a kill fails the run, a build error or a vanished line means the row must go.
# Rows whose result says "known survivor" are listed known issues and only reported.
known=$(grep -v -e "^#" -e "^id	" "$table" | awk -F'\t' '$9 ~ /^known survivor/ {print $1}')
status=0
while read -r id rest; do
  [ -n "$id" ] || continue
  case "$rest" in
    *" killed") ;;
    *)
      if [[ " $(echo $known) " == *" $id "* ]]; then
        echo "KNOWN ISSUE $id $rest"
      else
        echo "FAIL $id $rest"
        status=1
      fi
      ;;
  esac
done < "$work/results.txt"
exit "$status"
