#!/usr/bin/env bash
# =============================================================================
# run_gate.sh
# Icarus build and run of the gate-level test
# =============================================================================

set -euo pipefail

usage() {
  echo "usage: $0 VARIANT NETLIST BUILD_DIR MODEL..." >&2
  echo "  VARIANT  0 (EDGE) or 1 (REACH)" >&2
  exit 2
}

[ $# -ge 4 ] || usage

variant=$1
netlist=$2
build=$3
shift 3
models=("$@")

case $variant in
  0 | 1) ;;
  *) usage ;;
esac

gate_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd -P)
testbench=$gate_dir/tb_jj_gate.v

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

[ -f "$netlist" ] || {
  echo "error: no netlist at $netlist" >&2
  exit 1
}
for model in "${models[@]}"; do
  [ -f "$model" ] || {
    echo "error: no cell model at $model (FLOW_HOME=${FLOW_HOME:-unset})" >&2
    exit 1
  }
done
mkdir -p "$build"

# The test starts from X, so a netlist with initial values is refused.
if grep -qE '^[[:space:]]*initial\b' "$netlist"; then
  echo "error: $netlist holds initial statements" >&2
  exit 1
fi

# Every instantiated cell or module must be defined in the netlist or a
# model file. An instance line starts with its type and name and an opening
# parenthesis, in the layout of both the Yosys and the OpenROAD writers.
awk '
  FNR == 1 { netlist = (FILENAME == ARGV[1]) }
  $1 == "module" || $1 == "primitive" {
    name = $2; sub(/[(;#].*/, "", name); defined[name] = 1; next
  }
  netlist && /^[[:space:]]*[A-Za-z_\\][^[:space:]]*[[:space:]]+[^[:space:]()]+[[:space:]]*\(/ {
    if ($1 !~ /^(input|output|inout|wire|reg|assign|always|initial|if|else|case|casez|casex|for|function|task|begin|end|default|integer|parameter|localparam|supply0|supply1)$/)
      used[$1]++
  }
  END {
    for (type in used) {
      total += used[type]; types++
      if (!(type in defined)) { print "missing " type " " used[type]; missing++ }
    }
    printf "netlist: %d instances of %d cell or module types, %d types without a model\n", total, types, missing
    exit missing > 0
  }' "$netlist" "${models[@]}" > "$build/cells.txt" || {
  cat "$build/cells.txt" >&2
  echo "error: cell types without a model" >&2
  exit 1
}
cat "$build/cells.txt"

# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------

peak_mb() {
  awk -F': ' '/Maximum resident set size/ { printf "%.0f", $2 / 1024 }' "$1"
}

wall_s() {
  awk -F': ' '/Elapsed \(wall clock\)/ {
    n = split($2, part, ":"); s = 0
    for (i = 1; i <= n; i++) s = s * 60 + part[i]
    printf "%.1f", s
  }' "$1"
}

# The ASAP7 sequential models carry ifnone paths that Icarus does not
# support. They only time the cells, so the warnings are counted, not shown.
if ! /usr/bin/time -v -o "$build/compile_time.txt" \
  iverilog -g2012 -o "$build/gate.vvp" -s tb_jj_gate -P tb_jj_gate.VARIANT="$variant" \
  "$testbench" "$netlist" "${models[@]}" > "$build/compile.log" 2>&1; then
  grep -v 'sorry: ifnone' "$build/compile.log" | tail -n 30 >&2
  echo "error: iverilog failed, see $build/compile.log" >&2
  exit 1
fi
ifnone=$(grep -c 'sorry: ifnone' "$build/compile.log" || true)
grep -v 'sorry: ifnone' "$build/compile.log" || true
echo "compile: $(wall_s "$build/compile_time.txt") s, peak $(peak_mb "$build/compile_time.txt") MB," \
  "$ifnone ifnone warnings"

# Lines are stamped as they arrive, so that the load of the design and the
# simulated clocks are timed apart. The testbench flushes a line at time 0.
launch=$EPOCHREALTIME
{
  if /usr/bin/time -v -o "$build/run_time.txt" vvp -n "$build/gate.vvp" 2>&1; then
    echo "vvp exit 0"
  else
    echo "vvp exit $?"
  fi
} | while IFS= read -r line; do
  echo "$EPOCHREALTIME $line"
done > "$build/sim_stamped.log"
cut -d ' ' -f 2- "$build/sim_stamped.log" | grep -v '^vvp exit ' > "$build/sim.log" || true
cat "$build/sim.log"

status=$(sed -n 's/^[0-9.]* vvp exit //p' "$build/sim_stamped.log")
started=$(awk '$2 == "gate:" && $3 == "started" { print $1; exit }' "$build/sim_stamped.log")
ended=$(awk '$2 == "GATE" && $3 == "RESULT" { print $1; exit }' "$build/sim_stamped.log")
clocks=$(sed -nE 's/^GATE RESULT .* ([0-9]+) clocks$/\1/p' "$build/sim.log" | tail -n 1)
if [ -n "$started" ] && [ -n "$ended" ] && [ -n "$clocks" ]; then
  awk -v l="$launch" -v s="$started" -v e="$ended" -v c="$clocks" 'BEGIN {
    printf "simulation: load %.1f s, %d clocks in %.1f s, %.1f clocks/s\n", s - l, c, e - s, (e > s) ? c / (e - s) : 0
  }'
fi
echo "simulation: $(wall_s "$build/run_time.txt") s in all, peak $(peak_mb "$build/run_time.txt") MB"

if [ "${status:-none}" != 0 ]; then
  echo "error: vvp exited with ${status:-no status}" >&2
  exit 1
fi
result=$(grep '^GATE RESULT ' "$build/sim.log" || true)
if [ -z "$result" ]; then
  echo "error: the simulation ended without its result line" >&2
  exit 1
fi
if [ "$(wc -l <<< "$result")" -ne 1 ] || ! grep -q '^GATE RESULT PASS ' <<< "$result"; then
  echo "error: gate-level test failed" >&2
  exit 1
fi
