#!/usr/bin/env bash
# =============================================================================
# run_synth.sh
# Synthesis, floorplan and timing of one target
# =============================================================================

set -euo pipefail

usage() {
  echo "usage: $0 UNIT VARIANT BUILD_DIR [synth|floorplan]" >&2
  echo "  UNIT     decoder, tail_dfe, ffe_sum, regs, canceller, timing, deskew, seq," >&2
  echo "           err_est, monitor, frontend, pair_map, ref_gen, adapt, preset_load," >&2
  echo "           reset_sync, bit_sync or dsp" >&2
  echo "  VARIANT  edge or reach" >&2
  exit 2
}

[ $# -ge 3 ] && [ $# -le 4 ] || usage

unit=$1
variant_name=$2
build=$3
stage=${4:-floorplan}

case $unit in
  decoder | tail_dfe | ffe_sum | regs | canceller | timing | deskew | seq | err_est | monitor) ;;
  frontend | pair_map | ref_gen | adapt | preset_load | reset_sync | bit_sync | dsp) ;;
  *) usage ;;
esac

case $variant_name in
  edge) variant=0 ;;
  reach) variant=1 ;;
  *) usage ;;
esac

case $stage in
  synth) odb=1_synth.odb sdc=1_synth.sdc ;;
  floorplan) odb=2_floorplan.odb sdc=2_floorplan.sdc ;;
  *) usage ;;
esac

syn_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd -P)
repo=$(dirname "$syn_dir")
root=$(realpath -m "${JJ_ROOT:-$repo}")

: "${FLOW_HOME:?FLOW_HOME is not set}"

# -----------------------------------------------------------------------------
# Build folder
# -----------------------------------------------------------------------------

build=$(realpath -m "$build")

# A folder inside the repository is accepted only when git ignores it.
case $build/ in
  "$repo"/*)
    if ! git -C "$repo" check-ignore -q "$build/"; then
      echo "error: build folder $build is inside the repository and not ignored" >&2
      exit 2
    fi
    ;;
esac

nickname=${unit}_${variant_name}
log_dir=$build/logs/asap7/$nickname/base
stat=$build/reports/asap7/$nickname/base/synth_stat.txt
mkdir -p "$build" "$log_dir"

# Yosys's abc can hang when TMPDIR is a long path.
export TMPDIR=/tmp

flow=(make -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$syn_dir/config.mk"
  WORK_HOME="$build"
  JJ_ROOT="$root"
  JJ_UNIT="$unit"
  JJ_VARIANT="$variant"
  NUM_CORES="${NUM_CORES:-2}")

# -----------------------------------------------------------------------------
# Flow
# -----------------------------------------------------------------------------

cd "$build"

# JJ_TIMING_ONLY=1 times the stage's existing database without running the
# flow, because make would rebuild it after any change to the configuration.
flow_log=$log_dir/jj_flow_$stage.log
start=$(date +%s)
if [ "${JJ_TIMING_ONLY:-0}" = 1 ]; then
  [ -f "$build/results/asap7/$nickname/base/$odb" ] || {
    echo "error: no $odb in $build" >&2
    exit 1
  }
elif ! "${flow[@]}" "$stage" > "$flow_log" 2>&1; then
  tail -n 30 "$flow_log" >&2
  echo "error: flow failed at $stage, see $flow_log" >&2
  exit 1
fi
elapsed=$(($(date +%s) - start))

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------

timing_tcl=$log_dir/jj_timing_$stage.tcl
timing_log=$log_dir/jj_timing_$stage.log

# Recovery, removal and the clear-to-output arcs stay off, because the reset
# nets have no buffers before placement. Only data pins are timed, setup and
# hold at both corners.
cat > "$timing_tcl" << 'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(JJ_ODB) $::env(JJ_SDC)
set sta_recovery_removal_checks_enabled 0
set sta_preset_clear_arcs_enabled 0

proc worst_end { delay scene args } {
  set ends [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 {*}$args]
  if { [llength $ends] == 0 } {
    return ""
  }
  return [lindex $ends 0]
}

proc logic_depth { end } {
  set start [get_property $end startpoint]
  set launch ""
  if { ![get_property $start is_port] } {
    set launch [get_full_name [get_cells -of_objects $start]]
  }
  set depth 0
  foreach point [get_property $end points] {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] || [get_property $pin direction] != "output" } {
      continue
    }
    if { [get_full_name [get_cells -of_objects $pin]] != $launch } {
      incr depth
    }
  }
  return $depth
}

proc print_end { label end } {
  if { $end == "" } {
    puts "jj_timing ${label}_slack none"
    return
  }
  puts "jj_timing ${label}_slack [format %.1f [get_property $end slack]]"
  puts "jj_timing ${label}_start [get_full_name [get_property $end startpoint]]"
  puts "jj_timing ${label}_end [get_full_name [get_property $end endpoint]]"
  puts "jj_timing ${label}_depth [logic_depth $end]"
}

print_end worst [worst_end max WC]
print_end internal [worst_end max WC -from [all_registers] -to [all_registers]]
print_end setup_bc [worst_end max BC]
print_end hold_wc [worst_end min WC]
print_end hold_bc [worst_end min BC]

# worst path ending in each unit of the top, the top's own flip-flops as "top"
set unit_pins [dict create]
foreach pin [all_registers -data_pins] {
  set instance [get_full_name [get_cells -of_objects $pin]]
  set unit top
  if { [string first / $instance] > 0 } {
    set unit [lindex [split $instance /] 0]
  }
  dict lappend unit_pins $unit $pin
}
foreach unit [lsort [dict keys $unit_pins]] {
  set end [worst_end max WC -to [dict get $unit_pins $unit]]
  if { $end != "" } {
    puts "jj_timing unit $unit [format %.1f [get_property $end slack]]\
      [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]"
  }
  set end [worst_end min BC -to [dict get $unit_pins $unit]]
  if { $end != "" } {
    puts "jj_timing unit_hold $unit [format %.1f [get_property $end slack]]\
      [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]"
  }
}

# cells, area and flip-flops of each unit, and of each FIR and lane part kept
# inside a unit
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set counted 0
foreach inst [$block getInsts] {
  set path [split [$inst getName] /]
  set keys [list top]
  if { [llength $path] > 1 } {
    set keys [list [lindex $path 0]]
    set part own
    if { [llength $path] > 2 && [regexp {(^|\.)(u_fir|u_lanes)$} [lindex $path 1] -> dot kind] } {
      set part $kind
    }
    lappend keys "[lindex $path 0] $part"
  }
  set master [$inst getMaster]
  set name [$master getName]
  if { ![info exists master_area($name)] } {
    set master_area($name) [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
    set master_flop($name) [regexp {DFF} $name]
  }
  foreach key $keys {
    if { ![info exists cell_count($key)] } {
      set cell_count($key) 0
      set cell_area($key) 0.0
      set flop_count($key) 0
    }
    incr cell_count($key)
    set cell_area($key) [expr { $cell_area($key) + $master_area($name) }]
    incr flop_count($key) $master_flop($name)
  }
  incr counted
}
puts "jj_timing counted_cells $counted"
foreach key [lsort [array names cell_count]] {
  set label [expr { [llength $key] == 1 ? "size" : "part" }]
  puts "jj_timing $label $key $cell_count($key) [format %.1f $cell_area($key)] $flop_count($key)"
}

report_checks -path_delay max -scenes WC -format full -fields {fanout} -digits 1
report_checks -path_delay max -scenes WC -format full -fields {fanout} -digits 1 \
  -from [all_registers] -to [all_registers]
report_checks -path_delay min -scenes BC -format full -fields {fanout} -digits 1
report_checks -path_delay min -scenes WC -format full -fields {fanout} -digits 1
report_tns -max -digits 1
report_tns -min -digits 1
EOF

if ! JJ_ODB=$odb JJ_SDC=$sdc "${flow[@]}" run RUN_SCRIPT="$timing_tcl" \
  RUN_LOG_NAME_STEM=jj_timing_run > "$timing_log" 2>&1; then
  tail -n 30 "$timing_log" >&2
  echo "error: timing report failed, see $timing_log" >&2
  exit 1
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

field() {
  sed -n "s/^jj_timing $1 //p" "$timing_log" | head -n 1
}

slack=$(field worst_slack)
startpoint=$(field worst_start)
endpoint=$(field worst_end)
depth=$(field worst_depth)
internal=$(field internal_slack)
internal_depth=$(field internal_depth)
setup_bc=$(field setup_bc_slack)
hold_wc=$(field hold_wc_slack)
hold_bc=$(field hold_bc_slack)
hold_start=$(field hold_bc_start)
hold_end=$(field hold_bc_end)
counted=$(field counted_cells)
cells=$(sed -nE 's/^ *([0-9]+)( +[0-9.eE+-]+)? +cells$/\1/p' "$stat" 2> /dev/null | tail -n 1)
area=$(sed -nE "s/^ *Chip area for (top )?module '.*': ([0-9.]+)$/\2/p" "$stat" 2> /dev/null | tail -n 1)

# standard-cell area after the floorplan's repair, tie cells included
fp_area=-
if [ "$stage" = floorplan ]; then
  fp_area=$(sed -nE 's/^Design area ([0-9.]+) um\^2.*/\1/p' "$log_dir/2_1_floorplan.log" 2> /dev/null | tail -n 1)
fi

for value in slack startpoint endpoint depth internal internal_depth setup_bc hold_wc hold_bc \
  hold_start hold_end counted cells area fp_area; do
  if [ -z "${!value}" ] || [ "${!value}" = none ]; then
    echo "error: $value missing from the reports" >&2
    exit 1
  fi
done

# Before the floorplan every cell of the report belongs to a unit, so the
# unit sums must add up to the count of synth_stat.txt.
if [ "$stage" = synth ] && [ "$counted" != "$cells" ]; then
  echo "error: $counted cells in the database against $cells in synth_stat.txt" >&2
  exit 1
fi

negative() {
  awk -v s="$1" 'BEGIN { exit !(s < 0) }'
}

setup_verdict=met
hold_verdict=met
if negative "$slack" || negative "$setup_bc"; then
  setup_verdict=violated
fi
if negative "$hold_wc" || negative "$hold_bc"; then
  hold_verdict=violated
fi

printf '%-15s %s\n' \
  target "$nickname" \
  stage "$stage" \
  setup "$setup_verdict" \
  hold "$hold_verdict" \
  wns_wc_ps "$slack" \
  wns_bc_ps "$setup_bc" \
  whs_wc_ps "$hold_wc" \
  whs_bc_ps "$hold_bc" \
  reg2reg_wc_ps "$internal" \
  reg2reg_depth "$internal_depth" \
  startpoint "$startpoint" \
  endpoint "$endpoint" \
  logic_depth "$depth" \
  hold_start "$hold_start" \
  hold_end "$hold_end" \
  cells "$cells" \
  area_um2 "$area" \
  fp_area_um2 "$fp_area" \
  flow_s "$elapsed"

# unit, worst slack of the paths ending in it, start, end
sed -n 's/^jj_timing unit /unit           /p' "$timing_log"
sed -n 's/^jj_timing unit_hold /unit_hold      /p' "$timing_log"

# unit or part, cells, area in um2, flip-flops
sed -n 's/^jj_timing size /unit_size      /p' "$timing_log"
sed -n 's/^jj_timing part /unit_part      /p' "$timing_log"

if [ "$setup_verdict" != met ] || [ "$hold_verdict" != met ]; then
  echo "error: $nickname $stage: setup $setup_verdict, hold $hold_verdict" >&2
  exit 1
fi
