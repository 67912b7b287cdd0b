#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run the test list, tally passes and failures
# ============================================================================
# Usage: run_tests.sh BUILD_DIR [NAME_FILTER], TEST_LIST names another list,
# TEST_KINDS keeps only the tests of the given kinds
set -u
build=$1
filter=${2:-}
list=${TEST_LIST:-dv/tests/tests.txt}
kinds=${TEST_KINDS:-}
known=dv/tests/known_failing.txt
pass=0; fail=0; xfail=0; xpass=0
mkdir -p "$build/logs"

# Run every selected test, several at a time, then judge them in list order.
# Chassis tests start first because they are the longest.
jobs=${TEST_JOBS:-$(nproc)}
names=()
first=()
later=()
while read -r name kind target args; do
  case "$name" in ''|'#'*) continue ;; esac
  [ -n "$filter" ] && [[ "$name" != $filter ]] && continue
  [ -n "$kinds" ] && [[ " $kinds " != *" $kind "* ]] && continue
  names+=("$name")
  if [ "$kind" = chassis ] || [ "$kind" = chassis_small ]; then first+=("$name $kind $target $args")
  else later+=("$name $kind $target $args"); fi
done <"$list"
# Under make -j the tests draw their slots from make's own job pool. One test
# runs on the slot that make gave this script, and every further test holds a
# token from the pool until it ends.
pool=
fifo=$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<<"${MAKEFLAGS:-}")
if [ -n "$fifo" ]; then
  [ -p "$fifo" ] || { echo "job pool $fifo is missing"; exit 1; }
  exec {pool}<>"$fifo"
fi
own=

for entry in "${first[@]}" "${later[@]}"; do
  read -r name kind target args <<<"$entry"
  log="$build/logs/$name.log"

  # Wait for a free slot
  token=
  if [ -n "$pool" ]; then
    while :; do
      if [ -z "$own" ] || ! kill -0 "$own" 2>/dev/null; then token=own; break; fi
      IFS= read -r -N 1 -t 1 -u "$pool" token && break
    done
  else
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  fi

  (
    start=$(date +%s)
    case "$kind" in
      unit)    "$build/unit/$target/sim" +verilator+rand+reset+2 +verilator+seed+1 $args >"$log" 2>&1 ;;
      model)   "$build/model/sim" $args >"$log" 2>&1 ;;
      chassis) "$build/chassis/sim" +verilator+rand+reset+2 +verilator+seed+1 $args >"$log" 2>&1 ;;
      chassis_small) "$build/chassis_small/sim" +verilator+rand+reset+2 +verilator+seed+1 $args >"$log" 2>&1 ;;
      *)       echo "unknown kind $kind" >"$log"; false ;;
    esac
    rc=$?

    # Processor seconds of the test, from the shell's own account of its children
    times >"$log.times"
    cpu=$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, t, "m"); sub("s", "", t[2]); s += t[1] * 60 + t[2] } }
               END { printf "%.0f", s }' "$log.times")
    echo "$rc $(( $(date +%s) - start )) $cpu" >"$log.rc"
    [ -n "$pool" ] && [ "$token" != own ] && printf '%s' "$token" >&"$pool"
  ) &
  [ "$token" = own ] && own=$!
done
wait

for name in "${names[@]}"; do
  log="$build/logs/$name.log"
  read -r rc secs cpu <"$log.rc" || { rc=1; secs=0; cpu=0; }
  # A test passes only with exit 0 and a closing line that reports no failure
  last=$(grep -E '^[A-Za-z_0-9]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  ok=0
  if [ "$rc" -eq 0 ] && [ -n "$last" ] && echo "$last" | grep -qE ' 0 failed'; then ok=1; fi
  # A listed test fails as known only when it ran to its closing line, its
  # log shows every failure that line counts, and each matches the pattern
  # listed for it
  listed=0; pattern=
  while read -r known_name known_pattern; do
    [ "$known_name" = "$name" ] && { listed=1; pattern=$known_pattern; }
  done < <(grep -v '^#' "$known")
  known_fail=0
  if [ $listed -eq 1 ] && [ $ok -eq 0 ] && [ -n "$pattern" ] && [ -n "$last" ]; then
    counted=$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$last")
    shown=$(grep -cE '(^|[[:space:]])FAIL[[:space:]]' "$log")
    other=$(grep -E '(^|[[:space:]])FAIL[[:space:]]' "$log" | grep -cvE -- "$pattern")
    [ "$shown" -eq "$counted" ] && [ "$other" -eq 0 ] && known_fail=1
  fi
  if [ $listed -eq 1 ] && [ $ok -eq 1 ]; then xpass=$((xpass+1)); pass=$((pass+1)); echo "XPASS $name (${secs} s, ${cpu:-0} s CPU) $last, listed as failing: take it off the list"
  elif [ $known_fail -eq 1 ]; then xfail=$((xfail+1)); echo "XFAIL $name (${secs} s, ${cpu:-0} s CPU) known issue: $last"
  elif [ $ok -eq 1 ]; then pass=$((pass+1)); echo "PASS  $name (${secs} s, ${cpu:-0} s CPU) $last"
  else
    fail=$((fail+1)); echo "FAIL  $name (${secs} s, ${cpu:-0} s CPU) rc=$rc ${last:-no closing line}"
    [ $listed -eq 1 ] && echo "      listed for failures matching '$pattern', failed otherwise"
    tail -n 5 "$log" | sed 's/^/      /'
  fi
done

echo "known failures (listed in doc/known_issues.rst): $xfail failed, $xpass passed"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $((pass + xfail)) -gt 0 ]
