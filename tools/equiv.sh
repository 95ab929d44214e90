#!/usr/bin/env bash
# ============================================================================
# equiv.sh : eqcheck of a netlist against the RTL
# ============================================================================

# Usage: equiv.sh WORK TOP NETLIST STAGES "CLOCKS" "LIBS" SOURCES..
# SOURCES are files and .f lists as for synthesis. Exits 0 only on a proof.
set -euo pipefail

if [ $# -lt 7 ]; then
  echo "usage: $0 WORK TOP NETLIST STAGES CLOCKS LIBS SOURCES.." >&2
  exit 2
fi
work=$(realpath -m "$1")
top=$2
netlist=$(realpath "$3")
stages=$(realpath "$4")
read -r -a clocks <<< "$5"
read -r -a libs <<< "$6"
shift 6

sources=()
for source in "$@"; do
  case $source in
    *.f) sources+=(-f "$source") ;;
    *)   sources+=("$source") ;;
  esac
done

# ============================================================================
# Inputs
# ============================================================================

# eqcheck refuses inputs in its working folder and paths through links, so
# everything it reads is copied one folder below a real working folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# Macros are cells of the libraries, so the reference keeps them as boxes
# and they are compared at their pins.
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done

gatesyn ref --top "$top" -o "$work/in/ref.v" --findings "$work/in/ref.findings" \
  "${lib_args[@]}" "${sources[@]}" > "$work/ref.log" 2>&1 || { cat "$work/ref.log"; exit 1; }

# An x, an undriven net or a full_case in the RTL may take any value, which
# the netlist then need not match.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings"; then
  golden_x=dont_care
fi

# ============================================================================
# Job
# ============================================================================

# The rule against glitches and crossings cannot hold with two clocks, so it
# is off, and clock crossings are not checked here.
list() {
  local out="" item
  for item in "$@"; do out+="${out:+, }'$item'"; done
  echo "[$out]"
}

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: $(list "${libs[@]}")
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: $(list "${clocks[@]}")
control_rule: off
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: ${EQUIV_WALL_S:-1800}
JOB

cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -n 5 run.log
exit $status
