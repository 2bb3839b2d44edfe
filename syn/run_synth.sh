#!/usr/bin/env bash
# Synthesizes a Sulmona-FHE design with ORFS on ASAP7 and times the netlist.
#
#   syn/run_synth.sh                         whole default build of sm_top
#   syn/run_synth.sh -t sm_ntt               one unit, same file list
#   syn/run_synth.sh -t sm_top -G BUTTERFLIES=4 -n b4
#
# Options: -t top module, -n run name (build/syn/<name>), -f file list
# (repeatable, default rtl/sm_top.f), -G parameter override (repeatable),
# -p number of timing paths to print, -s stage endpoint patterns for the
# timing report ("s1=s1_*/D s2=u_red/s2_*/D"), -a map with the ABC area
# script (about four times faster on multipliers), -k keep the netlist of an
# earlier run and only redo the timing.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=sm_top
name=
lists=()
params=()
paths=20
stages=
timing_only=0

while getopts "t:n:f:G:p:s:ak" opt; do
  case $opt in
    t) top=$OPTARG ;;
    n) name=$OPTARG ;;
    f) lists+=("$OPTARG") ;;
    G) params+=("$OPTARG") ;;
    p) paths=$OPTARG ;;
    s) stages=$OPTARG ;;
    a) export ABC_AREA=1 ;;
    k) timing_only=1 ;;
    *) sed -n '2,13p' "$0"; exit 2 ;;
  esac
done
[ ${#lists[@]} -eq 0 ] && lists=(rtl/sm_top.f)
name=${name:-$top}
build="$root/build/syn/$name"
mkdir -p "$build"

source "$root/syn/flow.sh"
if [ "$timing_only" -eq 1 ]; then
  prepare_sources keep
else
  prepare_sources
fi

top_params=
for param in "${params[@]}"; do
  top_params="$top_params ${param%%=*} ${param#*=}"
done
export SM_TOP=$top
export SM_NICKNAME=$name
export SM_TOP_PARAMS=$top_params

orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$build" FLOW_VARIANT=base)
results="$build/results/asap7/$name/base"

if [ "$timing_only" -eq 0 ]; then
  rm -rf "$build/results" "$build/logs" "$build/reports" "$build/objects"
  echo "synthesis of $top (${#files[@]} files) in $build"
  /usr/bin/time -v -o "$build/synth.time" "${orfs[@]}" synth > "$build/synth.log" 2>&1 ||
    { tail -40 "$build/synth.log"; echo "synthesis of $top failed"; exit 1; }
fi

# timing of the netlist at the slow corner
export SM_LIB_FILES=$("${orfs[@]}" --no-print-directory print-WC_LIB_FILES 2>/dev/null |
  sed -n "s/^WC_LIB_FILES: //p")
export SM_NETLIST="$results/1_2_yosys.v"
export SM_SDC="$root/syn/constraint.sdc"
export SM_PATHS=$paths
export SM_STAGES=$stages
export SM_REPORT="$build/timing.rpt"
export SM_SUMMARY="$build/summary.txt"
/usr/bin/time -v -o "$build/sta.time" sta -no_init -no_splash -exit "$root/syn/sta.tcl" \
  > "$build/sta.log" 2>&1 || { tail -40 "$build/sta.log"; echo "timing of $top failed"; exit 1; }

# The report must hold the unit table, the worst slack and the path list,
# with as many paths as asked for or as there are register groups.
check_summary() {
  local summary=$1 listed groups shown
  grep -q '^unit  *cells  *area um2' "$summary" || { echo "no unit table in $summary"; return 1; }
  grep -q '^total  *[0-9]' "$summary" || { echo "no total line in $summary"; return 1; }
  grep -q '^worst setup slack -\?[0-9]* ps' "$summary" ||
    { echo "no worst setup slack in $summary"; return 1; }
  listed=$(sed -n 's/^worst path per register group, \([0-9]*\) of \([0-9]*\) groups.*/\1 \2/p' "$summary")
  [ -n "$listed" ] || { echo "no path list in $summary"; return 1; }
  read -r shown groups <<< "$listed"
  [ "$shown" -eq "$(( paths < groups ? paths : groups ))" ] ||
    { echo "path list in $summary holds $shown paths, expected $paths"; return 1; }
  [ "$(sed -n '/^worst path per register group/,$p' "$summary" | tail -n +2 | grep -c -- ' -> ')" -eq "$shown" ] ||
    { echo "path list in $summary is cut short"; return 1; }
}
check_summary "$build/summary.txt" || { echo "timing report of $top is incomplete"; exit 1; }

# summary
{
  echo "design $top, run $name, parameters:${top_params:- defaults}"
  if [ -f "$build/synth.time" ]; then
    echo "synthesis: $(wall_time "$build/synth.time") wall, $(peak_memory "$build/synth.time") peak"
  fi
  echo "timing:    $(wall_time "$build/sta.time") wall, $(peak_memory "$build/sta.time") peak"
  echo
  cat "$build/summary.txt"
} | tee "$build/report.txt"
