#!/usr/bin/env bash
# Lay out the controller or one of its units with the OpenROAD flow at WC and BC.
set -euo pipefail

if [[ $# -lt 1 || $# -gt 2 ]]; then
  echo "usage: $0 TOP [full|reduced]" >&2
  exit 2
fi

root="$(cd "$(dirname "$0")/.." && pwd)"
top="$1"
size="${2:-reduced}"
case "$size" in
  full) defines="-DQDC_ASAP7" ;;
  reduced) defines="-DQDC_ASAP7 -DQDC_REDUCED" ;;
  *)
    echo "size must be full or reduced" >&2
    exit 2
    ;;
esac
run="${top}_${size}"
build="${QDC_PNR_DIR:-$root/build/pnr}"
mkdir -p "$build"
build="$(cd "$build" && pwd)"

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "FLOW_HOME must point to the OpenROAD flow" >&2
  exit 1
fi

# Yosys's abc hangs when TMPDIR is long.
export TMPDIR=/tmp

flow_vars=(
  -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$top"
  DESIGN_NICKNAME="$run"
  VERILOG_DEFINES="$defines"
  NUM_CORES="${NUM_CORES:-4}"
  WORK_HOME="$build"
  LOG_DIR="$build/logs/$run"
  OBJECTS_DIR="$build/objects/$run"
  REPORTS_DIR="$build/reports/$run"
  RESULTS_DIR="$build/results/$run"
)

cd "$build"
start=$(date +%s)
make "${flow_vars[@]}" synth

# FLOORPLAN
# A unit with many ports for its area gets a lower utilization, so that its
# pins fit along the die edge. The pin placer needs about 0.1 um of edge per
# pin on ASAP7. The edge gets 10% more, and the cell area 5% more for the tie
# cells and buffers added later.
# QDC_PNR_UTILIZATION lowers the limit for a unit whose router cannot clear
# its congestion at 40%; the README names each run that used it and why.
utilization_limit="${QDC_PNR_UTILIZATION:-40}"
stat="$build/reports/$run/synth_stat.txt"
read -r pins area < <(awk -v top="$top" '
  $0 == "=== " top " ===" { in_top = 1 }
  in_top && /port bits/ { pins = $1; in_top = 0 }
  $0 ~ "Chip area for (top )?module .." top "'"'"':" { area = $NF }
  END { print pins, area }' "$stat")
if [[ -z "$pins" || -z "$area" ]]; then
  echo "no port bits or area for $top in $stat" >&2
  exit 1
fi
utilization=$(awk -v pins="$pins" -v area="$area" -v limit="$utilization_limit" 'BEGIN {
  side = pins * 0.1 * 1.1 / 4 - 2
  fit = int(100 * area * 1.05 / (side * side))
  print (side > 0 && fit < limit) ? fit : limit }')
echo "FLOORPLAN $run pins $pins area $area utilization $utilization"

# PLACEMENT
# QDC_PNR_PLACE_DENSITY lowers the global placer's target density, which a
# lower utilization leaves at PLACE_DENSITY of syn/config.mk. The placer
# refuses a density below the core's own cell density, so the utilization
# must be lowered with it.
layout_vars=(CORE_UTILIZATION="$utilization")
if [[ -n "${QDC_PNR_PLACE_DENSITY:-}" ]]; then
  layout_vars+=(PLACE_DENSITY="$QDC_PNR_PLACE_DENSITY")
  echo "PLACEMENT $run density $QDC_PNR_PLACE_DENSITY"
fi

# QDC_PNR_LAYER_ADJUSTMENT replaces the global router's capacity adjustment on
# every routing layer, which the platform fixes at 0.25. A higher value leaves
# more tracks free for the detailed router.
if [[ -n "${QDC_PNR_LAYER_ADJUSTMENT:-}" ]]; then
  layout_vars+=(FASTROUTE_TCL="$root/syn/fastroute.tcl" ROUTING_LAYER_ADJUSTMENT="$QDC_PNR_LAYER_ADJUSTMENT")
  echo "ROUTING $run layer adjustment $QDC_PNR_LAYER_ADJUSTMENT"
fi

# The flow does not track the utilization, so every step after synthesis is
# run again.
make "${flow_vars[@]}" clean_floorplan clean_place clean_cts clean_route clean_finish

# LAYOUT
# The final report is the last step needed. The GDS merge is left out because
# the fakeram macros have no layout.
make "${flow_vars[@]}" "${layout_vars[@]}" "$build/logs/$run/6_report.log"
echo "RUNTIME $run $(( $(date +%s) - start )) s" | tee "$build/logs/$run/runtime.txt"

# CORNER REPORT
make "${flow_vars[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=pnr_report
