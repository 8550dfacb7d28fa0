#!/usr/bin/env bash
# applies each mutant of the table to a copy of the tree and runs its test
set -uo pipefail

table=${1:-dv/mutants/mutants.tsv}
out=${MUTANT_DIR:-build/mutants}
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"

run_mutant() {
  local id=$1 unit=$2 class=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy="$out/m$id"
  if [[ $test == waived:* ]]; then
    echo "m$id WAIVED $unit $file:$line ${test#waived: }" > "$copy.result"
    return
  fi
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C . --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  # the old text is looked for at its line, then anywhere in the file
  local target=$line
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^[[:space:]]+//')
  if [ "$current" != "$old" ]; then
    mapfile -t matches < <(grep -n -F -x -- "$old" <(sed -E 's/^[[:space:]]+//' "$copy/$file") | cut -d: -f1)
    if [ "${#matches[@]}" -eq 0 ]; then
      echo "m$id GONE $unit $file:$line no longer holds the old text" > "$copy.result"
      return
    fi
    # a line that moved is taken where it now stands nearest to its old place
    target=$(printf '%s\n' "${matches[@]}" | awk -v line="$line" \
      '{ d = $1 - line; if (d < 0) d = -d; if (best == "" || d < best) { best = d; pick = $1 } } END { print pick }')
  fi
  MUTANT_OLD="$old" MUTANT_NEW="$new" MUTANT_LINE="$target" perl -pi -e \
    'if ($. == $ENV{MUTANT_LINE}) { my $o = quotemeta($ENV{MUTANT_OLD}); s{$o}{$ENV{MUTANT_NEW}}; }' \
    "$copy/$file"
  if [[ $test == equivalent:* ]]; then
    prove_equal "$id" "$unit" "$file" "$target" "${test#equivalent: }"
    return
  fi
  if [[ $test == miter:* ]]; then
    prove_miter "$id" "$unit" "$file" "$target" "${test#miter: }"
    return
  fi
  read -r bench name seed extra <<< "$test"
  printf '%s %s %s %s\n' "$bench" "$name" "$seed" "${extra:-}" > "$copy/mutant.list"
  local flist
  flist=$(cd "$copy" && find dv -name "$bench.f" | head -1)
  if ! (cd "$copy" && $SIM_ELAB -F "$flist" dv/model/agr_model.c --top "$bench" > elab.log 2>&1); then
    echo "m$id BUILD-ERROR $unit $file:$target" > "$copy.result"
    return
  fi
  (cd "$copy" && TEST_DIR=build/test JOBS=1 dv/run_tests.sh mutant.list > run.log 2>&1)
  # A kill needs an error of the testbench or of an assertion in the log, so a simulator that
  # stops without one (a crash) is not counted as a kill.
  local seconds
  seconds=$(grep -o -E '[0-9]+ s, [0-9]+ s cpu' "$copy/run.log" | head -1)
  if grep -q "^FAIL.*(exit 124[,)]" "$copy/run.log"; then
    echo "m$id TIME-OUT $unit $file:$target" > "$copy.result"
  elif grep -q "^PASS" "$copy/run.log"; then
    echo "m$id SURVIVED $unit $file:$target ($seconds)" > "$copy.result"
  elif grep -q -E "^(ERROR|FATAL):" "$copy/build/test/$bench.$name.$seed.log" 2>/dev/null; then
    echo "m$id KILLED $unit $file:$target ($seconds)" > "$copy.result"
  else
    echo "m$id NO-VERDICT $unit $file:$target" > "$copy.result"
  fi
}
# A row that no test can catch names a module instead, and the module is checked equal to its
# mutant with the registers paired by name.
prove_equal() {
  local id=$1 unit=$2 file=$3 target=$4 top=$5
  local copy="$out/m$id"
  local root=$copy
  [[ $root == /* ]] || root=$PWD/$copy
  local side script=""
  for side in gold mutant; do
    local list=$PWD/rtl/agr_router.f
    [ "$side" = mutant ] && list=$root/rtl/agr_router.f
    script+="read_slang -DSYNTHESIS -F $list $PWD/syn/agr_macros.v --top $top --empty-blackboxes; "
    script+="hierarchy -top $top; proc; flatten; memory; async2sync; opt_clean; "
    script+="rename $top $side; design -stash $side; "
  done
  script+="design -copy-from gold -as gold gold; design -copy-from mutant -as mutant mutant; "
  script+="equiv_make gold mutant equiv; hierarchy -top equiv; equiv_simple -seq 2; equiv_induct; "
  script+="equiv_status -assert"
  if timeout 900 yosys -q -l "$copy/equiv.log" -p "$script" > /dev/null 2>&1; then
    echo "m$id PROVED-EQUAL $unit $file:$target" > "$copy.result"
  else
    echo "m$id NOT-PROVED $unit $file:$target" > "$copy.result"
  fi
}
# A row whose register differs only in a value that is never read names a formal harness of
# dv/formal instead. The harness holds the unit and its mutant, renamed with the suffix _mutant,
# from one start state, and abc pdr proves their outputs equal after the first reset.
prove_miter() {
  local id=$1 unit=$2 file=$3 target=$4 harness=$5
  local copy="$out/m$id"
  local root=$copy
  [[ $root == /* ]] || root=$PWD/$copy
  local module
  module=$(awk '/^module / { print $2; exit }' "$file")
  mkdir -p "$root/miter"
  sed -E "s/^module $module\\b/module ${module}_mutant/" "$root/$file" > "$root/miter/mutant.sv"
  cp rtl/pkg/agr_pkg.sv "$root/miter/"
  cp "$file" "$root/miter/gold.sv"
  cp "dv/formal/$harness.sv" "$root/miter/"
  printf '%s\n' "[options]" "mode prove" "" "[engines]" "abc pdr" "" "[script]" \
    "read_slang -DSYNTHESIS agr_pkg.sv gold.sv mutant.sv $harness.sv --top $harness" \
    "prep -top $harness" "async2sync" "setundef -zero -init" "" "[files]" \
    agr_pkg.sv gold.sv mutant.sv "$harness.sv" > "$root/miter/$harness.sby"
  if (cd "$root/miter" && timeout 900 sby -f "$harness.sby" > sby.log 2>&1) &&
    grep -q "DONE (PASS" "$root/miter/sby.log"; then
    echo "m$id PROVED-EQUAL $unit $file:$target" > "$copy.result"
  else
    echo "m$id NOT-PROVED $unit $file:$target" > "$copy.result"
  fi
}
export -f run_mutant prove_equal prove_miter
export out SIM SIM_FLAGS SIM_ELAB

# rows side by side, the proofs first because they take the longest
rm -f "$out"/m*.result
grep -v -E '^(#|id)' "$table" | awk -F '\t' '{ print (($NF ~ /^(equivalent|miter):/) ? 0 : 1) "\t" $0 }' |
  sort -s -t $'\t' -k1,1n | cut -f2- |
  while IFS=$'\t' read -r id unit class file line old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$class" "$file" "$line" "$old" "$new" "$test"
  done | xargs -0 -n 8 -P "$jobs" bash -c 'run_mutant "$@"' _

killed=0
survived=0
waived=0
proved=0
other=0
for result in "$out"/m*.result; do
  cat "$result"
  case "$(cut -d' ' -f2 "$result")" in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED) survived=$((survived + 1)) ;;
    WAIVED) waived=$((waived + 1)) ;;
    PROVED-EQUAL) proved=$((proved + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "mutants: $killed killed, $survived survived, $proved proved equal, $waived waived, $other not run"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ] && [ "$waived" -le 2 ]
