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
build=${BUILD:-}
known_list=${KNOWN_FAIL:-dv/tests/known_fail.txt}
passed=0
failed=0
known=0

# Whether a program is listed as failing on this build in one mode
known_fail() {
  [ -f "$known_list" ] && awk -v program="$1" -v build="$build" -v mode="$2" \
    '$1 == program && ($2 == build || $2 == "*") && ($3 == mode || $3 == "*") { found = 1 } END { exit !found }' \
    "$known_list"
}

# Read a field of the harness summary line
field() {
  sed -n "s/^harness: .*\b$1=\([0-9]*\).*/\1/p" "$2" | tail -1
}

for elf in "$@"; do
  name=$(basename "$elf" .elf)
  ok=1
  listed=0
  declare -A cycles=()
  splits=""
  for mode in off opp mand; do
    log=$(mktemp)
    extra=()
    cfg="${CASES_DIR:-dv/tests/cases}/$name.cfg"
    [ -f "$cfg" ] && extra+=(+cfg_file="$cfg")
    irq="${CASES_DIR:-dv/tests/cases}/$name.irq"
    [ -f "$irq" ] && extra+=(+irq_file="$irq")
    dbg="${CASES_DIR:-dv/tests/cases}/$name.dbg"
    [ -f "$dbg" ] && extra+=(+dbg_file="$dbg")
    case $name in rand_*) extra+=(+irq_random="${IRQ_RANDOM:-16}") ;; esac
    if ! "$harness" +elf="$elf" +mode=$mode +seed="$seed" "${extra[@]}" >"$log" 2>&1; then
      if known_fail "$name" "$mode"; then
        echo "$name: $mode mode failed, listed as a known failure"
        listed=1
      else
        echo "$name: $mode mode failed"
        tail -5 "$log" | sed 's/^/    /'
        ok=0
      fi
    elif known_fail "$name" "$mode"; then
      echo "$name: $mode mode passes but is listed as a known failure"
    fi
    cycles[$mode]=$(field cycles "$log")
    [ "$mode" = mand ] && splits=$(field splits "$log")
    rm -f "$log"
  done

  if [ $ok = 1 ] && [ $listed = 1 ]; then
    known=$((known + 1))
  elif [ $ok = 1 ]; then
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
  if [ $ok = 0 ]; then
    failed=$((failed + 1))
  elif [ $listed = 0 ]; then
    passed=$((passed + 1))
  fi
done

echo "$passed passed, $failed failed, $known known failures"
[ $failed = 0 ]
