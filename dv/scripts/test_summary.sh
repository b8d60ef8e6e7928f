#!/usr/bin/env bash
# usage: dv/scripts/test_summary.sh TEST_DIR KNOWN_FAILURES KNOWN_STATUS 'DECLARED TESTS' TEST...
# prints PASS, KNOWN or FAIL for each TEST, then the counts; exits 1 on any FAIL
set -uo pipefail

test_dir=$1
known_file=$2
known_status=$3
declared=" $4 "
shift 4

passed=0
failed=0
known=0
declare -A excused reason

# test, failure pattern and reason, separated by single tabs
if [ -f "$known_file" ]; then
  number=0
  while IFS= read -r line || [ -n "$line" ]; do
    number=$((number + 1))
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    tabs=${line//[^$'\t']/}
    name=${line%%$'\t'*}
    rest=${line#*$'\t'}
    pattern=${rest%%$'\t'*}
    why=${rest#*$'\t'}
    problem=
    if [ ${#tabs} -ne 2 ]; then
      problem="needs a test, a failure pattern and a reason, separated by single tabs"
    elif [[ ! $name =~ ^[A-Za-z0-9_.-]+$ ]] || [ -z "$pattern" ] || [[ ! $why =~ [^[:space:]] ]]; then
      problem="has an empty field or a test name with spaces"
    elif [[ $pattern =~ ^[[:space:]]|[[:space:]]$ ]]; then
      problem="has a pattern that begins or ends with a space"
    elif [[ $declared != *" $name "* ]]; then
      problem="names $name, which is not a declared test"
    elif [ -n "${excused[$name]+set}" ]; then
      problem="lists $name a second time"
    else
      grep -q -E -e "$pattern" /dev/null 2> /dev/null
      if [ $? -eq 2 ]; then problem="has a pattern that is not an extended regular expression"; fi
    fi
    if [ -n "$problem" ]; then
      echo "FAIL    $known_file line $number $problem"
      failed=$((failed + 1))
      continue
    fi
    excused[$name]=$pattern
    reason[$name]=$why
  done < "$known_file"
fi

# what shows that a failed run is not its entry's failure, or nothing
unexcused() {
  local name=$1 status=$2 lines=$test_dir/$1.failures first
  if [[ ! $status =~ $known_status ]]; then
    echo "the run did not end on a failure verdict"
  elif [ ! -s "$lines" ]; then
    echo "the log has no failure line"
  else
    first=$(grep -m 1 -v -E -e "${excused[$name]}" "$lines")
    if [ -n "$first" ]; then echo "the log has \"$first\""; fi
  fi
}

[ $# -gt 0 ] || { echo "no tests declared"; failed=$((failed + 1)); }
for name in "$@"; do
  status=$(cat "$test_dir/$name.status" 2>/dev/null || echo "did not run")
  log=$test_dir/$name.log
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    if [ -n "${excused[$name]+set}" ]; then echo "PASS    $name (listed as a known failure)"
    else echo "PASS    $name"; fi
  elif [ -z "${excused[$name]+set}" ]; then
    failed=$((failed + 1))
    echo "FAIL    $name: $status, log $log"
  else
    other=$(unexcused "$name" "$status")
    if [ -z "$other" ]; then
      known=$((known + 1))
      echo "KNOWN   $name: $status; known failure: ${reason[$name]}"
    else
      failed=$((failed + 1))
      echo "FAIL    $name: $status, log $log; not its known failure, as $other"
    fi
  fi
done

echo "$known known failures"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
