#!/usr/bin/env bash
set -uo pipefail
set -f
unit=$1
params=$2
out=$PNR_OUT/$unit
rm -rf "$out"
mkdir -p "$out/synth" "$out/eq/in"
out=$(realpath "$out")

libs=()
for lib in $CELL_LIBS $MACRO_LIBS; do libs+=(--lib "$lib"); done
dont_use=()
for pattern in $DONT_USE; do dont_use+=(--dont-use "$pattern"); done
parameters=()
for parameter in $params; do parameters+=(-G "$parameter"); done

fail() {
  echo "$unit: $1" >&2
  exit 1
}

# synthesis, with the stages that guide the equivalence check
gatesyn --top "$unit" "${libs[@]}" --threads "$PNR_CORES" "${dont_use[@]}" --sdc "$SDC" \
  --same-polarity --reset "$RESET" "${parameters[@]}" --stages "$out/eq/in/stages" \
  --stat "$out/synth/stat.txt" -o "$out/synth/$unit.v" -f "$RTL_F" > "$out/synth/synth.log" 2>&1 ||
  fail "synthesis failed, log $out/synth/synth.log"
if grep -q 'SDC-002' "$out/synth/synth.log"; then
  fail "a constraint was not applied in synthesis, log $out/synth/synth.log"
fi
cells=$(awk '/ cells$/ {print $1; exit}' "$out/synth/stat.txt")
echo "$unit ($params): $cells cells after synthesis"

# layout
start=$SECONDS
make -f "$FLOW_HOME/Makefile" FLOW_HOME="$FLOW_HOME" DESIGN_CONFIG="$(realpath "$PNR_CONFIG")" \
  DESIGN_NAME="$unit" SYNTH_NETLIST_FILES="$out/synth/$unit.v" WORK_HOME="$out/flow" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$PNR_CORES" finish > "$out/layout.log" 2>&1 ||
  fail "layout failed after $((SECONDS - start)) s, log $out/layout.log"
echo "$unit: layout in $((SECONDS - start)) s"

# equivalence of the routed netlist, run in the real folder with its inputs one folder below.
# golden_x stays free, so the netlist must match whatever an x of the reference holds.
gatesyn ref --top "$unit" "${libs[@]}" "${parameters[@]}" -o "$out/eq/in/ref.v" \
  --findings "$out/eq/in/ref.findings" -f "$RTL_F" > "$out/eq/ref.log" 2>&1 ||
  fail "reference not written, log $out/eq/ref.log"
cp "$out/flow/results/asap7/$unit/base/6_final.v" "$out/eq/in/routed.v" ||
  fail "no routed netlist"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(printf "'%s', " $CELL_LIBS $MACRO_LIBS | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['$CLOCK']"
  echo "hints: ['in/stages']"
  echo "threads: $PNR_CORES"
  echo "budget_wall_s: $EQ_BUDGET"
  echo "report_json: report.json"
} > "$out/eq/job.yaml"
start=$SECONDS
(cd "$out/eq" && eqcheck --config job.yaml > eq.log 2>&1)
status=$?
if ((status != 0)); then
  tail -5 "$out/eq/eq.log" >&2
  fail "equivalence not proved (eqcheck exit $status) after $((SECONDS - start)) s, log $out/eq/eq.log"
fi
echo "$unit: routed netlist equivalent to the RTL, proved in $((SECONDS - start)) s"
