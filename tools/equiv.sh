#!/usr/bin/env bash
# Proves one netlist equal to its RTL, or to another netlist, with eqcheck.
# Exits 0 only on a proof; the verdict and time are also written to $EQUIV_DIR/result.
set -u

name=${EQUIV_NAME:?}
top=${EQUIV_TOP:?}
netlist=${EQUIV_NETLIST:?}
stages=${EQUIV_STAGES:-}
reference=${EQUIV_REFERENCE:-}
golden=${EQUIV_GOLDEN:-}
mode=${EQUIV_MODE:-replace}
dir=${EQUIV_DIR:?}
design_list=${EQUIV_DESIGN_LIST:?}
wall=${EQUIV_WALL_S:-3600}
threads=${EQUIV_THREADS:-2}
rss_gb=${EQUIV_RSS_GB:-8}
clocks=${EQUIV_CLOCKS:-clk}
reset=${EQUIV_RESET:-}
reset_cycles=${EQUIV_RESET_CYCLES:-2}
unset_registers=${EQUIV_UNSET_REGISTERS:-}
extra_note=${EQUIV_NOTE:-}
read -r -a libs <<< "${EQUIV_LIBS:?}"
read -r -a params <<< "${EQUIV_PARAMS:-}"

start=$SECONDS

finish() {
  local status=$1 verdict=$2
  local seconds=$((SECONDS - start))
  echo "exit=$status seconds=$seconds verdict=$verdict" > "$dir/result"
  if [ "$status" -eq 0 ]; then
    echo "equiv $name: passed in $seconds s ($verdict)"
  else
    echo "equiv $name: FAILED in $seconds s ($verdict), see $dir"
  fi
  exit "$status"
}

# eqcheck refuses paths through links and inputs in its own folder
dir=$(realpath -m "$dir")
rm -rf "$dir"
mkdir -p "$dir/in"

for input in "$netlist" "$design_list" "${libs[@]}" ${golden:+"$golden"}; do
  [ -f "$input" ] || finish 1 "missing $input"
done
[ -z "$stages" ] || [ -d "$stages" ] || finish 1 "missing stages folder $stages"

# reference: the RTL, one written beforehand with black boxes, or a netlist
if [ -n "$golden" ]; then
  touch "$dir/in/ref.findings"
elif [ -n "$reference" ]; then
  for file in ref.v ref.v.boxes ref.findings; do
    cp "$reference/$file" "$dir/in/$file" || finish 1 "missing $reference/$file"
  done
else
  ref_args=(ref --top "$top" -D ANP_SYNTH_MACROS)
  for param in "${params[@]}"; do
    ref_args+=(-G "$param")
  done
  for lib in "${libs[@]}"; do
    ref_args+=(--lib "$lib")
  done
  ref_args+=(--findings "$dir/in/ref.findings" -o "$dir/in/ref.v" -f "$design_list")
  if ! gatesyn "${ref_args[@]}" > "$dir/ref.log" 2>&1; then
    finish 1 "reference not written"
  fi
fi

# fill, tap and decap cells have no pins and no logic, but no_guess refuses any cell it drops
copy_netlist() {
  awk -v out="$3" '
    /^[[:space:]]*(TAPCELL|FILLER|DECAP)[A-Za-z0-9]*_ASAP7_75t_[A-Z]+[[:space:]]+[^[:space:]]+[[:space:]]*\([[:space:]]*\)[[:space:]]*;[[:space:]]*$/ {
      dropped[$1]++
      next
    }
    { print }
    END { for (cell in dropped) print cell, dropped[cell] > out }
  ' "$1" > "$2"
}
copy_netlist "$netlist" "$dir/in/netlist.v" "$dir/physical.txt" || finish 1 "netlist not copied"
touch "$dir/physical.txt"
physical=$(awk '{ n += $2 } END { print n + 0 }' "$dir/physical.txt")

inputs="  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']"
cell_form="coarse_cells: true"
if [ -n "$golden" ]; then
  copy_netlist "$golden" "$dir/in/golden.v" "$dir/golden_physical.txt" || finish 1 "reference netlist not copied"
  inputs="  - ['in/golden.v']
  - ['in/netlist.v']"
  cell_form="coarse_cells: false"
fi

hints=""
if [ -n "$stages" ]; then
  cp -r "$stages" "$dir/in/stages"
  hints="hints: ['in/stages']"
fi

# an x of the reference (such as an array read past its end) may take any value
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$dir/in/ref.findings"; then
  golden_x=dont_care
fi

quote_list() {
  local item out=""
  for item in "$@"; do
    out+="${out:+, }'$item'"
  done
  echo "[$out]"
}

read -r -a clock_list <<< "$clocks"

# a named reset, as NAME=VALUE words, becomes a map held for reset_cycles ticks
reset_lines=""
if [ -n "$reset" ]; then
  read -r -a reset_list <<< "$reset"
  reset_map=""
  for item in "${reset_list[@]}"; do
    [[ $item =~ ^([A-Za-z_][A-Za-z0-9_]*)=([01])$ ]] || finish 1 "reset $item is not NAME=0 or NAME=1"
    reset_map+="${reset_map:+, }${BASH_REMATCH[1]}: ${BASH_REMATCH[2]}"
  done
  reset_lines="reset: {$reset_map}
reset_cycles: $reset_cycles"
fi
cat > "$dir/job.yaml" <<EOF
input_paths:
$inputs
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: $(quote_list "${libs[@]}")
mode: $mode
golden_x: $golden_x
$cell_form
no_guess: true
clock: $(quote_list "${clock_list[@]}")
$hints
budget_wall_s: $wall
budget_rss_gb: $rss_gb
threads: $threads
report_json: report.json
log_file: eqcheck.log
EOF
if [ -n "$reset_lines" ]; then
  echo "$reset_lines" >> "$dir/job.yaml"
fi
if [ -n "$unset_registers" ]; then
  [ -n "$reset" ] || finish 1 "unset registers $unset_registers named without a reset"
  echo "unset_registers: $unset_registers" >> "$dir/job.yaml"
fi

# the outer limit only catches a run that ignores its own budget
(cd "$dir" && timeout $((wall + 300)) eqcheck --config job.yaml > run.log 2>&1)
status=$?

cells=$(grep -cE '^[[:space:]]*([A-Za-z0-9_]+_ASAP7_75t_[A-Z]+|fake(ram|regfile)[0-9a-z_]+)[[:space:]]' "$dir/in/netlist.v")
macros=$(grep -cE '^[[:space:]]*fake(ram|regfile)[0-9a-z_]+[[:space:]]' "$dir/in/netlist.v")
note="$cells instances, $macros macros, $physical physical-only dropped, golden_x $golden_x"
if [ -n "$golden" ]; then
  note+=", mode $mode against the netlist $golden"
fi
if [ -n "$reset" ]; then
  note+=", reset $reset for $reset_cycles cycles"
fi
if [ -n "$unset_registers" ]; then
  note+=", unset registers $unset_registers"
fi
if [ -n "$extra_note" ]; then
  note+=", $extra_note"
fi
peak=$(grep -oE '"peak_rss_mb":[0-9.]+' "$dir/report.json" 2>/dev/null | cut -d: -f2)
note+=", peak ${peak:-unknown} MB of $rss_gb GB"
case $status in
  0) finish 0 "equivalent, $note" ;;
  1) finish 1 "not equivalent, $note" ;;
  2) finish 1 "no answer, $note" ;;
  3) finish 1 "netlist refused, $note" ;;
  4) finish 1 "job, library or reference refused" ;;
  124) finish 1 "timed out after $((wall + 300)) s" ;;
  *) finish 1 "checker exit $status" ;;
esac
