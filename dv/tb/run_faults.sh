#!/usr/bin/env bash
# Stuck-at lane faults: re-pairing on a paired build, the fatal fault on a dedicated one

set -u

usage="usage: run_faults.sh repair|fatal|div-repair|div-fatal HARNESS PROGRAM.elf"
kind=${1:?$usage}
harness=${2:?$usage}
elf=${3:?$usage}
seed=${SEED:-1}
name=$(basename "$elf" .elf)
failed=0
runs=0

# Read a field of the harness summary line
field() {
  sed -n "s/^harness: .*\b$1=\([0-9]*\).*/\1/p" "$2" | tail -1
}

# Whether a pair was marked after fetch started
marked() {
  awk '/^harness: fetch enabled/ { on = 1 } on && /^tb_faults: faulty pairs [01]*1/ { found = 1 }
       END { exit !found }' "$1"
}

# Run the harness once and keep its log
run() {
  local log=$1
  shift
  "$harness" +elf="$elf" +seed="$seed" "$@" >"$log" 2>&1
}

log=$(mktemp)
trap 'rm -f "$log"' EXIT

# A stuck result bit in one divider engine of every multiply lane. The pair's quotients differ
# after the restart, so the group replays until the pair is marked. A paired build re-pairs and
# ends with the model's state, and a dedicated build raises the fatal fault. The watchdog of the
# harness decides a hang.
if [ "$kind" = div-repair ] || [ "$kind" = div-fatal ]; then
  lanes=${DIV_LANES:-0 1 4 5}
  printf '%-6s %-5s %-7s %8s %8s\n' mode lane engine cycles base
  for mode in mand off opp; do
    [ "$kind" = div-fatal ] && [ $mode != mand ] && continue
    base=
    if [ "$kind" = div-repair ] && run "$log" +mode=$mode; then
      base=$(field cycles "$log")
    fi
    for lane in $lanes; do
      for engine in ${DIV_ENGINES:-0 1}; do
        # Only a split bundle's second group uses the second engine, and only mandatory mode splits
        [ $engine = 1 ] && [ $mode != mand ] && continue
        runs=$((runs + 1))
        stuck=(+mode=$mode +div_stuck_lane="$lane" +div_stuck_engine="$engine" +div_stuck_bit=0
          +div_stuck_value=1)
        if [ "$kind" = div-fatal ]; then
          # The harness stops at the fatal fault, so a second run shows which pair was marked
          if run "$log" "${stuck[@]}" +expect_fatal=1 && grep -q '^PASS' "$log"; then
            at=$(sed -n 's/^harness: fault_fatal_o rose at \(cycle [0-9]*\).*/\1/p' "$log")
            run "$log" "${stuck[@]}" +allow_mismatch=1 +max_cycles=$((${at#cycle } + 100))
            if marked "$log"; then
              printf '%-6s %-5s %-7s %8s %8s\n' $mode "$lane" "$engine" "${at#cycle }" fatal
              continue
            fi
            echo "$name: lane $lane engine $engine stuck, fatal fault at $at: FAIL, no pair was marked"
          else
            echo "$name: lane $lane engine $engine stuck, fatal fault: FAIL"
          fi
        else
          extra=(+allow_mismatch=1)
          [ $mode != mand ] && extra+=(+stuck_detect_mand=1)
          # Every stuck engine must get its pair marked, the second one too, whose group replays
          # as a group of its own on the engine of its kept result
          if run "$log" "${stuck[@]}" "${extra[@]}" && grep -q '^PASS' "$log"; then
            if marked "$log"; then
              printf '%-6s %-5s %-7s %8s %8s\n' $mode "$lane" "$engine" "$(field cycles "$log")" "$base"
              continue
            fi
          fi
          echo "$name: $mode mode, lane $lane engine $engine stuck: FAIL"
          marked "$log" || echo "    no pair was marked faulty"
        fi
        tail -5 "$log" | sed 's/^/    /'
        failed=$((failed + 1))
      done
    done
  done
  echo "faults: $((runs - failed)) of $runs runs passed"
  [ $failed = 0 ]
  exit
fi

if [ "$kind" = fatal ]; then
  # Any marked pair of the dedicated scheme ends in the fatal fault, with every commit checked.
  # The harness stops at the fatal fault, so a second, short run shows which pair was marked.
  for lane in ${FAULT_LANES:-1 6}; do
    runs=$((runs + 1))
    stuck=(+mode=mand +stuck_lane="$lane" +stuck_bit=0 +stuck_value=1)
    if run "$log" "${stuck[@]}" +expect_fatal=1; then
      at=$(sed -n 's/^harness: fault_fatal_o rose at \(cycle [0-9]*\).*/\1/p' "$log")
      run "$log" "${stuck[@]}" +allow_mismatch=1 +max_cycles=200
      if marked "$log"; then
        echo "$name: lane $lane stuck, fatal fault at $at: PASS ($(grep -m1 '^tb_faults: faulty pairs [01]*1' "$log" | cut -d' ' -f2-))"
        continue
      fi
      echo "$name: lane $lane stuck, fatal fault at $at: FAIL, no pair was marked"
    else
      echo "$name: lane $lane stuck, fatal fault: FAIL"
      tail -5 "$log" | sed 's/^/    /'
    fi
    failed=$((failed + 1))
  done
  echo "faults: $((runs - failed)) of $runs runs passed"
  [ $failed = 0 ]
  exit
fi

# Every lane of the paired build in each mode, after a fault-free run of the same mode
printf '%-6s %-5s %-10s %8s %8s %6s\n' mode lane fault cycles base extra
for mode in off opp mand; do
  if ! run "$log" +mode=$mode; then
    echo "$name: $mode mode without a fault: FAIL"
    tail -5 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
    continue
  fi
  base=$(field cycles "$log")
  cases="0:0:1 1:0:1 2:0:1 3:0:1 4:0:1 5:0:1 6:0:1 7:0:1"
  [ $mode = mand ] && cases="$cases 0:2:0 5:2:0"
  cases=${FAULT_CASES:-$cases}
  for item in $cases; do
    IFS=: read -r lane bit value <<<"$item"
    extra_args=(+stuck_lane="$lane" +stuck_bit="$bit" +stuck_value="$value" +allow_mismatch=1)
    [ $mode != mand ] && extra_args+=(+stuck_detect_mand=1)
    runs=$((runs + 1))
    if run "$log" +mode=$mode "${extra_args[@]}" && grep -q '^PASS' "$log" && marked "$log"; then
      cycles=$(field cycles "$log")
      printf '%-6s %-5s %-10s %8s %8s %6s\n' $mode "$lane" "bit$bit=$value" "$cycles" "$base" \
        $((cycles - base))
    else
      echo "$name: $mode mode, lane $lane bit $bit stuck at $value: FAIL"
      marked "$log" || echo "    no pair was marked faulty"
      tail -5 "$log" | sed 's/^/    /'
      failed=$((failed + 1))
    fi
  done
done
echo "faults: $((runs - failed)) of $runs runs passed"
[ $failed = 0 ]
