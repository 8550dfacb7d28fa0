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

# the result line ends with the wall and processor seconds of the run
run_one() {
  local bench=$1 test=$2 seed=$3
  shift 3
  local log="$out/$bench.$test.$seed.log"
  local flist
  flist=$(bench_list "$bench") || { echo "FAIL $bench $test $seed (no file list)" > "$log.result"; return; }
  local limit=${TEST_TIMEOUT:-900}
  [[ $bench != agr_tb_net* ]] || limit=${NET_TIMEOUT:-2400}
  local TIMEFORMAT='%R %U %S'
  { time timeout "$limit" $SIM ${SIM_FLAGS:-} ${SIM_THREADS:+$SIM_THREADS 1} -F "$flist" \
      "$model_src" --top "$bench" --seed "$seed" +test="$test" "$@" > "$log" 2>&1 < /dev/null; } \
    2> "$log.time"
  local rc=$?
  local seconds
  seconds=$(awk '{ printf "%.0f s, %.0f s cpu", $1, $2 + $3 }' "$log.time")
  if [ $rc -eq 0 ] && grep -q "TEST PASSED $test" "$log"; then
    echo "PASS $bench $test $seed ($seconds)" > "$log.result"
  else
    echo "FAIL $bench $test $seed (exit $rc, $seconds)" > "$log.result"
  fi
}
export -f run_one bench_list
export out model_src SIM SIM_FLAGS SIM_THREADS

rm -f "$out"/*.result
grep -v -E '^\s*(#|$)' "$list" | sed -E 's/[[:space:]]+known[[:space:]]*$//' > "$out/lines.txt"

# network benches
# A network bench of 32 routers peaks at NET_GB (7 GB in the hardware table source), so the
# number that run at once follows the memory, with 1 GB kept for each other line beside them.
# They are the longest lines and start first, the 9-router benches after them. Once the other
# lines are done, xargs takes one more network line at once for each SIGUSR1.
net_gb=${NET_GB:-7}
memory_gb=$(awk '$1 == "MemTotal:" { printf "%d", $2 / 1048576 }' /proc/meminfo)
net_lines=$(grep -c '^agr_tb_net' "$out/lines.txt")
net_alone=${NET_JOBS:-$(( memory_gb / net_gb ))}
[ "$net_alone" -lt "$jobs" ] || net_alone=$jobs
[ "$net_alone" -lt "$net_lines" ] || net_alone=$net_lines
[ "$net_alone" -ge 1 ] || net_alone=1
net_beside=$net_alone
while [ "$net_beside" -gt 1 ] && [ $(( net_beside * net_gb + jobs - net_beside )) -gt "$memory_gb" ]; do
  net_beside=$(( net_beside - 1 ))
done
unit_jobs=$(( jobs - net_beside ))
[ "$net_lines" -gt 0 ] || unit_jobs=$jobs
[ "$unit_jobs" -ge 1 ] || unit_jobs=1

{
  grep '^agr_tb_net ' "$out/lines.txt"
  grep '^agr_tb_net_' "$out/lines.txt"
} | xargs -r -P "$net_beside" -L 1 bash -c 'run_one "$@"' _ &
net_pid=$!
grep -v '^agr_tb_net' "$out/lines.txt" | xargs -r -P "$unit_jobs" -L 1 bash -c 'run_one "$@"' _
for _ in $(seq $(( net_alone - net_beside ))); do
  kill -USR1 "$net_pid" 2> /dev/null
  sleep 0.2
done
wait "$net_pid"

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

# time per bench, wall and processor seconds summed over its lines
cat "$out"/*.result 2>/dev/null | sed -E 's/^[A-Z]+ ([^ ]+) .*[(, ]([0-9]+) s, ([0-9]+) s cpu\)$/\1 \2 \3/' |
  awk 'NF == 3 { lines[$1]++; wall[$1] += $2; cpu[$1] += $3 }
       END { for (b in lines) printf "%-22s %4d lines %7d s %7d s cpu\n", b, lines[b], wall[b], cpu[b] }' |
  sort > "$out/times.txt"
cat "$out/times.txt"

grep -h "^MEASURED" "$out"/*.log 2>/dev/null | sort -u > "$out/measured.txt"
cat "$out/measured.txt"
echo "known failing: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
