#!/usr/bin/env bash
# ============================================================================
# layout.sh : stock OpenROAD flow with laypnr
# ============================================================================

# Usage: layout.sh CONFIG WORK NETLIST SDC TARGET
set -euo pipefail

if [ $# -ne 5 ]; then
  echo "usage: $0 CONFIG WORK NETLIST SDC TARGET" >&2
  exit 2
fi
config=$(realpath "$1")
work=$(realpath -m "$2")
netlist=$(realpath "$3")
sdc=$(realpath "$4")
target=$5

: "${FLOW_HOME:?FLOW_HOME is not set}"
laypnr=$(command -v laypnr) || { echo "layout.sh: laypnr is not on PATH" >&2; exit 1; }

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config"
      WORK_HOME="$work" OPENROAD_EXE="$laypnr" SYNTH_NETLIST_FILES="$netlist"
      NUM_CORES="${NUM_CORES:-$(nproc)}")

# ============================================================================
# Synthesis results in place
# ============================================================================

# The flow would run its own synthesis again on every call, so the netlist and
# the SDC are copied to where it keeps its results, and -o marks them as new.
results=$("${flow[@]}" print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
[ -n "$results" ] || { echo "layout.sh: the flow gave no RESULTS_DIR" >&2; exit 1; }
mkdir -p "$results"
cp "$netlist" "$results/1_2_yosys.v"
cp "$sdc" "$results/1_2_yosys.sdc"

# ============================================================================
# Flow
# ============================================================================

exec "${flow[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" "$target"
