#!/usr/bin/env bash
# Takes the reduced layout build (syn/pnr/config.mk) through ORFS to a routed
# and reported design in build/syn/pnr.
#
#   syn/run_pnr.sh              synthesis through the final report
#   syn/run_pnr.sh route        stop after detailed routing
#
# ORFS restarts from the last finished stage, so a second call resumes.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
target=${1:-finish}
name=sm_top_pnr
build="$root/build/syn/pnr"
lists=(rtl/sm_top.f)
mkdir -p "$build"

source "$root/syn/flow.sh"
if [ -f "$build/results/asap7/$name/base/1_2_yosys.v" ]; then
  prepare_sources keep
else
  prepare_sources
fi
export SM_NICKNAME=$name

orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk"
  WORK_HOME="$build" FLOW_VARIANT=base)

echo "layout of $name to $target in $build"
/usr/bin/time -v -o "$build/$target.time" "${orfs[@]}" "$target" > "$build/$target.log" 2>&1 ||
  { tail -40 "$build/$target.log"; echo "layout stopped before $target"; exit 1; }

logs="$build/logs/asap7/$name/base"
reports="$build/reports/asap7/$name/base"
echo "$target reached: $(wall_time "$build/$target.time") wall, $(peak_memory "$build/$target.time") peak"
grep -H "Elapsed time" "$logs"/*.log > "$build/stage_times.txt" || true
if [ -f "$logs/5_2_route.log" ]; then
  grep -h -i "violations\|unrouted\|overflow" "$logs/5_2_route.log" | tail -5
fi
if [ -f "$reports/6_finish.rpt" ]; then
  grep -h -A2 "report_wns\|report_tns\|report_worst_slack" "$reports/6_finish.rpt" | head -20
fi
