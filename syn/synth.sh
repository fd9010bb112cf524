#!/usr/bin/env bash
# ==============================================================================
# synth.sh : ASAP7 synthesis, static timing and layout
# ==============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:-/opt/orfs/flow}
stage=${STAGE:-synth}
work=${WORK:-$root/build/$stage}

top=${1:-nrc_top}
shift || true
lists=("${@:-rtl/nrc_top.f}")

# ------------------------------------------------------------------------------
# Source list
# ------------------------------------------------------------------------------
files=()
include_dirs=()

expand() {
  local line
  [[ -f $root/$1 ]] || { echo "synth: missing file list $1" >&2; exit 1; }
  while read -r line || [[ -n $line ]]; do
    case $line in
      '' | '#'* | '//'*) ;;
      -f\ *) expand "${line#-f }" ;;
      +incdir+*) include_dirs+=("$root/${line#+incdir+}") ;;
      *) files+=("$root/$line") ;;
    esac
  done <"$root/$1"
}

for list in "${lists[@]}"; do
  expand "$list"
done

# Keep the first copy of each path, since common.f is listed by several units
verilog_files=$(printf '%s\n' "${files[@]}" | awk '!seen[$0]++' | xargs)
verilog_include_dirs=$(printf '%s\n' "${include_dirs[@]}" | awk '!seen[$0]++' | xargs)

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
flow_make=(make -C "$flow" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$work"
  DESIGN_NAME="$top"
  VERILOG_FILES="$verilog_files"
  VERILOG_INCLUDE_DIRS="$verilog_include_dirs"
  NUM_CORES="${NUM_CORES:-4}")

mkdir -p "$work/reports"

# Layout runs the stock flow to the end and leaves the reports to pnr_report.py
if [[ $stage == layout ]]; then
  NRC_LAYOUT=1 "${flow_make[@]}" finish
  exit 0
fi

"${flow_make[@]}" synth

# The flow only warns when a latch is inferred
stat=$work/reports/asap7/$top/base/synth_stat.txt
if grep -qE '(DHL|DLL)x[0-9]' "$stat"; then
  echo "synth: latches in the $top netlist" >&2
  exit 1
fi

# ------------------------------------------------------------------------------
# Static timing
# ------------------------------------------------------------------------------
library_vars=$("${flow_make[@]}" print-WC_LIB_FILES print-BC_LIB_FILES)

WC_LIB_FILES=$(sed -n 's/^WC_LIB_FILES: //p' <<<"$library_vars")
BC_LIB_FILES=$(sed -n 's/^BC_LIB_FILES: //p' <<<"$library_vars")

export WC_LIB_FILES BC_LIB_FILES
export DESIGN_NAME=$top
export NETLIST=$work/results/asap7/$top/base/1_2_yosys.v
export SYNTH_STAT=$stat
export SDC_FILE=$root/syn/constraints.sdc
export REPORT_DIR=$work/reports

sta -no_init -no_splash -exit "$root/syn/sta.tcl"
