#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=${MUTANT_DIR:-$root/build/mutants}
results=$out/results.tsv
parallel=${JOBS:-3}
limit=${MUTANT_TIMEOUT:-1800}
prover=${MUTANT_PROVE:?}
mutant_run_flags=${MUTANT_RUN_FLAGS:-+stop_on_error}
max_waived=2
mkdir -p "$out"

# Each copy builds with its own settings, not those given to the make that called this
unset MAKEFLAGS MFLAGS MAKELEVEL
TIMEFORMAT='%R %U %S'
rm -f "$out"/*.result "$out"/*.status

# COPIES OF THE SOURCES
# Untracked files are taken too, so the snapshot matches the working tree. Every
# mutant starts from the same snapshot as the baseline, to avoid blaming it for
# edits made to the working tree during the run.
snapshot() {
  rm -rf "$1"
  mkdir -p "$1"
  (cd "$root" && git ls-files -z --cached --others --exclude-standard |
    tar --null --files-from=- --ignore-failed-read -cf -) | tar -C "$1" -xf -
}

# A mutant's copy also takes the baseline's build folder of its binary, with the times of every
# file, so that its build recompiles only what the changed line reaches. The generated makefiles
# and dependency lists hold the absolute path of the tree. It is rewritten to the copy's, and
# each rewritten file keeps its time, because the build compares them by content.
copy_tree() {
  local binary folder file
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$out/baseline" --exclude=./build -cf - . | tar -C "$1" -xf -
  read -r binary _ <<< "$(targets "$2")"
  [ -n "$binary" ] || return 0
  folder=$(binary_dir "$binary")
  [ -d "$out/baseline/$folder" ] || return 0
  tar -C "$out/baseline" -cf - "$folder" | tar -C "$1" -xf -
  grep -rlI --exclude='*.o' --exclude='*.a' --exclude='*.bin' -F "$out/baseline/" "$1/$folder" |
    while IFS= read -r file; do
      sed "s#$out/baseline/#$1/#g" "$file" > "$file.copy" && touch -r "$file" "$file.copy" && mv "$file.copy" "$file"
    done
}

# TARGETS OF A TEST
# Prints the binary and the result file of a unit folder or of the first line
# of tests.list with that name. NAME@BUILD takes the seed of that line and runs
# it on the named build.
targets() {
  if [ -f "$root/dv/unit/$1/test.mk" ]; then
    echo "build/unit/$1.bin build/results/unit/$1.result"
    return
  fi
  sed -e 's/#.*//' "$root/dv/tests/tests.list" |
    awk -v name="${1%@*}" -v build="${1#*@}" '$1 == name {
      if (build != name) $3 = build
      print "build/sim_" $3 "/Vdky_top build/results/top/" $3 "/" $1 "/" $2 ".result"; exit}'
}

binary_dir() {
  case $1 in
    build/unit/*.bin) echo "${1%.bin}";;
    *) dirname "$1";;
  esac
}

# BUILD AND RUN IN A COPY
# Prints one of: pass, fail, invalid, timeout, then the build and run seconds and a detail. A
# mutant's binary is always rebuilt, and its run stops at the first error, since one is enough
# to kill it.
run_test() {
  local tree=$1 test=$2 kind=$3 binary result log flags="" start built ran status
  read -r binary result <<< "$(targets "$test")"
  if [ -z "$binary" ]; then
    echo "invalid - - no test named $test"
    return
  fi
  log=$tree/build/$test.log
  mkdir -p "$tree/build"
  start=$(date +%s)
  if [ -e "$tree/$binary" ] && [ "$kind" == baseline ]; then
    : > "$log"
  else
    timeout "$limit" make -C "$tree" --no-print-directory BUILD_DIR=build JOBS=1 "$binary" > "$log" 2>&1
    case $? in
      0) ;;
      124) echo "timeout $(($(date +%s) - start)) - build"; return;;
      *) echo "invalid $(($(date +%s) - start)) - build failed, see $log"; return;;
    esac
  fi
  built=$(($(date +%s) - start))
  [ "$kind" == baseline ] || flags=$mutant_run_flags
  start=$(date +%s)
  timeout "$limit" make -C "$tree" --no-print-directory BUILD_DIR=build JOBS=1 -o "$binary" \
    RUN_FLAGS="${MUTANT_BASE_RUN_FLAGS:-} $flags" "$result" >> "$log" 2>&1
  status=$?
  ran=$(($(date +%s) - start))
  case $status in
    0) ;;
    124) echo "timeout $built $ran run"; return;;
    *) echo "invalid $built $ran no result, see $log"; return;;
  esac
  local detail
  status=$(cut -d' ' -f1 "$tree/$result")
  detail=$(grep -m1 -E '^error|FAIL|watchdog|Assertion|%Error' "$tree/${result%.result}.log" | cut -c1-120)
  case $status in
    pass|known-pass) echo "pass $built $ran ${detail:-ok}";;
    *) echo "fail $built $ran ${detail:-nonzero exit}";;
  esac
}

# EQUIVALENCE PROOF
# The proof reads the unmodified snapshot as gold and the mutant's copy as gate. Prints
# proved, unproved or timeout, then the seconds and a detail.
prove() {
  local id=$1 proof=$2 work=$out/$id.proof start took status
  start=$(date +%s)
  timeout "$limit" "$prover" "$out/baseline" "$out/$id" "$out/baseline/$proof" "$work" > "$out/$id.proof.log" 2>&1
  status=$?
  took=$(($(date +%s) - start))
  case $status in
    0) echo "proved - $took $proof";;
    124) echo "timeout - $took proof, see $out/$id.proof.log";;
    *) echo "unproved - $took $(paste -sd ' ' "$out/$id.proof.log" | cut -c1-100), see $out/$id.proof.log";;
  esac
}

# MUTANT APPLICATION
# A row follows its line when edits above it move it, as long as the drawn text
# is the code part of exactly one line of the file. Otherwise the line is gone.
code_of() {
  local code=${1%%//*}
  code=${code#"${code%%[![:space:]]*}"}
  printf '%s' "${code%"${code##*[![:space:]]}"}"
}

apply_mutant() {
  local file=$1/$2 number=$3 old=$4 new=$5 line matches
  if [ "$(code_of "$(sed -n "${number}p" "$file")")" != "$old" ]; then
    matches=$(grep -n -F -- "$old" "$file" | while IFS= read -r hit; do
      [ "$(code_of "${hit#*:}")" == "$old" ] && echo "${hit%%:*}"
    done)
    [ "$(echo "$matches" | grep -c .)" -eq 1 ] || return 1
    number=$matches
  fi
  line=$(sed -n "${number}p" "$file")
  { head -n $((number - 1)) "$file"; printf '%s\n' "${line/"$old"/"$new"}"; tail -n +$((number + 1)) "$file"; } > "$file.mutant"
  mv "$file.mutant" "$file"
}

# ONE MUTANT
# A row whose status names a proof is judged by the proof alone, because a
# proved mutant cannot fail any test. A waived row still runs its test.
mutant() {
  local id=$1 file=$2 number=$3 old=$4 new=$5 test=$6 status=$7 result verdict
  if [[ $status == equivalent:* ]]; then
    copy_tree "$out/$id" -
  else
    copy_tree "$out/$id" "$test"
  fi
  if ! apply_mutant "$out/$id" "$file" "$number" "$old" "$new"; then
    verdict=invalid
    result="- - - line gone from $file:$number"
  elif [[ $status == equivalent:* ]]; then
    result=$(prove "$id" "$(echo "${status#equivalent:}" | awk '{print $1}')")
    verdict=${result%% *}
  else
    result=$(run_test "$out/$id" "$test" mutant)
    case ${result%% *} in
      fail) verdict=killed;;
      pass) verdict=survived; [[ $status == waived* ]] && verdict=waived;;
      *) verdict=${result%% *};;
    esac
  fi
  rm -rf "$out/$id/build/sim_"* "$out/$id/build/unit"
  read -r _ built ran detail <<< "$result"
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$test" "$verdict" "$built" "$ran" "$detail" > "$out/$id.result"
  cat "$out/$id.result"
}

throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
}

# ROWS
mapfile -t rows < <(grep -v -e '^#' -e '^id' "$table")
selected=()
for row in "${rows[@]}"; do
  if [ $# -eq 0 ] || printf '%s\n' "$@" | grep -qx "${row%%$'\t'*}"; then
    selected+=("$row")
  fi
done

# A unit's mutants wait while its test is listed as a known issue, because only
# the units whose own tests pass have their mutants judged
known=$(sed -e 's/#.*//' "$root/dv/tests/known_issues.list" | awk 'NF >= 3 {print $1}' | sort -u)
judged=()
for row in "${selected[@]}"; do
  IFS=$'\t' read -r id _ _ _ _ _ test status <<< "$row"
  if [[ $status != equivalent:* ]] && grep -qx -- "${test%@*}" <<< "$known"; then
    printf '%s\t%s\tpending\t-\t-\ttest listed as a known issue\n' "$id" "$test" > "$out/$id.result"
    cat "$out/$id.result"
  else
    judged+=("$row")
  fi
done

# Proofs and the rows of the most shared tests start first, since they take longest
[ ${#judged[@]} -eq 0 ] || mapfile -t judged < <(printf '%s\n' "${judged[@]}" | awk -F '\t' '
  {rows[NR] = $0; test[NR] = $7; count[$7]++; proof[NR] = ($8 ~ /^equivalent:/)}
  END {for (i = 1; i <= NR; i++) printf "%d\t%05d\t%s\n", !proof[i], 99999 - count[test[i]], rows[i]}' |
  sort -s -t $'\t' -k1,1n -k2,2n | cut -f3-)
selected=("${judged[@]}")
tests=$(printf '%s\n' "${selected[@]}" | awk -F '\t' '$8 !~ /^equivalent:/ {print $7}' | sort -u)

# BASELINES
# Each binary is built once, for the mutants' copies. A test that make test ran and passed on
# the same sources, seed, build and settings is not run again. The other unmodified tests run
# in the same pool as the mutants and are judged at the end.
started=$(date +%s)
digest=$(make -C "$root" --no-print-directory -s run-digest RUN_FLAGS="${MUTANT_BASE_RUN_FLAGS:-}")
snapshot "$out/baseline"
for test in $tests; do
  read -r binary result <<< "$(targets "$test")"
  [ -z "$binary" ] || [ -e "$out/baseline/$binary" ] ||
    make -C "$out/baseline" --no-print-directory BUILD_DIR=build JOBS="$parallel" "$binary" >> "$out/baseline.log" 2>&1
done
echo "baseline binaries built in $(($(date +%s) - started)) s"
test_results=${MUTANT_TEST_RESULTS:-$root/build/results}
passed_in_test() {
  local file=$test_results/${1#build/results/}
  [ -n "$digest" ] && [ "$digest" != - ] && [ -f "$file" ] &&
    awk -v digest="$digest" '$1 == "pass" && $NF == digest {found = 1} END {exit !found}' "$file"
}
for test in $tests; do
  read -r binary result <<< "$(targets "$test")"
  if [ -n "$result" ] && passed_in_test "$result"; then
    echo "pass 0 0 passed in make test" > "$out/$test.status"
    echo "0 0 0" > "$out/$test.time"
    continue
  fi
  throttle
  { time run_test "$out/baseline" "$test" baseline > "$out/$test.status"; } 2> "$out/$test.time" &
done

# MUTANTS
for row in "${selected[@]}"; do
  IFS=$'\t' read -r id file number class old new test status <<< "$row"
  throttle
  { time mutant "$id" "$file" "$number" "$old" "$new" "$test" "$status"; } 2> "$out/$id.time" &
done
wait
rm -rf "$out/baseline/build/sim_"* "$out/baseline/build/unit"

# RESULTS
# Processor seconds of each job, for the time budget
cpu() {
  awk 'END {printf "%.0f", $2 + $3}' "$out/$1.time" 2> /dev/null || echo -
}

# A mutant counts only where its test passes unmodified. Every row must be
# killed, proved, or waived with a reason, and no more than two are waived.
failed=0
for test in $tests; do
  baseline=$(cat "$out/$test.status")
  read -r verdict built ran detail <<< "$baseline"
  printf 'baseline\t%s\t%s\t%s\t%s\t%s\t%s\n' "$test" "$verdict" "$built" "$ran" "$(cpu "$test")" "$detail"
  if [ "${baseline%% *}" != pass ]; then
    failed=1
    for row in "${selected[@]}"; do
      IFS=$'\t' read -r id _ _ _ _ _ row_test status <<< "$row"
      if [ "$row_test" == "$test" ] && [[ $status != equivalent:* ]]; then
        printf '%s\t%s\tbaseline fails\t-\t-\t%s\n' "$id" "$test" "$detail" > "$out/$id.result"
      fi
    done
  fi
done
for result in "$out"/*.result; do
  id=$(basename "$result" .result)
  awk -F '\t' -v cpu="$(cpu "$id")" 'BEGIN {OFS = "\t"} {$6 = cpu "\t" $6; print}' "$result" > "$result.cpu" &&
    mv "$result.cpu" "$result"
done
sort "$out"/*.result > "$results"
for row in "${selected[@]}"; do
  id=${row%%$'\t'*}
  case $(cut -f3 "$out/$id.result") in
    killed|proved|waived|pending) ;;
    *) failed=1;;
  esac
done
waived=$(printf '%s\n' "${rows[@]}" | awk -F '\t' '$8 ~ /^waived/' | wc -l)
if [ "$waived" -gt "$max_waived" ]; then
  echo "$waived rows waived, at most $max_waived allowed"
  failed=1
fi
awk -F '\t' '{count[$3]++} END {for (verdict in count) printf "%s %d\n", verdict, count[verdict]}' "$results" |
  sort | paste -sd ' ' | sed "s/^/mutants: /; s/\$/ in $(($(date +%s) - started)) s/"
exit $failed
