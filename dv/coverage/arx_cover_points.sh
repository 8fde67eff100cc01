#!/usr/bin/env bash
set -u

points=$1
cases=$2
logs=$3

if [ ! -f "$points" ] || [ ! -f "$cases" ] || [ ! -d "$logs" ]; then
  echo "cover points: missing $points, $cases or $logs" >&2
  exit 1
fi

hit=0
missed=0
total=0
# the pattern sits between the first and the last bar, so it may hold bars of its own
trim() { sed 's/^ *//; s/ *$//' <<<"$1"; }
while IFS= read -r line; do
  case "$line" in '' | '#'*) continue ;; esac
  test=$(trim "${line%%|*}")
  rest=${line#*|}
  point=$(trim "${rest##*|}")
  pattern=$(trim "${rest%|*}")
  if [ "$rest" = "$line" ] || [ "${rest%|*}" = "$rest" ] || [ -z "$test" ] || [ -z "$pattern" ] \
    || [ -z "$point" ]; then
    echo "cover points: line not understood in $points: $line" >&2
    exit 1
  fi
  total=$((total + 1))
  log="$logs/$test.log"
  if ! grep -q "^$test[[:space:]]" "$cases"; then
    echo "MISS  $point ($test is not a case of $cases)"
    missed=$((missed + 1))
  elif [ ! -f "$log" ]; then
    echo "MISS  $point ($test left no log)"
    missed=$((missed + 1))
  elif grep -q '^RESULT PASS$' "$log" && grep -Eq "$pattern" "$log"; then
    echo "HIT   $point ($test: $(grep -Em1 "$pattern" "$log" | cut -c1-100))"
    hit=$((hit + 1))
  else
    echo "MISS  $point ($test: no passing line matches '$pattern')"
    missed=$((missed + 1))
  fi
done <"$points"

echo "cover points: $total in the test plan, $hit hit, $missed missed"
[ "$total" -gt 0 ] && [ "$missed" -eq 0 ]
