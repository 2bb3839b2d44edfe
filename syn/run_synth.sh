#!/usr/bin/env bash
# Synthesizes a Sulmona-FHE design with ORFS on ASAP7 and times the netlist.
#
#   syn/run_synth.sh -u                      whole default build, bottom-up
#   syn/run_synth.sh -t sm_ntt               one unit, same file list
#   syn/run_synth.sh -t sm_top -G BUTTERFLIES=4 -n b4
#
# Options: -t top module, -n run name (build/syn/<name>), -f file list
# (repeatable, default rtl/sm_top.f), -G parameter override (repeatable),
# -p number of timing paths to print, -s stage endpoint patterns for the
# timing report ("s1=s1_*/D s2=u_red/s2_*/D"), -a map with the ABC area
# script (about four times faster on multipliers), -k keep the netlists of an
# earlier run and only redo the timing, -u bottom-up, -j unit runs at a time
# (bottom-up), -b modules to leave as black boxes, -N netlist only.
#
# Bottom-up (-u) synthesizes every unit that sm_top instances as a run of its
# own in build/syn/<name>/<unit>, up to -j of them side by side, then sm_top
# with those units as black boxes. The netlists are joined and timed as one
# design, so the paths between units are timed as in a single run. We do this
# because Yosys maps every unit instance on its own, and a single run of the
# whole default build holds one core for several hours. The largest units
# start first. SM_UNITS can name fewer units, and the rest are then
# synthesized with the glue.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=sm_top
name=
lists=()
params=()
paths=20
stages=
timing_only=0
bottom_up=0
unit_jobs=4
blackboxes=
netlist_only=0
units=${SM_UNITS:-sm_mac sm_ntt sm_bconv sm_spad sm_dma sm_cmd sm_seq}

while getopts "t:n:f:G:p:s:akuj:b:N" opt; do
  case $opt in
    t) top=$OPTARG ;;
    n) name=$OPTARG ;;
    f) lists+=("$OPTARG") ;;
    G) params+=("$OPTARG") ;;
    p) paths=$OPTARG ;;
    s) stages=$OPTARG ;;
    a) export ABC_AREA=1 ;;
    k) timing_only=1 ;;
    u) bottom_up=1 ;;
    j) unit_jobs=$OPTARG ;;
    b) blackboxes=$OPTARG ;;
    N) netlist_only=1 ;;
    *) sed -n '2,20p' "$0"; exit 2 ;;
  esac
done
[ ${#lists[@]} -eq 0 ] && lists=(rtl/sm_top.f)
name=${name:-$top}
nickname=$(basename "$name")
build="$root/build/syn/$name"
mkdir -p "$build"

source "$root/syn/flow.sh"

top_params=
for param in "${params[@]}"; do
  top_params="$top_params ${param%%=*} ${param#*=}"
done

orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$build" FLOW_VARIANT=base)

# netlist of a run folder, empty if it has none
netlist_of() {
  ls "$1"/results/asap7/*/base/1_2_yosys.v 2>/dev/null || true
}

if [ "$bottom_up" -eq 1 ]; then
  # Every unit gets the whole parameter list of the top, overrides applied,
  # so that its netlist matches the instance whatever the unit's defaults.
  mapfile -t defaults < <(sed -n 's/^ *parameter \([A-Z_]*\) = \([0-9]*\),\?$/\1=\2/p' \
    "$(module_file "$top")")
  for param in "${params[@]}"; do
    defaults=("${defaults[@]/#${param%%=*}=*/$param}")
  done
  params=("${defaults[@]}")
  echo "build parameters: ${params[*]}"

  if [ "$timing_only" -eq 0 ]; then
    common=()
    [ "${ABC_AREA:-0}" = 1 ] && common+=(-a)
    for list in "${lists[@]}"; do common+=(-f "$list"); done
    rm -rf "$build"/sm_* "$build"/top "$build"/*.log
    echo "bottom-up synthesis of $top in $build, $unit_jobs runs at a time"
    start=$(date +%s)

    running=0
    for unit in $units; do
      mapfile -t unit_params < <(module_params "$unit")
      "$0" -N -t "$unit" -n "$name/$unit" "${common[@]}" "${unit_params[@]}" \
        > "$build/$unit.log" 2>&1 &
      running=$((running + 1))
      if [ "$running" -ge "$unit_jobs" ]; then
        wait -n || true
        running=$((running - 1))
      fi
    done
    top_args=()
    for param in "${params[@]}"; do top_args+=(-G "$param"); done
    "$0" -N -t "$top" -n "$name/top" -b "$units" "${common[@]}" "${top_args[@]}" \
      > "$build/top.log" 2>&1 || true
    wait || true
    echo "$(( ($(date +%s) - start) / 60 )) min" > "$build/synth.wall"
  fi

  netlists=()
  failed=
  for unit in $units top; do
    netlist=$(netlist_of "$build/$unit")
    if [ -n "$netlist" ]; then
      netlists+=("$netlist")
    else
      tail -20 "$build/$unit.log"
      failed="$failed $unit"
    fi
  done
  [ -z "$failed" ] || { echo "bottom-up synthesis of$failed failed"; exit 1; }

  # OpenSTA reads no parameter list on an instance. The units were
  # synthesized with the build parameters that sm_top hands down, so we check
  # those and then drop the lists from the glue.
  glue="$build/top/glue.v"
  awk -v build="${params[*]}" '
    BEGIN { n = split(build, pairs, " ")
      for (i = 1; i <= n; i++) { split(pairs[i], kv, "="); want[kv[1]] = kv[2] } }
    /^  [a-z_]+ #\($/ { inside = 1; cell = $1; print "  " cell; next }
    inside && /^  \) / { inside = 0; sub(/^  \) /, "  "); print; next }
    inside {
      if (match($0, /\.[A-Z_]+\(32.b[01]+\)/)) {
        item = substr($0, RSTART + 1, RLENGTH - 2); split(item, kv, "(")
        value = 0; bits = substr(kv[2], 5)
        for (i = 1; i <= length(bits); i++) value = value * 2 + substr(bits, i, 1)
        if ((kv[1] in want) && want[kv[1]] != value) {
          printf "%s gets %s = %d, the build has %s\n", cell, kv[1], value, want[kv[1]] > "/dev/stderr"
          bad = 1 }
      }
      next }
    { print }
    END { exit bad }' "${netlists[-1]}" > "$glue" || { echo "unit parameters differ from the build"; exit 1; }
  netlists[-1]=$glue
  export SM_NICKNAME=$nickname
else
  if [ "$timing_only" -eq 1 ]; then
    prepare_sources keep
  else
    prepare_sources
  fi
  export SM_TOP=$top
  export SM_NICKNAME=$nickname
  export SM_TOP_PARAMS=$top_params
  export SM_BLACKBOXES=$blackboxes

  if [ "$timing_only" -eq 0 ]; then
    rm -rf "$build/results" "$build/logs" "$build/reports" "$build/objects"
    echo "synthesis of $top (${#files[@]} files) in $build"
    # A black-box run stops at the netlist, because the flow's database of
    # the synthesized design cannot link modules it has no cells for.
    target=synth
    if [ "$netlist_only" -eq 1 ]; then
      target="$build/results/asap7/$nickname/base/1_2_yosys.v"
    fi
    /usr/bin/time -v -o "$build/synth.time" "${orfs[@]}" "$target" > "$build/synth.log" 2>&1 ||
      { tail -40 "$build/synth.log"; echo "synthesis of $top failed"; exit 1; }
  fi
  netlists=("$(netlist_of "$build")")
  [ -n "${netlists[0]}" ] || { echo "no netlist of $top in $build"; exit 1; }
  [ "$netlist_only" -eq 0 ] || exit 0
fi

# timing of the netlist at the slow corner
export SM_TOP=$top
export SM_LIB_FILES=$("${orfs[@]}" --no-print-directory print-WC_LIB_FILES 2>/dev/null |
  sed -n "s/^WC_LIB_FILES: //p")
export SM_NETLIST="${netlists[*]}"
export SM_SDC="$root/syn/constraint.sdc"
export SM_PATHS=$paths
export SM_STAGES=$stages
export SM_REPORT="$build/timing.rpt"
export SM_SUMMARY="$build/summary.txt"
/usr/bin/time -v -o "$build/sta.time" sta -no_init -no_splash -exit "$root/syn/sta.tcl" \
  > "$build/sta.log" 2>&1 || { tail -40 "$build/sta.log"; echo "timing of $top failed"; exit 1; }
if grep -q "Creating black box" "$build/sta.log"; then
  grep "Creating black box" "$build/sta.log" | head
  echo "timing of $top is missing modules"
  exit 1
fi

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
  elif [ -f "$build/synth.wall" ]; then
    echo "synthesis: $(cat "$build/synth.wall") wall, bottom-up"
    for unit in $units top; do
      echo "  $unit: $(wall_time "$build/$unit/synth.time") wall, $(peak_memory "$build/$unit/synth.time") peak"
    done
  fi
  echo "timing:    $(wall_time "$build/sta.time") wall, $(peak_memory "$build/sta.time") peak"
  echo
  cat "$build/summary.txt"
} | tee "$build/report.txt"
