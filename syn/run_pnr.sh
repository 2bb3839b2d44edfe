#!/usr/bin/env bash
# Takes the reduced layout build (syn/pnr/config.mk) through ORFS to a routed
# and checked design in build/syn/pnr/<name>.
#
#   syn/run_pnr.sh                   whole sm_top through the final report
#   syn/run_pnr.sh -t sm_ntt         one unit of the reduced build
#   syn/run_pnr.sh -t sm_dma_wr      a block inside a unit
#   syn/run_pnr.sh -t sm_ntt route   stop after detailed routing
#   syn/run_pnr.sh -t sm_modmul -i sm_top.u_ntt.u_datapath.g_unit[0].u_butterfly.u_mul
#
# A unit or block is laid out with the parameters of its instance in the
# reduced sm_top, and every instance of it must have the same ones unless -i
# names the one to take.
# ORFS restarts from the last finished stage, so a second call resumes.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=sm_top
instance=
while getopts "t:i:" opt; do
  case $opt in
    t) top=$OPTARG ;;
    i) instance=$OPTARG ;;
    *) sed -n '2,14p' "$0"; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
target=${1:-finish}
name=${top}_pnr
build="$root/build/syn/pnr/$name"
lists=(rtl/sm_top.f)
mkdir -p "$build"

source "$root/syn/flow.sh"
if [ -f "$build/results/asap7/$name/base/1_2_yosys.v" ]; then
  prepare_sources keep
else
  prepare_sources
fi
export SM_TOP=$top
export SM_NICKNAME=$name

# parameters of the block where the reduced sm_top instances it
export SM_TOP_PARAMS=
if [ "$top" != sm_top ]; then
  reduced=$(sed -n 's/^SM_REDUCED_PARAMS = //p' "$root/syn/pnr/config.mk")
  SM_TOP_PARAMS=$(cd "$snapshot" &&
    python3 "$root/syn/pnr/params.py" ${instance:+--instance "$instance"} "$top" $reduced)
  echo "parameters of $top: $SM_TOP_PARAMS"
fi

# A resumed run keeps its netlist, so it must not switch to another instance.
if [ -f "$build/params.txt" ] && [ "$(cat "$build/params.txt")" != "$SM_TOP_PARAMS" ]; then
  echo "$build was synthesized with parameters $(cat "$build/params.txt"); remove it to start again"
  exit 1
fi
echo "$SM_TOP_PARAMS" > "$build/params.txt"

orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk"
  WORK_HOME="$build" FLOW_VARIANT=base)

echo "layout of $top to $target in $build"
/usr/bin/time -v -o "$build/$target.time" "${orfs[@]}" "$target" > "$build/$target.log" 2>&1 ||
  { tail -40 "$build/$target.log"; echo "layout of $top stopped before $target"; exit 1; }

logs="$build/logs/asap7/$name/base"
reports="$build/reports/asap7/$name/base"
results="$build/results/asap7/$name/base"
echo "$target reached: $(wall_time "$build/$target.time") wall, $(peak_memory "$build/$target.time") peak"
grep -H "Elapsed time" "$logs"/*.log > "$build/stage_times.txt" 2> /dev/null || true
if [ "$target" = finish ]; then
  python3 "$root/syn/pnr/check.py" "$logs" "$reports" "$results" | tee "$build/check.txt"
fi
