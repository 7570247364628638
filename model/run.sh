#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
build=$(realpath -m "${1:-build/model}")
mkdir -p "$build"

# check NAME MODEL EXPECT [SED-SCRIPT]
# EXPECT is pass or fail. The sed script plants a fault in a copy.
check() {
  local name=$1 model=$2 expect=$3 edit=${4:-}
  local src=$build/$name.m log=$build/$name.log
  if [[ -n $edit ]]; then
    sed "$edit" "$here/$model" > "$src"
    if cmp -s "$here/$model" "$src"; then
      echo "$name: planted fault did not change the model"; return 1
    fi
  else
    cp "$here/$model" "$src"
  fi
  rumur --output "$build/$name.c" "$src"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  local start=$SECONDS rc=0
  timeout 900 "$build/$name" > "$log" 2>&1 || rc=$?
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired in [0-9]+s' "$log" || true)
  echo "$name: ${states:-no summary}, $((SECONDS - start)) s wall"
  if [[ $rc -eq 124 ]]; then echo "$name: time-out"; return 1; fi
  if grep -q 'No error found' "$log" && [[ $rc -eq 0 ]]; then
    [[ $expect == pass ]] || { echo "$name: planted fault not caught"; return 1; }
  elif grep -Eq '[0-9]+ error\(s\) found' "$log"; then
    grep -m1 -E 'failed|Deadlock|deadlock' "$log" || true
    [[ $expect == fail ]] || { echo "$name: error, trace in $log"; return 1; }
  else
    echo "$name: no verdict, see $log"; return 1
  fi
}

check recovery recovery.m pass
check recovery_no_drain recovery.m fail \
  's/if nactive() = 3 & holdn > 0 then/if false then/'
check recovery_rollback_skips_drain recovery.m fail \
  '/rule "rollback restart"/,/endrule/s/restart_or_drain();/restart();/'
check recovery_held_passes_voted recovery.m fail \
  '/rule "held write leaves early"/,/==>/s/& !voted_in_flight()//'
check recovery_reset_drops_held recovery.m fail \
  '/rule "supervisor reset"/,/endrule/s/discard_uncommitted();/holdn := 0; undefine hold;/'
check recovery_left_out_kept recovery.m fail \
  '/procedure leave_out/,/^end;/s/    lane\[i\].mode := OFF;//'
check bank bank_pipeline.m pass
check bank_no_forward bank_pipeline.m fail \
  's/if pipe\[b\]\[s\].e.row = r \& pipe\[b\]\[s\].e.kind != REPLAY then/if false then/'
check bank_two_log_starts bank_pipeline.m fail \
  's/issue := !port_busy \& (!logged(e) | logged_starts = 0);/issue := !port_busy;/'
check bank_partial_write_on_ue bank_pipeline.m fail \
  's/    return !e.ue \& !e.upset;/    return !e.upset;/'
check bank_dropped_row_untainted bank_pipeline.m fail \
  's/^            pipe\[b\]\[s\].e.upset := true;$//'
echo "model checks passed"
