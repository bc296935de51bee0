#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh
# Layout of one unit and its sign-off checks
# =============================================================================

set -euo pipefail

usage() {
  echo "usage: $0 UNIT VARIANT BUILD_DIR" >&2
  echo "  UNIT     adapt, canceller, decoder, deskew, ffe_sum, frontend, monitor, pair_map," >&2
  echo "           preset_load, ref_gen, regs, seq, tail_dfe, timing, reset_sync or bit_sync" >&2
  echo "  VARIANT  edge or reach" >&2
  exit 2
}

[ $# -eq 3 ] || usage

unit=$1
variant_name=$2
build=$3

case $unit in
  adapt | canceller | decoder | deskew | ffe_sum | frontend | monitor | pair_map) ;;
  preset_load | ref_gen | regs | seq | tail_dfe | timing | reset_sync | bit_sync) ;;
  *) usage ;;
esac

case $variant_name in
  edge | reach) ;;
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

case $build/ in
  "$repo"/*)
    if ! git -C "$repo" check-ignore -q "$build/"; then
      echo "error: build folder $build is inside the repository and not ignored" >&2
      exit 2
    fi
    ;;
esac

mkdir -p "$build"
cd "$build"

# Yosys's abc can hang when TMPDIR is a long path.
export TMPDIR=/tmp

# The first argument is the variant, the second the flow variant, which keeps
# the comparison netlist of EDGE apart from the EDGE layout run.
flow() {
  local variant_name=$1
  local flow_variant=$2
  shift 2
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$syn_dir/config.mk" \
    WORK_HOME="$build" \
    FLOW_VARIANT="$flow_variant" \
    JJ_ROOT="$root" \
    JJ_UNIT="$unit" \
    JJ_VARIANT="$([ "$variant_name" = reach ] && echo 1 || echo 0)" \
    JJ_LAYOUT=1 \
    NUM_CORES="${NUM_CORES:-2}" \
    "$@"
}

# netlist of one variant without its attribute lines, which name source files
netlist() {
  sed '/^ *(\* .* \*)$/d' "$build/results/asap7/${unit}_$1/$2/1_2_yosys.v"
}

# -----------------------------------------------------------------------------
# Check script
# -----------------------------------------------------------------------------

check_tcl=$build/jj_check_layout.tcl

cat > "$check_tcl.$$" << 'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
set nets 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
    if { $unrouted <= 10 } {
      puts "jj_layout unrouted_net [$net getName]"
    }
  }
}
puts "jj_layout routed_nets $nets"
puts "jj_layout unrouted $unrouted"

proc worst_end { delay scene } {
  set ends [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1]
  if { [llength $ends] == 0 } {
    return ""
  }
  return [lindex $ends 0]
}

proc print_end { label end } {
  if { $end == "" } {
    puts "jj_layout ${label}_slack none"
    return
  }
  puts "jj_layout ${label}_slack [format %.1f [get_property $end slack]]"
  puts "jj_layout ${label}_start [get_full_name [get_property $end startpoint]]"
  puts "jj_layout ${label}_end [get_full_name [get_property $end endpoint]]"
}

print_end setup_wc [worst_end max WC]
print_end setup_bc [worst_end max BC]
print_end hold_wc [worst_end min WC]
print_end hold_bc [worst_end min BC]

set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
puts "jj_layout die_um [format %.1f [expr { double([$die dx]) / $dbu }]]\
  [format %.1f [expr { double([$die dy]) / $dbu }]]"
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP} } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
puts "jj_layout cells $cells"
puts "jj_layout area_um2 [format %.1f $area]"

report_checks -path_delay max -scenes WC -format full -fields {fanout cap slew} -digits 1
report_checks -path_delay max -scenes BC -format full -digits 1
report_checks -path_delay min -scenes BC -format full -fields {fanout cap slew} -digits 1
report_checks -path_delay min -scenes WC -format full -digits 1
report_tns -max -digits 1
report_tns -min -digits 1
report_check_types -max_slew -max_capacitance -violators
EOF
mv "$check_tcl.$$" "$check_tcl"

# -----------------------------------------------------------------------------
# Layout of one variant
# -----------------------------------------------------------------------------

layout() {
  local variant_name=$1
  local nickname=${unit}_$variant_name
  local log_dir=$build/logs/asap7/$nickname/base
  local result_dir=$build/results/asap7/$nickname/base
  local report_dir=$build/reports/asap7/$nickname/base
  local flow_log=$log_dir/jj_flow_layout.log
  local check_log=$log_dir/jj_check_layout.log
  local start elapsed

  mkdir -p "$log_dir"
  start=$(date +%s)
  if [ "${JJ_CHECK_ONLY:-0}" = 1 ]; then
    if [ ! -f "$result_dir/6_final.odb" ]; then
      echo "error: no 6_final.odb in $build for $nickname" >&2
      return 1
    fi
  elif ! flow "$variant_name" base finish > "$flow_log" 2>&1; then
    tail -n 30 "$flow_log" >&2
    echo "error: $nickname: flow failed, see $flow_log" >&2
    return 1
  fi
  elapsed=$(($(date +%s) - start))

  if ! flow "$variant_name" base run RUN_SCRIPT="$check_tcl" RUN_LOG_NAME_STEM=jj_check_layout_run \
    > "$check_log" 2>&1; then
    tail -n 30 "$check_log" >&2
    echo "error: $nickname: layout check failed, see $check_log" >&2
    return 1
  fi

  field() {
    sed -n "s/^jj_layout $1 //p" "$check_log" | head -n 1
  }

  # The router writes one entry per violation, each with a line naming its
  # type, and its log gives the count after the last iteration.
  local drc_report=$report_dir/5_route_drc.rpt
  local route_log=$log_dir/5_2_route.log
  local drc drc_log
  if [ ! -f "$drc_report" ]; then
    echo "error: $nickname: no router DRC report $drc_report" >&2
    return 1
  fi
  drc=$(grep -c "violation type" "$drc_report" || true)
  drc_log=$(sed -n 's/.*Number of violations = \([0-9]*\)\..*/\1/p' "$route_log" 2> /dev/null | tail -n 1 || true)
  if [ -z "$drc_log" ]; then
    echo "error: $nickname: no violation count in $route_log" >&2
    return 1
  fi
  if [ "$drc_log" != "$drc" ]; then
    echo "error: $nickname: router log counts $drc_log violations, its report $drc" >&2
    return 1
  fi

  local nets unrouted setup_wc setup_bc hold_wc hold_bc setup_start setup_end hold_start hold_end
  local die cells area value
  nets=$(field routed_nets)
  unrouted=$(field unrouted)
  setup_wc=$(field setup_wc_slack)
  setup_bc=$(field setup_bc_slack)
  hold_wc=$(field hold_wc_slack)
  hold_bc=$(field hold_bc_slack)
  setup_start=$(field setup_wc_start)
  setup_end=$(field setup_wc_end)
  hold_start=$(field hold_bc_start)
  hold_end=$(field hold_bc_end)
  die=$(field die_um)
  cells=$(field cells)
  area=$(field area_um2)

  for value in nets unrouted setup_wc setup_bc hold_wc hold_bc setup_start setup_end hold_start \
    hold_end die cells area; do
    if [ -z "${!value}" ] || [ "${!value}" = none ]; then
      echo "error: $nickname: $value missing from the layout check" >&2
      return 1
    fi
  done

  local verdict=met
  local failures=()
  [ "$unrouted" = 0 ] || failures+=("$unrouted unrouted nets")
  [ "$drc" = 0 ] || failures+=("$drc router DRC violations")
  if negative "$setup_wc" || negative "$setup_bc"; then
    failures+=("negative setup slack")
  fi
  if negative "$hold_wc" || negative "$hold_bc"; then
    failures+=("negative hold slack")
  fi
  [ ${#failures[@]} = 0 ] || verdict=missed

  printf '%-13s %s\n' \
    target "$nickname" \
    layout "$verdict" \
    cells "$cells" \
    area_um2 "$area" \
    die_um "$die" \
    nets "$nets" \
    unrouted "$unrouted" \
    drc "$drc" \
    wns_wc_ps "$setup_wc" \
    wns_bc_ps "$setup_bc" \
    whs_wc_ps "$hold_wc" \
    whs_bc_ps "$hold_bc" \
    setup_start "$setup_start" \
    setup_end "$setup_end" \
    hold_start "$hold_start" \
    hold_end "$hold_end" \
    flow_s "$elapsed"

  if [ "$verdict" != met ]; then
    echo "error: $nickname layout: $(IFS=,; echo "${failures[*]}")" >&2
    return 1
  fi
}

negative() {
  awk -v s="$1" 'BEGIN { exit !(s < 0) }'
}

# -----------------------------------------------------------------------------
# Variants
# -----------------------------------------------------------------------------

# REACH is laid out only when its netlist differs from the EDGE netlist,
# because most units read no field that differs between the variants. The
# EDGE netlist for the comparison is synthesized apart from the EDGE layout,
# so that the two runs of a unit can go side by side.
if [ "$variant_name" = reach ]; then
  compare_log=$build/logs/asap7/${unit}_reach/jj_compare.log
  mkdir -p "$(dirname "$compare_log")"
  if ! { flow reach base synth && flow edge compare synth; } > "$compare_log" 2>&1; then
    tail -n 30 "$compare_log" >&2
    echo "error: ${unit}_reach: synthesis for the comparison failed, see $compare_log" >&2
    exit 1
  fi
  for path in edge/compare reach/base; do
    if [ ! -s "$build/results/asap7/${unit}_${path%/*}/${path#*/}/1_2_yosys.v" ]; then
      echo "error: ${unit}_reach: no ${path%/*} netlist to compare" >&2
      exit 1
    fi
  done
  if cmp -s <(netlist edge compare) <(netlist reach base); then
    printf '%-13s %s\n' target "${unit}_reach" layout "same netlist as ${unit}_edge"
    exit 0
  fi
fi

layout "$variant_name"
