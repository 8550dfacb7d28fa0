#!/usr/bin/env bash
# runs every line of a gate-level list against the synthesized netlist, one at a time, in the
# simulator given by $SIM
set -u

list=${1:-dv/gate/gate.list}
out=${GATE_DIR:-build/gate}
netlist=${GATE_NETLIST:-build/synth/agr_router.v}
file_list=dv/gate/agr_gate.f
model_src=dv/model/agr_model.c
mkdir -p "$out"

# a missing or stale input fails the run, it never skips a test
error() {
  echo "gate: $1" >&2
  exit 2
}
[ -n "${SIM:-}" ] || error "no simulator command in SIM"
[ -s "$list" ] || error "no test list $list"
[ -s "$netlist" ] || error "no netlist $netlist, run make synth first"
stale=$(find ${GATE_SOURCES:-rtl syn/agr_router.sdc} -type f -newer "$netlist" | head -1)
[ -z "$stale" ] || error "netlist $netlist is older than $stale, run make synth again"
[ -n "${GATE_MODELS:-}" ] || error "no cell models in GATE_MODELS"
for model in $GATE_MODELS; do
  [ -s "$model" ] || error "no cell model $model"
done

rm -f "$out"/*.log "$out/measured.txt"
passed=0
failed=0
while read -r bench test seed rest; do
  case "$bench" in '' | \#*) continue ;; esac
  log="$out/$bench.$test.$seed.log"
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-1800}" $SIM ${GATE_SIM_FLAGS:-} "$netlist" $GATE_MODELS -F "$file_list" \
    "$model_src" --top "$bench" --seed "$seed" +test="$test" ${rest:-} > "$log" 2>&1 < /dev/null
  rc=$?
  seconds=$(($(date +%s) - start))
  if [ $rc -eq 0 ] && grep -q "TEST PASSED $test" "$log"; then
    echo "PASS $bench $test $seed (${seconds} s)"
    passed=$((passed + 1))
  else
    echo "FAIL $bench $test $seed (exit $rc, ${seconds} s, log $log)"
    failed=$((failed + 1))
  fi
done < "$list"

grep -h "^MEASURED" "$out"/*.log 2>/dev/null | sort -u > "$out/measured.txt"
cat "$out/measured.txt"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
