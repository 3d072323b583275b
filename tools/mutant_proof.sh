#!/usr/bin/env bash
set -uo pipefail

gold_tree=$1
gate_tree=$2
proof=$3
work=$4
libs=${MUTANT_PROOF_LIBS:?}
wall=${MUTANT_PROOF_WALL:-1500}

top=$(awk '$1 == "top" {print $2}' "$proof")
sources=$(awk '$1 == "sources" {$1 = ""; print}' "$proof")
[ -n "$top" ] && [ -n "$sources" ] || { echo "no top or sources in $proof"; exit 2; }

lib_options=()
lib_list=()
for lib in $libs; do
  lib_options+=(--lib "$lib")
  lib_list+=("'$lib'")
done
lib_list=$(IFS=,; echo "${lib_list[*]}")

# COPIES
# eqcheck refuses links and inputs in its own folder, so each side is a real copy one folder down
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
for source in $sources; do
  cp "$gold_tree/$source" "$work/gold/" || exit 2
  cp "$gate_tree/$source" "$work/gate/" || exit 2
done
cd "$work" || exit 2
names=$(for source in $sources; do basename "$source"; done)

# REFERENCES AND THE MUTANT'S NETLIST
for side in gold gate; do
  (cd "$side" && gatesyn ref --top "$top" "${lib_options[@]}" -o ref.v $names) > "$side.ref.log" 2>&1 ||
    { echo "reference of $side refused, see $work/$side.ref.log"; exit 2; }
done
(cd gate && gatesyn --top "$top" "${lib_options[@]}" --threads 1 --same-polarity --stages stages \
  -o net.v $names) > gate.synth.log 2>&1 || { echo "synthesis refused, see $work/gate.synth.log"; exit 2; }

# CHECKS
# Both sides against the mutant's netlist, from reset, with registers free, so that a register
# whose reset value is never read may differ
job() {
  cat <<EOF
input_paths:
  - ['$1/ref.v', '$1/ref.v.boxes']
  - ['gate/net.v', '$1/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: reset
reset: {rst_n: 0}
reset_cycles: 2
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['gate/stages']
threads: 1
budget_wall_s: $wall
EOF
}

# Exit 0 proved, 1 a difference, 2 no answer
verdict=0
for side in gold gate; do
  job "$side" > "$side.job.yaml"
  eqcheck --config "$side.job.yaml" > "$side.check.log" 2>&1
  status=$?
  echo "$side: $(grep -m1 -o 'Verdict: [A-Z-]* (exit [0-9]*)' "$side.check.log" || echo "exit $status")"
  case $status in
    0) ;;
    1) verdict=1;;
    *) [ $verdict -eq 1 ] || verdict=2;;
  esac
done
exit $verdict
