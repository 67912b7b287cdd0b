#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the Murphi protocol models with rumur
# ============================================================================
set -euo pipefail
out=${1:-build/murphi}
mkdir -p "$out"
command -v rumur >/dev/null || { echo "rumur missing (apt-get install rumur)"; exit 1; }
status=0
for model in mqv_fabric mqv_staging mqv_restart mqv_lend mqv_report; do
  rumur "dv/murphi/$model.m" --output "$out/$model.c"
  cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread
  start=$(date +%s)
  if timeout 300 "$out/$model" >"$out/$model.log" 2>&1; then
    echo "$model: pass ($(( $(date +%s) - start )) s), $(grep -m1 -E 'states, .* rules fired' "$out/$model.log")"
  else
    echo "$model: FAIL or past five minutes, see $out/$model.log"; status=1
  fi
done
exit $status
