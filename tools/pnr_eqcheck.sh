#!/usr/bin/env bash
# Equivalence of a routed unit with its RTL

set -euo pipefail

unit=${1:?usage: pnr_eqcheck.sh UNIT UNIT_DIR}
unit_dir=${2:?usage: pnr_eqcheck.sh UNIT UNIT_DIR}
budget=${EQCHECK_BUDGET:-1800}
threads=${EQCHECK_THREADS:-2}
gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}

fail() {
  echo "== eqcheck: FAIL: $*"
  exit 1
}

netlist_dir=$unit_dir/netlist
routed=$(ls "$unit_dir"/flow/results/asap7/*/base/6_final.v 2>/dev/null | head -n 1 || true)
[[ -n $routed ]] || fail "no routed netlist for $unit under $unit_dir/flow; run make pnr first"
for file in top_rest.v sources.txt boxes.txt; do
  [[ -s $netlist_dir/$file ]] || fail "$netlist_dir/$file is missing"
done
[[ -n ${SYNTH_LIBS:-} ]] || fail "SYNTH_LIBS is not set"

# Stage the inputs one folder below the working folder, which the checker needs
work=$(realpath -m "$unit_dir/eqcheck")
rm -rf "$work"
mkdir -p "$work/in"
cp "$routed" "$work/in/routed.v"
cp "$netlist_dir/top_rest.v" "$work/in/top_rest.v"
cp -r "$netlist_dir/stages" "$work/in/stages"

# Write the reference from the RTL, with the other units as boxes
lib_args=()
for library in $SYNTH_LIBS; do
  lib_args+=(--lib "$library")
done
box_args=()
while read -r box; do
  [[ -n $box ]] && box_args+=(--blackbox "$box")
done < "$netlist_dir/boxes.txt"
mapfile -t sources < "$netlist_dir/sources.txt"
echo "== eqcheck: reference of mrs_top, $(( ${#box_args[@]} / 2 )) units as boxes"
"$gatesyn" ref --top mrs_top "${lib_args[@]}" "${box_args[@]}" --ignore-assertions \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt" "${sources[@]}" > "$work/ref.log" 2>&1 \
  || { tail -n 20 "$work/ref.log"; fail "reference not written"; }

# Let an x of the reference take any value, as its findings ask, and stop on z
golden_x=free
if grep -Eq '^(z|stop) ' "$work/in/findings.txt"; then
  grep -E '^(z|stop) ' "$work/in/findings.txt" | head -n 10
  fail "the reference has z or could not be written"
fi
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  grep -E '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt" | sed 's/^/== eqcheck: finding /'
  golden_x=dont_care
fi

# Compare the top with the routed unit in its place against the reference
libraries=$(printf "'%s', " $SYNTH_LIBS)
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/top_rest.v', 'in/ref.v.boxes']
verilog_design1_top: 'mrs_top'
verilog_design2_top: 'mrs_top'
liberty_files: [${libraries%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: $budget
threads: $threads
EOF

echo "== eqcheck: $unit routed netlist against the RTL"
status=0
(cd "$work" && "$eqcheck" --config job.yaml > run.log 2>&1) || status=$?
grep -m 1 'Verdict:' "$work/run.log" | sed 's/^.*Verdict: /== eqcheck: /' || true
case $status in
  0) echo "== eqcheck: $unit: equivalent" ;;
  1) fail "$unit: not equivalent, see $work/run.log" ;;
  2) fail "$unit: no answer within $budget s, see $work/run.log" ;;
  *) fail "$unit: the check did not run (exit $status), see $work/run.log" ;;
esac
