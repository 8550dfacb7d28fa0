#!/usr/bin/env bash
# runs every line of a regression list in the simulator given by $SIM
set -u

list=${1:-dv/tests/cases/regression.list}
out=${TEST_DIR:-build/test}
jobs=${JOBS:-$(nproc)}
model_src="dv/model/agr_model.c"
mkdir -p "$out"

if [ -z "${SIM:-}" ]; then
  echo "run_tests: no simulator command in SIM" >&2
  exit 2
fi
if [ ! -s "$list" ]; then
  echo "run_tests: no test list $list" >&2
  exit 2
fi

bench_list() {
  local found
  found=$(find dv -name "$1.f" | head -1)
  if [ -z "$found" ]; then
    echo "run_tests: no file list for bench $1" >&2
    return 1
  fi
  echo "$found"
}

run_one() {
  local bench=$1 test=$2 seed=$3
  shift 3
  local log="$out/$bench.$test.$seed.log"
  local flist
  flist=$(bench_list "$bench") || { echo "FAIL $bench $test $seed (no file list)" > "$log.result"; return; }
  timeout "${TEST_TIMEOUT:-900}" $SIM ${SIM_FLAGS:-} -F "$flist" "$model_src" --top "$bench" --seed "$seed" \
    +test="$test" "$@" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED $test" "$log"; then
    echo "PASS $bench $test $seed" > "$log.result"
  else
    echo "FAIL $bench $test $seed (exit $rc)" > "$log.result"
  fi
}
export -f run_one bench_list
export out model_src SIM SIM_FLAGS

rm -f "$out"/*.result
grep -v -E '^\s*(#|$)' "$list" | sed -E 's/[[:space:]]+known[[:space:]]*$//' > "$out/lines.txt"

# a network bench of 9 or 32 routers needs up to 5 GB, so only a few of them run at once
net_jobs=${NET_JOBS:-3}
[ "$net_jobs" -lt "$jobs" ] || net_jobs=$jobs
grep -v '^agr_tb_net' "$out/lines.txt" | xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _
grep '^agr_tb_net' "$out/lines.txt" | xargs -r -P "$net_jobs" -L 1 bash -c 'run_one "$@"' _

passed=0
failed=0
known=0
while read -r bench test seed rest; do
  case "$bench" in '' | \#*) continue ;; esac
  result=$(cat "$out/$bench.$test.$seed.log.result" 2>/dev/null || echo "FAIL $bench $test $seed (no result)")
  echo "$result"
  if [[ $result == PASS* ]]; then
    passed=$((passed + 1))
  elif [[ ${rest:-} =~ (^|[[:space:]])known$ ]]; then
    known=$((known + 1))
    echo "  known issue, not counted as a failure"
  else
    failed=$((failed + 1))
  fi
done < "$list"

grep -h "^MEASURED" "$out"/*.log 2>/dev/null | sort -u > "$out/measured.txt"
cat "$out/measured.txt"
echo "known failing: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
