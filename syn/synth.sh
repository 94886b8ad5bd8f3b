#!/usr/bin/env bash
# Synthesize the controller or one of its units with the OpenROAD flow and time it at the slow corner.
set -euo pipefail

if [[ $# -gt 1 ]]; then
  echo "usage: $0 [TOP]" >&2
  exit 2
fi

root="$(cd "$(dirname "$0")/.." && pwd)"
top="${1:-qdc_ddrc}"
build="${QDC_SYNTH_DIR:-$root/build/synth}"
run="$top"
defines="-DQDC_ASAP7"
if [[ "${QDC_REDUCED:-0}" == 1 ]]; then
  run="${top}_reduced"
  defines="$defines -DQDC_REDUCED"
fi
mkdir -p "$build"
build="$(cd "$build" && pwd)"

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "FLOW_HOME must point to the OpenROAD flow" >&2
  exit 1
fi

# Yosys's abc hangs when TMPDIR is long.
export TMPDIR=/tmp

# A unit is synthesized from the whole design's file list with its own top,
# so every unit sees the same sources and defines as the full build.
flow_vars=(
  -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$top"
  DESIGN_NICKNAME="$run"
  VERILOG_DEFINES="$defines"
  WORK_HOME="$build"
  LOG_DIR="$build/logs/$run"
  OBJECTS_DIR="$build/objects/$run"
  REPORTS_DIR="$build/reports/$run"
  RESULTS_DIR="$build/results/$run"
)
if [[ -n "${QDC_FILELIST:-}" ]]; then
  flow_vars+=(QDC_FILELIST="$QDC_FILELIST")
fi

# SYNTHESIS
cd "$build"
make "${flow_vars[@]}" synth

# SLOW CORNER TIMING
make "${flow_vars[@]}" run RUN_SCRIPT="$root/syn/report.tcl" RUN_LOG_NAME_STEM=timing
