#!/usr/bin/env bash
set -u

sim=$1
build=$2
cases=$3
xfail=$4
out=$5

if [ ! -x "$sim" ] || [ ! -f "$cases" ] || [ ! -f "$xfail" ]; then
  echo "test-top: missing $sim, $cases or $xfail" >&2
  exit 1
fi
mkdir -p "$out"

passed=0
failed=0
expected=0
unexpected=0
total=0
while read -r name args; do
  case "$name" in '' | '#'*) continue ;; esac
  total=$((total + 1))
  reason=$(awk -v test="$name" -v build="$build" \
    '$1 == test && ($2 == build || $2 == "*") { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' "$xfail")
  log="$out/$name.log"
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout 900 "$sim" $args >"$log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  if [ $status -eq 0 ] && grep -q '^RESULT PASS$' "$log"; then
    if [ -n "$reason" ]; then
      echo "XPASS $name ($build, ${seconds}s): listed as known-failing ($reason) but passed"
      unexpected=$((unexpected + 1))
    else
      echo "PASS  $name ($build, ${seconds}s) $(grep -m1 '^lock cycle' "$log")"
      passed=$((passed + 1))
    fi
  else
    [ $status -eq 124 ] && echo "FAIL: time-out after 900 s" >>"$log"
    if [ -n "$reason" ]; then
      echo "XFAIL $name ($build, ${seconds}s, exit $status): $reason"
      expected=$((expected + 1))
    else
      echo "FAIL  $name ($build, ${seconds}s, exit $status), log $log"
      failed=$((failed + 1))
    fi
    grep -E '^FAIL|%Error' "$log" | head -5 | sed 's/^/      /'
  fi
done <"$cases"

echo "test-top $build: $total tests, $passed passed, $failed failed, $expected known-failing, $unexpected passed while listed as known-failing"
[ $total -gt 0 ] && [ $failed -eq 0 ]
