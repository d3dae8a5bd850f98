#!/usr/bin/env bash
# Equivalence of a netlist and its RTL with eqcheck
set -euo pipefail

if [ $# -ne 5 ]; then
  echo "equiv: expected LIBERTY_FILES TOP FILE_LIST SYNTH_DIR NETLIST"
  exit 1
fi
read -r -a liberty <<< "$1"
top=$2
file_list=$3
synth_dir=$(realpath "$4")
netlist=$(realpath "$5")

# eqcheck refuses inputs in its working folder and paths through links, so the inputs go one
# folder below a real path.
work=$synth_dir/equiv
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/netlist.v"
cp -r "$synth_dir/stages" "$work/in/stages"

# Write the reference from the RTL, with the macros as boxes
echo "equiv: writing the reference of $top"
lib_args=()
for file in "${liberty[@]}"; do
  lib_args+=(--lib "$file")
done
gatesyn ref --top "$top" "${lib_args[@]}" -D KD_RAM_MACROS -D KD_GATE_CELLS -f "$file_list" \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt" > "$work/ref.log" 2>&1 || {
  tail -20 "$work/ref.log"
  exit 1
}

# Only the names in use and x Const are taken. Every other kind stops the script: x Index and
# x MemRead (a read past an end), z, undriven, full_case and parallel_case call for a decision on
# don't-cares that this script does not take, and init, latch, async, case_equality, timing,
# checks, library, warning and stop each tell of a reference that may differ from the netlist.
if [ ! -s "$work/in/findings.txt" ]; then
  echo "equiv: gatesyn ref wrote no findings; no check was made"
  exit 1
fi
if grep -vE '^$|^(wire|memory|module|file|box) |^x Const ' "$work/in/findings.txt"; then
  echo "equiv: the reference has the findings above; no check was made"
  exit 1
fi

# gatesyn ref writes an x default into the multiplexer of a register that exclusive branches
# load and that holds otherwise. The hold masks it, and under golden_x: free the netlist must
# agree for every value of it, so such a finding can fail a proof but never pass one.
if grep -q '^x Const ' "$work/in/findings.txt"; then
  echo "equiv: the reference has x Const findings, checked with the x free"
fi

# Write the job and run it
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files:"
  for file in "${liberty[@]}"; do
    echo "  - '$file'"
  done
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: 1200"
} > "$work/job.yaml"

echo "equiv: checking $(basename "$netlist") against the RTL of $top"
status=0
(cd "$work" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=$?
grep -o 'Verdict: .*' "$work/eqcheck.log" | cut -c1-200 || true
if [ "$status" -ne 0 ]; then
  echo "equiv: not proven (exit $status), see $work/eqcheck.log"
  exit 1
fi
echo "equiv: $top proven equivalent"
