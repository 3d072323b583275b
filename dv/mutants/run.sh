#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=$root/build/mutants
results=$out/results.tsv
parallel=${JOBS:-3}
limit=${MUTANT_TIMEOUT:-1800}
mkdir -p "$out"

# COPIES OF THE SOURCES
# Untracked files are taken too, so the snapshot matches the working tree. Every
# mutant starts from the same snapshot as the baseline, to avoid blaming it for
# edits made to the working tree during the run.
snapshot() {
  rm -rf "$1"
  mkdir -p "$1"
  (cd "$root" && git ls-files -z --cached --others --exclude-standard) |
    rsync -a --from0 --files-from=- "$root/" "$1/"
}

copy_tree() {
  rm -rf "$1"
  rsync -a --exclude /build "$out/baseline/" "$1/"
}

# TARGETS OF A TEST
# Prints the binary and the result file of a unit folder or of the first line
# of tests.list with that name
targets() {
  if [ -f "$root/dv/unit/$1/test.mk" ]; then
    echo "build/unit/$1.bin build/results/unit/$1.result"
    return
  fi
  sed -e 's/#.*//' "$root/dv/tests/tests.list" |
    awk -v name="$1" '$1 == name {print "build/sim_" $3 "/Vdky_top build/results/top/" $3 "/" $1 "/" $2 ".result"; exit}'
}

# BUILD AND RUN IN A COPY
# Prints one of: pass, fail, invalid, timeout, followed by a detail
run_test() {
  local tree=$1 test=$2 binary result log
  read -r binary result <<< "$(targets "$test")"
  if [ -z "$binary" ]; then
    echo "invalid no test named $test"
    return
  fi
  log=$tree/build/$test.log
  mkdir -p "$tree/build"
  if [ -e "$tree/$binary" ]; then
    : > "$log"
  else
    timeout "$limit" make -C "$tree" --no-print-directory JOBS=1 "$binary" > "$log" 2>&1
    case $? in
      0) ;;
      124) echo "timeout build"; return;;
      *) echo "invalid build failed, see $log"; return;;
    esac
  fi
  timeout "$limit" make -C "$tree" --no-print-directory JOBS=1 -o "$binary" "$result" >> "$log" 2>&1
  case $? in
    0) ;;
    124) echo "timeout run"; return;;
    *) echo "invalid no result, see $log"; return;;
  esac
  local status detail
  status=$(cut -d' ' -f1 "$tree/$result")
  detail=$(grep -m1 -E '^error|FAIL|watchdog|Assertion|%Error' "$tree/${result%.result}.log" | cut -c1-120)
  case $status in
    pass|known-pass) echo "pass ${detail:-ok}";;
    *) echo "fail ${detail:-nonzero exit}";;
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
mutant() {
  local id=$1 file=$2 number=$3 old=$4 new=$5 test=$6 result verdict
  copy_tree "$out/$id"
  if apply_mutant "$out/$id" "$file" "$number" "$old" "$new"; then
    result=$(run_test "$out/$id" "$test")
    case ${result%% *} in
      fail) verdict=killed;;
      pass) verdict=survived;;
      *) verdict=${result%% *};;
    esac
  else
    verdict=invalid
    result="- line gone from $file:$number"
  fi
  rm -rf "$out/$id/build/sim_"* "$out/$id/build/unit"
  printf '%s\t%s\t%s\t%s\n' "$id" "$test" "$verdict" "${result#* }" | tee "$out/$id.result"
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
tests=$(printf '%s\n' "${selected[@]}" | cut -f7 | sort -u)

# BASELINES
# Each binary is built once before the tests that share it run side by side
snapshot "$out/baseline"
for test in $tests; do
  read -r binary result <<< "$(targets "$test")"
  [ -z "$binary" ] || [ -e "$out/baseline/$binary" ] ||
    make -C "$out/baseline" --no-print-directory JOBS="$parallel" "$binary" > /dev/null 2>&1
done
for test in $tests; do
  throttle
  run_test "$out/baseline" "$test" > "$out/baseline/$test.status" &
done
wait
declare -A baseline
for test in $tests; do
  baseline[$test]=$(cat "$out/baseline/$test.status")
  printf 'baseline\t%s\t%s\n' "$test" "${baseline[$test]}"
done

# MUTANTS
for row in "${selected[@]}"; do
  IFS=$'\t' read -r id file number class old new test status <<< "$row"
  if [ "${baseline[$test]%% *}" != pass ]; then
    printf '%s\t%s\tbaseline fails\t%s\n' "$id" "$test" "${baseline[$test]#* }" | tee "$out/$id.result"
    continue
  fi
  throttle
  mutant "$id" "$file" "$number" "$old" "$new" "$test" &
done
wait
rm -rf "$out/baseline/build/sim_"* "$out/baseline/build/unit"

# RESULTS
cat "$out"/*.result | sort > "$results"
failed=0
for row in "${selected[@]}"; do
  id=${row%%$'\t'*}
  [ "$(cut -f3 "$out/$id.result")" == killed ] || failed=1
done
exit $failed
