#!/usr/bin/env bash
# line and branch coverage of the router in verilator, over the benches of a regression list
set -u

list=${1:-dv/tests/cases/regression.list}
out=${COVERAGE_DIR:-build/coverage}
jobs=${JOBS:-2}
subset=${COVERAGE_SUBSET:-dv/coverage/subset.txt}
model_src="dv/model/agr_model.c"
mkdir -p "$out/data"

if [ ! -s "$list" ]; then
  echo "coverage: no test list $list" >&2
  exit 2
fi

# regression lines, less those the subset file leaves out
grep -v -E '^\s*(#|$)' "$list" | sed -E 's/[[:space:]]+known[[:space:]]*$//' > "$out/tests.txt"
grep -E '[[:space:]]known[[:space:]]*$' "$list" > "$out/known_tests.txt" || true
: > "$out/skipped.txt"
if [ -f "$subset" ]; then
  awk '$1 == "skip" { print $2 " " $3 }' "$subset" > "$out/skipped.txt"
fi
awk 'FILENAME == ARGV[1] { skip[$1 " " $2] = 1; next } !(($1 " " $2) in skip)' \
  "$out/skipped.txt" "$out/tests.txt" > "$out/run.txt"

# one coverage build per bench
# a router bench is 35 to 55 MB of generated C++, and its build rather than the test runs sets
# the time of the target, so it is compiled without optimization unless COVERAGE_OPT says otherwise
cxx_opt="OPT_FAST=${COVERAGE_OPT:--O0} OPT_SLOW=${COVERAGE_OPT:--O0} OPT_GLOBAL=${COVERAGE_OPT:--O0}"

build_bench() {
  local bench=$1 flist
  flist=$(find dv -name "$bench.f" | head -1)
  if [ -z "$flist" ]; then
    echo "coverage: no file list for bench $bench" >&2
    return 1
  fi
  # precompiled headers left by a build with other options are refused by the compiler
  mkdir -p "$out/$bench"
  if [ "$(cat "$out/$bench/options" 2>/dev/null)" != "$cxx_opt" ]; then
    rm -f "$out/$bench"/*.gch
    echo "$cxx_opt" > "$out/$bench/options"
  fi
  verilator --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
    --top-module "$bench" -F "$flist" "$model_src" \
    -Mdir "$out/$bench" -o "$bench" -j "$jobs" --MAKEFLAGS "$cxx_opt" > "$out/$bench.build.log" 2>&1
}

# Benches build side by side, one for every four jobs, and share the jobs. Verilator joins the
# C++ of a bench into as many files as it has jobs, and one such file of a router bench took
# 2.1 GB to compile at two jobs, so more builds at once could run out of memory.
build_one() {
  echo "building $1"
  if ! build_bench "$1"; then
    echo "coverage: $1 does not build, see $out/$1.build.log" >&2
    return 1
  fi
}
export -f build_one build_bench
export out cxx_opt model_src

status=0
builds=$(( jobs / 4 ))
[ "$builds" -ge 1 ] || builds=1
build_jobs=$(( jobs / builds ))
awk '{ print $1 }' "$out/run.txt" | sort -u |
  xargs -r -P "$builds" -n 1 env jobs="$build_jobs" bash -u -c 'build_one "$0"' || status=1

# Every register starts from zero. With random values the first clock edge comes before the
# asynchronous reset takes effect, because the reset has no falling edge at time zero, and the
# PHY monitors stop on the random word sent in that cycle. make test keeps the random start.
run_one() {
  local bench=$1 test=$2 seed=$3
  shift 3
  local name="$bench.$test.$seed"
  local log="$out/data/$name.log"
  if [ ! -x "$out/$bench/$bench" ]; then
    echo "FAIL $bench $test $seed (no build)" > "$log.result"
    return
  fi
  timeout "${TEST_TIMEOUT:-1500}" "$out/$bench/$bench" +test="$test" "$@" \
    +verilator+seed+"$seed" +verilator+rand+reset+0 \
    +verilator+coverage+file+"$out/data/$name.dat" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED $test" "$log"; then
    echo "PASS $bench $test $seed" > "$log.result"
  else
    echo "FAIL $bench $test $seed (exit $rc)" > "$log.result"
  fi
}
export -f run_one
export out

rm -f "$out"/data/*.result "$out"/data/*.dat
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$out/run.txt"
cat "$out"/data/*.result 2>/dev/null | sort > "$out/results.txt"
cat "$out/results.txt"

# merge and report per unit
dats=("$out"/data/*.dat)
if [ ! -e "${dats[0]}" ]; then
  echo "coverage: no coverage data written" >&2
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${dats[@]}" || exit 1
python3 dv/coverage/report.py --data "$out/merged.dat" --files rtl/agr_router.f \
  --exclusions dv/coverage/exclusions.tsv --cover-points dv/coverage/cover_points.tsv \
  --skipped "$out/skipped.txt" --results "$out/results.txt" --known-tests "$out/known_tests.txt" \
  --missed "$out/missed.txt" \
  ${COVERAGE_ENFORCE:-} || status=1
exit $status
