#!/usr/bin/env bash
# Runs one top-level case in poppy from X, on the netlist in $GATE_NETLIST or,
# when that is empty, on the RTL. Exits 0 only when the case passes and the
# X check saw no unknown control output.
set -u

netlist=${GATE_NETLIST:-}
dir=${GATE_OUT:?}
top=${GATE_TOP:?}
case_name=${GATE_CASE:?}
seed=${GATE_SEED:?}
design_list=${GATE_DESIGN_LIST:?}
read -r -a params <<< "${GATE_PARAMS:-}"
read -r -a plusargs <<< "${GATE_PLUSARGS:-}"
read -r -a cell_models <<< "${GATE_CELL_MODELS:-}"

what=${netlist:+netlist}
what=${what:-rtl}
start=$SECONDS

finish() {
  local status=$1 verdict=$2
  local seconds=$((SECONDS - start))
  echo "exit=$status seconds=$seconds verdict=$verdict" > "$dir/result"
  if [ "$status" -eq 0 ]; then
    echo "gate test $case_name on the $what: passed in $seconds s ($verdict)"
  else
    echo "gate test $case_name on the $what: FAILED in $seconds s ($verdict), see $dir/log"
  fi
  exit "$status"
}

rm -rf "$dir"
mkdir -p "$dir"
log=$dir/log

# case files for this build
build_args=()
for param in "${params[@]}"; do
  build_args+=(--build "$param")
done
if ! python3 dv/top/gen_case.py "$dir" --case "$case_name" "${build_args[@]}" > "$log" 2>&1; then
  finish 1 "case not written"
fi

# file list: the netlist is renamed, and a shell of the RTL top's name wraps it
{
  echo rtl/anp_pkg.sv
  if [ -n "$netlist" ]; then
    for model in "${cell_models[@]}"; do
      echo "$model"
    done
    echo "-f rtl/common/models/models.f"
    echo "$dir/netlist.v"
    echo dv/gate/tb_gate_top_shell.sv
  else
    grep -v '^rtl/anp_pkg.sv$' "$design_list"
  fi
  echo "-f dv/gate/gate.f"
} > "$dir/files.f"

args=(sim -f "$dir/files.f" --top tb_top --seed "$seed" --timescale 1ns/1ps)
if [ -n "$netlist" ]; then
  [ -f "$netlist" ] || finish 1 "missing netlist $netlist"
  for model in "${cell_models[@]}"; do
    [ -f "$model" ] || finish 1 "missing cell model $model"
  done
  if ! sed -E "s/^module $top([[:space:](]|$)/module ${top}_netlist\1/" "$netlist" > "$dir/netlist.v" \
      || ! grep -q "^module ${top}_netlist" "$dir/netlist.v"; then
    finish 1 "no module $top in $netlist"
  fi
  args+=(-nospecify)
fi
for param in "${params[@]}"; do
  args+=(-G "$param")
done
args+=("+test_dir=$dir" "+case=$case_name" "${plusargs[@]}")

echo "poppy ${args[*]}" >> "$log"
poppy "${args[@]}" >> "$log" 2>&1
status=$?

summary=$(grep -E '^X check: [0-9]+ cycles checked' "$log" | tail -1)
checked=$(sed -nE 's/^X check: ([0-9]+) cycles checked.*/\1/p' <<< "$summary")
unknown=$(sed -nE 's/.*, ([0-9]+) with an unknown control output$/\1/p' <<< "$summary")
signals=$(sed -nE 's/^X check: ([A-Z_]+) unknown in.*/\1/p' "$log" | tr '\n' ' ')
case_result="case failed"
grep -qx "TEST PASSED" "$log" && case_result="case passed"
verdict="$case_result, X check ${checked:-not run} cycles, ${unknown:-?} with unknown outputs${signals:+ (${signals% })}, simulator exit $status"

# the assertion of the X check also sets the exit status, which is checked apart from the count
if [ "$status" -ne 0 ] || [ "$case_result" != "case passed" ] || [ -z "$checked" ] \
    || [ "$checked" -eq 0 ] || [ "$unknown" != 0 ]; then
  finish 1 "$verdict"
fi
finish 0 "$verdict"
