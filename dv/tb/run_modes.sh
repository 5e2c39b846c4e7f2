#!/usr/bin/env bash
# Cycle-count targets across the checking modes

set -u

# Fail a mandatory-mode difference only when asked
strict=0
if [ "${1:-}" = "--strict-mandatory" ]; then
  strict=1
  shift
fi
harness=${1:?usage: run_modes.sh [--strict-mandatory] HARNESS PROGRAM.elf...}
shift
if [ $# -eq 0 ]; then
  echo "FAIL: no programs given"
  exit 1
fi
seed=${SEED:-1}
passed=0
failed=0

# Read a field of the harness summary line
field() {
  sed -n "s/^harness: .*\b$1=\([0-9]*\).*/\1/p" "$2" | tail -1
}

for elf in "$@"; do
  name=$(basename "$elf" .elf)
  ok=1
  declare -A cycles=()
  splits=""
  for mode in off opp mand; do
    log=$(mktemp)
    extra=()
    cfg="${CASES_DIR:-dv/tests/cases}/$name.cfg"
    [ -f "$cfg" ] && extra+=(+cfg_file="$cfg")
    if ! "$harness" +elf="$elf" +mode=$mode +seed="$seed" "${extra[@]}" >"$log" 2>&1; then
      echo "$name: $mode mode failed"
      tail -5 "$log" | sed 's/^/    /'
      ok=0
    fi
    cycles[$mode]=$(field cycles "$log")
    [ "$mode" = mand ] && splits=$(field splits "$log")
    rm -f "$log"
  done

  if [ $ok = 1 ]; then
    off=${cycles[off]}
    opp=${cycles[opp]}
    mand=${cycles[mand]}
    expected=$((off + splits))
    line="$name: off $off, opportunistic $opp, mandatory $mand, splits $splits"
    if [ "$opp" != "$off" ]; then
      echo "$line: FAIL, opportunistic differs from off by $((opp - off))"
      ok=0
    elif [ "$mand" != "$expected" ]; then
      if [ $strict = 1 ]; then
        echo "$line: FAIL, mandatory expected $expected"
        ok=0
      else
        echo "$line: mandatory differs from $expected by $((mand - expected)), reported only"
      fi
    else
      echo "$line: ok"
    fi
  fi
  unset cycles
  if [ $ok = 1 ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
done

echo "$passed passed, $failed failed"
[ $failed = 0 ]
