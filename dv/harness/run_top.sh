#!/usr/bin/env bash
set -u

sim=$1
build=$2
cases=$3
xfail=$4
out=$5
jobs=${6:-$(nproc)}
limit=${7:-900}

if [ ! -x "$sim" ] || [ ! -f "$cases" ] || [ ! -f "$xfail" ]; then
  echo "test-top: missing $sim, $cases or $xfail" >&2
  exit 1
fi
case "$jobs$limit" in
  *[!0-9]* | '')
    echo "test-top: job count '$jobs' and time-out '$limit' must be whole numbers" >&2
    exit 1
    ;;
esac
[ "$jobs" -ge 1 ] || jobs=1
mkdir -p "$out"

names=()
declare -A options=()
while read -r name args; do
  case "$name" in '' | '#'*) continue ;; esac
  if [ -n "${options[$name]+set}" ]; then
    echo "test-top: $name appears twice in $cases" >&2
    exit 1
  fi
  names+=("$name")
  options[$name]=$args
done <"$cases"

# one test, its verdict written beside its log
run_one() {
  local name=$1 log="$out/$1.log" verdict="$out/$1.verdict" reason start status seconds
  reason=$(awk -v test="$name" -v build="$build" \
    '$1 == test && ($2 == build || $2 == "*") { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' "$xfail")
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout --kill-after=30 "$limit" "$sim" ${options[$name]} >"$log" 2>&1 &
  # timeout runs in its own process group, so an interrupt has to be passed on by hand
  trap 'kill $! 2>/dev/null; exit 130' INT TERM
  wait $!
  status=$?
  seconds=$(($(date +%s) - start))
  if [ $status -eq 0 ] && grep -q '^RESULT PASS$' "$log"; then
    if [ -n "$reason" ]; then
      echo "XPASS $name ($build, ${seconds}s): listed as known-failing ($reason) but passed"
    else
      echo "PASS  $name ($build, ${seconds}s) $(grep -m1 '^lock cycle' "$log")"
    fi >"$verdict"
    return
  fi
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "FAIL: time-out after $limit s" >>"$log"
  fi
  {
    if [ -n "$reason" ]; then
      echo "XFAIL $name ($build, ${seconds}s, exit $status): $reason"
    else
      echo "FAIL  $name ($build, ${seconds}s, exit $status), log $log"
    fi
    grep -E '^FAIL|%Error' "$log" | head -5 | sed 's/^/      /'
  } >"$verdict"
}

trap 'kill $(jobs -p) 2>/dev/null; exit 130' INT TERM
running=0
for name in "${names[@]}"; do
  rm -f "$out/$name.verdict"
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_one "$name" &
  running=$((running + 1))
done
wait

passed=0
failed=0
expected=0
unexpected=0
total=${#names[@]}
while read -r name; do
  verdict="$out/$name.verdict"
  if [ ! -s "$verdict" ]; then
    echo "FAIL  $name ($build): no verdict, log $out/$name.log"
    failed=$((failed + 1))
    continue
  fi
  cat "$verdict"
  case "$(head -c 5 "$verdict")" in
    'PASS ') passed=$((passed + 1)) ;;
    'XPASS') unexpected=$((unexpected + 1)) ;;
    'XFAIL') expected=$((expected + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < <(printf '%s\n' "${names[@]}" | LC_ALL=C sort)

echo "test-top $build: $total tests, $passed passed, $failed failed, $expected known-failing, $unexpected passed while listed as known-failing"
[ $total -gt 0 ] && [ $failed -eq 0 ]
