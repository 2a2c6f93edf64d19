#!/usr/bin/env bash
# Builds and runs the rumur models. Each row is one run: model, name, constant
# overrides, and the expected outcome (pass, or a message the verifier must print).
set -u

here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-$here/../../build/murphi}"
limit="${MODEL_TIME_LIMIT:-300}"
filter="${1:-}"             # optional run-name pattern
mkdir -p "$build"

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL: $tool not found (apt-get install rumur)"
    exit 1
  fi
done

# model|run name|overrides (NAME=value,...)|rumur options|expected
runs=(
  "rfa_msg|msg||--deadlock-detection stuck|pass"
  "rfa_msg|msg_dup|SPARE_RESENDS=1,AGENT_ON=false|--deadlock-detection off|pass"
  "rfa_msg|mc1_wb_discard|FIX_WB_DISCARD=false|--deadlock-detection stuck|latest value kept at quiescence"
  "rfa_msg|mc2_wb_ack_hold|FIX_WB_ACK_HOLD=false|--deadlock-detection stuck|deadlock"
  "rfa_msg|mc3_req_order|FIX_REQ_ORDER=false,SPARE_RESENDS=1,AGENT_ON=false|--deadlock-detection off|second response differs from the first"
  "rfa_msg|mc4_msg_timeout_pin|FIX_TIMEOUT_PIN=false|--deadlock-detection stuck|GRANT without a waiting miss buffer"
  "rfa_pipe|pipe_1way|NUM_WAY=1|--deadlock-detection off|pass"
  "rfa_pipe|pipe_2way|HIDE_VICTIM_COVER=true,MAX_TIMEOUT=0|--deadlock-detection off|pass"
  "rfa_pipe|pipe_1way_mb2|NUM_WAY=1,NUM_MB=2,WB_ACK_LATE=true,MAX_REQ=3|--deadlock-detection off|pass"
  "rfa_pipe|pipe_2way_3line|NUM_LINE=3,MAX_REQ=3,MAX_TIMEOUT=0,HIDE_RECORD_VETO_COVER=true|--deadlock-detection off|pass"
  "rfa_pipe|mc5_alloc_bypass|FIX_ALLOC_BYPASS=false,NUM_WAY=1|--deadlock-detection off|one chain per line"
  "rfa_pipe|mc6_commit_bypass|FIX_COMMIT_BYPASS=false,NUM_WAY=1|--deadlock-detection off|sequence executed twice"
  "rfa_pipe|mc7_record_veto|FIX_RECORD_VETO=false,NUM_WAY=1|--deadlock-detection off|two chains on one way"
  "rfa_pipe|mc8_forward|FIX_FORWARD=false,NUM_WAY=1|--deadlock-detection off|write differs from the serial replay"
  "rfa_pipe|mc9_pipe_timeout_pin|FIX_TIMEOUT_PIN=false,NUM_WAY=1|--deadlock-detection off|fill into a way reserved for another line"
  "rfa_pipe|mc10_snoop_pin|FIX_SNOOP_PIN=false,NUM_WAY=1|--deadlock-detection off|read-out of a line not held"
  "rfa_pipe|mc11_miss_skip|FIX_MISS_SKIP_BLOCKED=false,NUM_WAY=1|--deadlock-detection off|liveness property"
  "rfa_pipe|mc13_read_pin|FIX_READ_PIN=false,NUM_WAY=1|--deadlock-detection off|liveness property"
  "rfa_pipe|mc14_link_behind|FIX_LINK_BEHIND=false,NUM_WAY=1|--deadlock-detection off|one chain per line"
  "rfa_pipe|mc15_merge_correction|FIX_MERGE_CORRECTION=false,NUM_WAY=1|--deadlock-detection off|sequence executed twice"
  "rfa_pipe|mc16_end_guard|FIX_END_GUARD=false,NUM_WAY=1|--deadlock-detection off|join of a released chain"
  "rfa_pipe|mc17_record_update|FIX_RECORD_UPDATE=false,NUM_WAY=1|--deadlock-detection off|more operations after the snoop than the hold count"
  "rfa_pipe|mc18_record_pin|FIX_RECORD_PIN=false,NUM_WAY=1|--deadlock-detection off|more operations after the snoop than the hold count"
  "rfa_pipe|mc19_i3_events|FIX_I3_EVENTS=false,NUM_WAY=1|--deadlock-detection off|two chains on one way"
  "rfa_pipe|mc20_snoop_veto|FIX_SNOOP_VETO=false,NUM_WAY=1|--deadlock-detection off|read-out of a line not held"
  "rfa_pipe|mc21_ack_gap|FIX_ACK_GAP=false,HIDE_VICTIM_COVER=true,MAX_TIMEOUT=0|--deadlock-detection off|acknowledge of a chain that needs no line"
  "rfa_pipe|mc22_miss_new|FIX_MISS_NEW=false,NUM_WAY=1,NUM_MB=2,WB_ACK_LATE=true|--deadlock-detection off|acquire of a line whose writeback is outstanding"
  "rfa_pipe|mc23_wait_carry|FIX_WAIT_CARRY=false,NUM_WAY=1|--deadlock-detection off|more operations after the snoop than the hold count"
  "rfa_pipe|mc24_end_restart|FIX_END_RESTART=false,NUM_WAY=1|--deadlock-detection off|join of a released chain"
  "rfa_pipe|mc25_take_veto|FIX_TAKE_VETO=false,NUM_LINE=3,MAX_REQ=3,MAX_TIMEOUT=0|--deadlock-detection off|read-out of a line not held"
)

status=0
printf '%-28s %-8s %12s %10s  %s\n' run result states seconds note
for row in "${runs[@]}"; do
  IFS='|' read -r model name overrides options expected <<<"$row"
  if [ -n "$filter" ] && [[ "$name" != *$filter* ]]; then
    continue
  fi
  src="$here/$model.m"
  out="$build/$name"
  cp "$src" "$out.m"

  # constant overrides
  if [ -n "$overrides" ]; then
    IFS=',' read -r -a pairs <<<"$overrides"
    for pair in "${pairs[@]}"; do
      key="${pair%%=*}"
      value="${pair#*=}"
      if ! grep -q "^  $key : " "$out.m"; then
        echo "FAIL: $name: constant $key not in $model.m"
        status=1
        continue 2
      fi
      sed -i "s/^\(  $key : \)[^;]*;/\1$value;/" "$out.m"
    done
  fi

  # shellcheck disable=SC2086
  if ! rumur --threads 1 --pack-state off --quiet $options --output "$out.c" "$out.m" >"$out.gen.log" 2>&1; then
    echo "FAIL: $name: rumur could not generate the verifier (see $out.gen.log)"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$out" "$out.c" -lpthread >"$out.cc.log" 2>&1; then
    echo "FAIL: $name: verifier did not compile (see $out.cc.log)"
    status=1
    continue
  fi

  start=$(date +%s.%N)
  timeout "$limit" "$out" >"$out.log" 2>&1
  rc=$?
  end=$(date +%s.%N)
  wall=$(awk -v a="$start" -v b="$end" 'BEGIN { printf "%.1f", b - a }')
  states=$(sed -n 's/^[[:space:]]*\([0-9]\+\) states, .*/\1/p' "$out.log" | tail -n 1)
  [ -z "$states" ] && states="-"

  if [ "$rc" -eq 124 ]; then
    result=FAIL
    note="timed out after ${limit}s"
  elif [ "$expected" = pass ]; then
    if [ "$rc" -eq 0 ] && grep -q "No error found" "$out.log"; then
      result=pass
      note="no property violated"
    else
      result=FAIL
      note="$(grep -m1 -A2 'error trace for\|violated\|not hit' "$out.log" | tr -s ' \t\n' ' ')"
    fi
  else
    if [ "$rc" -ne 0 ] && grep -q "$expected" "$out.log"; then
      result=pass
      note="counterexample found: $expected"
    else
      result=FAIL
      note="expected counterexample not found: $expected"
    fi
  fi
  [ "$result" = pass ] || status=1
  printf '%-28s %-8s %12s %10s  %s\n' "$name" "$result" "$states" "$wall" "$note"
done

exit $status
