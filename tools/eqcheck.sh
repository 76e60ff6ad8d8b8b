#!/usr/bin/env bash
# Prove a routed unit netlist equal to its RTL with eqcheck.
# usage: eqcheck.sh UNIT FILE_LIST NETLIST STAGES_DIR WORK_DIR "DEFINES" LIBERTY...
# EQ_CLOCKS names the clock ports (clk), EQ_RESET a reset input held for the job's first
# cycles (rst_n), EQ_THREADS, EQ_BUDGET_S and EQ_MEM_GB the search's threads, seconds and memory.
set -euo pipefail

unit=$1
file_list=$2
netlist=$3
stages=$4
work=$5
defines=$6
shift 6
libraries=("$@")

# eqcheck wants real paths and its inputs one folder below where it runs
mkdir -p "$work/in"
work=$(realpath "$work")

define_flags=()
for name in $defines; do
  define_flags+=(-D "$name")
done
lib_flags=()
for library in "${libraries[@]}"; do
  lib_flags+=(--lib "$library")
done

gatesyn ref --top "$unit" "${lib_flags[@]}" "${define_flags[@]}" -f "$file_list" \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt"
cp "$netlist" "$work/in/net.v"
rm -rf "$work/in/stages"
cp -r "$stages" "$work/in/stages"

liberty_list=$(printf "'%s', " "${libraries[@]}")
clocks=${EQ_CLOCKS:-clk}
clock_list=$(printf "'%s', " $clocks)
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [${liberty_list%, }]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: [${clock_list%, }]"
  # A second clock port is a gated copy of clk; the pulse rule takes it for a crossing
  if [ "$(wc -w <<<"$clocks")" -gt 1 ]; then
    echo "control_rule: off"
  fi
  # Synthesis may re-encode state that the reset sets, and the search then
  # finds no partner for those registers unless both designs start from reset
  if [ -n "${EQ_RESET:-}" ]; then
    echo "reset: {${EQ_RESET}: 0}"
    echo "reset_cycles: ${EQ_RESET_CYCLES:-2}"
  fi
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "budget_wall_s: ${EQ_BUDGET_S:-3600}"
  echo "threads: ${EQ_THREADS:-4}"
  if [ -n "${EQ_MEM_GB:-}" ]; then
    echo "budget_rss_gb: ${EQ_MEM_GB}"
  fi
} >"$work/job.yaml"

cd "$work"
eqcheck --config job.yaml
