#!/usr/bin/env bash
# Lay out Roblin-ECG unit by unit with the OpenROAD flow
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=${1:-$root/build/pnr}
shift || true

# Smallest units first, by their cell count after synthesis
all_units=(
  rbl_snippet_reader
  rbl_regs
  rbl_rhythm
  rbl_lifting_engine
  rbl_signal_quality
  rbl_pacer_detector
  rbl_record_writer
  rbl_cond_engine
  rbl_tree_engine
  rbl_model_store
  rbl_beat_tracker
  rbl_qrs_detector
  rbl_decimator
)

# Lay out the unit past the flow's size limit by its child modules. The children keep their
# default parameters, which are the values that the parent passes.
declare -A children=(
  [rbl_qrs_detector]="rbl_qrs_output rbl_qrs_span rbl_qrs_search rbl_qrs_fit rbl_qrs_decision rbl_qrs_front rbl_qrs_timing"
)
child_units=" ${children[*]} "

# Expand a parent into its children and check every name before a long run
requested=("$@")
[[ ${#requested[@]} -gt 0 ]] || requested=("${all_units[@]}")
units=()
for unit in "${requested[@]}"; do
  if [[ -n ${children[$unit]:-} ]]; then
    read -ra parts <<< "${children[$unit]}"
    echo "pnr: $unit is laid out by its children ${parts[*]}"
    units+=("${parts[@]}")
  elif [[ " ${all_units[*]} " == *" $unit "* || $child_units == *" $unit "* ]]; then
    units+=("$unit")
  else
    echo "pnr: $unit is not a unit of rbl_top or a child that is laid out alone"
    exit 1
  fi
done

[[ -n ${FLOW_HOME:-} ]] || { echo "pnr: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
export RBL_ROOT=$root TMPDIR=${TMPDIR:-/tmp}
cores=${NUM_CORES:-$(nproc)}
status=0
summary=()

for unit in "${units[@]}"; do
  unit_work=$work/$unit
  mkdir -p "$unit_work"
  echo "pnr: $unit in $unit_work on $cores cores, started $(date -u +%H:%M)"

  # Run the flow to the final report, without the settings of a calling make
  if ! env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$unit_work" -f "$FLOW_HOME/Makefile" \
      DESIGN_CONFIG="$root/syn/pnr/config.mk" WORK_HOME="$unit_work" \
      RBL_UNIT="$unit" NUM_CORES="$cores" finish > "$unit_work/flow.log" 2>&1; then
    tail -20 "$unit_work/flow.log"
    echo "pnr: $unit flow failed"
    status=1
  fi

  line=$(bash "$root/syn/pnr_report.sh" "$unit_work" "$unit") || status=1
  echo "$line"
  summary+=("$(tail -1 <<< "$line")")
done

# Repeat the summary lines of every unit
printf '%s\n' "${summary[@]}"
[[ $status -eq 0 ]] && echo "pnr: PASS" || echo "pnr: FAIL"
exit $status
