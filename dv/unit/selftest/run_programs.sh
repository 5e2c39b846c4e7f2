#!/usr/bin/env bash
# Programs with the checker self-test running, in every mode
set -u

harness=${1:-build/tb/large/Vtb_top}
elf_dir=${2:-build/tests/8}
cases=dv/tests/cases
programs="alu_rv32i branches bypass_distance mac_chain_split div_split div_replay load_store
  mem_same_bundle dsp_acc exc_mem_slot1 csr_access ecc_meet hwloop"

test -x "$harness" || { echo "selftest: harness $harness not built"; exit 1; }
failed=0
known=0
runs=0
for name in $programs; do
  elf=$elf_dir/$name.elf
  test -f "$elf" || { echo "selftest: $elf missing"; failed=$((failed + 1)); continue; }
  extra=""
  test -f "$cases/$name.flip" && extra="+flip_file=$cases/$name.flip"

  # Pass the plusargs of the program's sidecar
  if [ -f "$cases/$name.args" ]; then
    extra="$extra $(grep -v '^#' "$cases/$name.args" | tr '\n' ' ' | sed 's/no-cycle-rule//g')"
  fi
  for mode in off opp mand; do
    log=$(mktemp)
    status=0
    "$harness" +elf="$elf" +mode=$mode +cfg_file=$cases/selftest_period.cfg $extra > "$log" 2>&1 \
      || status=$?
    tests=$(grep -o "[0-9]* self-tests, last passed" "$log" | cut -d' ' -f1)
    runs=$((runs + 1))
    if [ $status != 0 ] || ! grep -q "^PASS" "$log" || [ -z "$tests" ]; then
      # Count a failure listed for the large build as known
      if awk -v name="$name" -v mode=$mode '/^[^#]/ && NF >= 4 && $1 == name &&
          ($2 == "*" || ("," $2 ",") ~ /,large,/) && ($3 == "*" || $3 == mode) { found = 1 }
          END { exit !found }' dv/tests/known_fail.txt; then
        echo "selftest: $name $mode known failure, listed in dv/tests/known_fail.txt"
        known=$((known + 1))
      else
        echo "selftest: $name $mode FAILED (exit $status)"
        tail -5 "$log"
        failed=$((failed + 1))
      fi
    else
      # Compare the cycles from fetch start with a run without the self-test
      with=$(sed -n 's/.*cycles=\([0-9]*\).*/\1/p' "$log")
      "$harness" +elf="$elf" +mode=$mode $extra > "$log" 2>&1
      without=$(sed -n 's/.*cycles=\([0-9]*\).*/\1/p' "$log")
      echo "selftest: $name $mode passed with $tests self-tests, $((with - without)) cycles more" \
        "than without"
    fi
    rm -f "$log"
  done
done
echo "selftest: $runs runs, $failed failed, $known known failures"
test $failed = 0
