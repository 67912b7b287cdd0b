#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run the test list, tally passes and failures
# ============================================================================
# Usage: run_tests.sh BUILD_DIR [NAME_FILTER], TEST_LIST names another list
set -u
build=$1
filter=${2:-}
list=${TEST_LIST:-dv/tests/tests.txt}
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
  names+=("$name")
  if [ "$kind" = chassis ] || [ "$kind" = chassis_small ]; then first+=("$name $kind $target $args")
  else later+=("$name $kind $target $args"); fi
done <"$list"
for entry in "${first[@]}" "${later[@]}"; do
  read -r name kind target args <<<"$entry"
  log="$build/logs/$name.log"
  (
    start=$(date +%s)
    case "$kind" in
      unit)    "$build/unit/$target/sim" +verilator+rand+reset+2 +verilator+seed+1 $args >"$log" 2>&1 ;;
      model)   "$build/model/sim" $args >"$log" 2>&1 ;;
      chassis) "$build/chassis/sim" +verilator+rand+reset+2 +verilator+seed+1 $args >"$log" 2>&1 ;;
      chassis_small) "$build/chassis_small/sim" +verilator+rand+reset+2 +verilator+seed+1 $args >"$log" 2>&1 ;;
      *)       echo "unknown kind $kind" >"$log"; false ;;
    esac
    echo "$? $(( $(date +%s) - start ))" >"$log.rc"
  ) &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait

for name in "${names[@]}"; do
  log="$build/logs/$name.log"
  read -r rc secs <"$log.rc" || { rc=1; secs=0; }
  # A test passes only with exit 0 and a closing line that reports no failure
  last=$(grep -E '^[A-Za-z_0-9]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  ok=0
  if [ "$rc" -eq 0 ] && [ -n "$last" ] && echo "$last" | grep -qE ' 0 failed'; then ok=1; fi
  if grep -qx "$name" <(grep -v '^#' "$known" | awk '{print $1}'); then
    if [ $ok -eq 1 ]; then xpass=$((xpass+1)); pass=$((pass+1)); echo "XPASS $name (${secs}s) $last, listed as failing: take it off the list"
    else xfail=$((xfail+1)); echo "XFAIL $name (${secs}s) known issue: ${last:-no closing line, rc=$rc}"; fi
  elif [ $ok -eq 1 ]; then pass=$((pass+1)); echo "PASS  $name (${secs}s) $last"
  else fail=$((fail+1)); echo "FAIL  $name (${secs}s) rc=$rc ${last:-no closing line}"; tail -n 5 "$log" | sed 's/^/      /'
  fi
done

echo "known failures (listed in doc/known_issues.rst): $xfail failed, $xpass passed"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $((pass + xfail)) -gt 0 ]
