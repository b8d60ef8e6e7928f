#!/usr/bin/env bash
# usage: dv/scripts/mutants/run.sh ID
# exit 0 when the mutant is killed, 1 when it survives or nothing decides, 2 when it cannot be applied
set -euo pipefail
cd "$(dirname "$0")/../../.."

id=${1:?mutant id}
table=dv/mutants/table.tsv
row=$(awk -F'\t' -v id="$id" 'NR > 2 && $1 == id' "$table")
if [ -z "$row" ]; then
  echo "mutant $id: no such row in $table"
  exit 2
fi
IFS=$'\t' read -r _ file line old new test <<<"$row"
if [ -z "${test:-}" ]; then
  echo "mutant $id: no catching test assigned"
  exit 2
fi

# a fresh copy, so the design itself is never touched
work=build/mutants/$id
rm -rf "$work"
mkdir -p "$work/tree"
tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$work/tree"

# a line that has moved since the draw is found again by its text, at the nearest place
export MUTANT_OLD=$old
if ! awk -v n="$line" 'NR == n { t = $0; sub(/^ +/, "", t); sub(/ +$/, "", t); exit t != ENVIRON["MUTANT_OLD"] }' "$file"; then
  moved=$(awk -v n="$line" '{ t = $0; sub(/^ +/, "", t); sub(/ +$/, "", t) }
    t == ENVIRON["MUTANT_OLD"] { d = NR - n; if (d < 0) d = -d; if (best == "" || d < best) { best = d; at = NR } }
    END { if (at != "") print at }' "$file")
  if [ -n "$moved" ]; then line=$moved; fi
fi
export MUTANT_LINE=$line MUTANT_NEW=$new
if ! awk 'NR == ENVIRON["MUTANT_LINE"] {
            indent = $0; sub(/[^ ].*$/, "", indent)
            text = $0; sub(/^ +/, "", text); sub(/ +$/, "", text)
            if (text != ENVIRON["MUTANT_OLD"]) exit 1
            $0 = indent ENVIRON["MUTANT_NEW"]; found = 1
          }
          { print }
          END { if (!found) exit 1 }' "$file" > "$work/mutated.sv"; then
  echo "mutant $id: $file:$line no longer reads as drawn"
  exit 2
fi
cp "$work/mutated.sv" "$work/tree/$file"

(cd "$work/tree" && make test TEST_FILTER="$test") > "$work/run.log" 2>&1 || true

# a build error or a wall-clock time-out decides nothing; a failing check or the cycle watchdog kills
status=$(cat "$work/tree/build/test/$test.status" 2>/dev/null || echo "did not run")
build_error=$(make -s --no-print-directory print-SIM_BUILD_ERROR_PATTERN)
case "$status" in
  pass) result=survived ;;
  time-out*) result="no kill, wall-clock time-out" ;;
  "did not run") result="no kill, the test did not run" ;;
  *)
    if grep -q -E "$build_error" "$work/tree/build/test/$test.log"; then
      result="no kill, build error"
    else
      result=killed
    fi
    ;;
esac
echo "mutant $id $file:$line against $test: $result"
[ "$result" = killed ]
