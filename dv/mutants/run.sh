#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=${MUTANT_DIR:-$root/build/mutants}
results=$out/results.tsv
parallel=${JOBS:-3}
limit=${MUTANT_TIMEOUT:-1800}
eqy=${EQY:-eqy}
max_waived=2
mkdir -p "$out"

# Each copy builds with its own settings, not those given to the make that called this
unset MAKEFLAGS MFLAGS MAKELEVEL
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

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$out/baseline" --exclude=./build -cf - . | tar -C "$1" -xf -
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
    timeout "$limit" make -C "$tree" --no-print-directory BUILD_DIR=build JOBS=1 "$binary" > "$log" 2>&1
    case $? in
      0) ;;
      124) echo "timeout build"; return;;
      *) echo "invalid build failed, see $log"; return;;
    esac
  fi
  timeout "$limit" make -C "$tree" --no-print-directory BUILD_DIR=build JOBS=1 -o "$binary" "$result" >> "$log" 2>&1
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

# EQUIVALENCE PROOF
# The proof reads the unmodified snapshot as gold and the mutant's copy as gate.
# Prints proved, unproved or timeout, followed by a detail.
prove() {
  local id=$1 proof=$2 work=$out/$id.proof
  rm -rf "$work"
  mkdir -p "$work"
  ln -s "$out/baseline" "$work/gold"
  ln -s "$out/$id" "$work/gate"
  cp "$out/baseline/$proof" "$work/proof.eqy"
  (cd "$work" && timeout "$limit" "$eqy" -f -j 1 proof.eqy > eqy.log 2>&1)
  case $? in
    0) echo "proved $proof";;
    124) echo "timeout proof, see $work/eqy.log";;
    *) echo "unproved $(grep -m1 -E 'Failed to prove|ERROR' "$work/eqy.log" | cut -c1-100), see $work/eqy.log";;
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
  copy_tree "$out/$id"
  if ! apply_mutant "$out/$id" "$file" "$number" "$old" "$new"; then
    verdict=invalid
    result="- line gone from $file:$number"
  elif [[ $status == equivalent:* ]]; then
    result=$(prove "$id" "$(echo "${status#equivalent:}" | awk '{print $1}')")
    verdict=${result%% *}
  else
    result=$(run_test "$out/$id" "$test")
    case ${result%% *} in
      fail) verdict=killed;;
      pass) verdict=survived; [[ $status == waived* ]] && verdict=waived;;
      *) verdict=${result%% *};;
    esac
  fi
  rm -rf "$out/$id/build/sim_"* "$out/$id/build/unit"
  printf '%s\t%s\t%s\t%s\n' "$id" "$test" "$verdict" "${result#* }" > "$out/$id.result"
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
  if [[ $status != equivalent:* ]] && grep -qx -- "$test" <<< "$known"; then
    printf '%s\t%s\tpending\ttest listed as a known issue\n' "$id" "$test" > "$out/$id.result"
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
# Each binary is built once, then the unmodified tests run in the same pool as
# the mutants and are judged at the end
snapshot "$out/baseline"
for test in $tests; do
  read -r binary result <<< "$(targets "$test")"
  [ -z "$binary" ] || [ -e "$out/baseline/$binary" ] ||
    make -C "$out/baseline" --no-print-directory BUILD_DIR=build JOBS="$parallel" "$binary" >> "$out/baseline.log" 2>&1
done
for test in $tests; do
  throttle
  run_test "$out/baseline" "$test" > "$out/$test.status" &
done

# MUTANTS
for row in "${selected[@]}"; do
  IFS=$'\t' read -r id file number class old new test status <<< "$row"
  throttle
  mutant "$id" "$file" "$number" "$old" "$new" "$test" "$status" &
done
wait
rm -rf "$out/baseline/build/sim_"* "$out/baseline/build/unit"

# RESULTS
# A mutant counts only where its test passes unmodified. Every row must be
# killed, proved, or waived with a reason, and no more than two are waived.
failed=0
for test in $tests; do
  baseline=$(cat "$out/$test.status")
  printf 'baseline\t%s\t%s\n' "$test" "$baseline"
  if [ "${baseline%% *}" != pass ]; then
    failed=1
    for row in "${selected[@]}"; do
      IFS=$'\t' read -r id _ _ _ _ _ row_test status <<< "$row"
      if [ "$row_test" == "$test" ] && [[ $status != equivalent:* ]]; then
        printf '%s\t%s\tbaseline fails\t%s\n' "$id" "$test" "${baseline#* }" > "$out/$id.result"
      fi
    done
  fi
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
  sort | paste -sd ' ' | sed 's/^/mutants: /'
exit $failed
