#!/usr/bin/env bash
# Takes the reduced layout build (syn/pnr/config.mk) through ORFS to a routed
# and checked design in build/syn/pnr/<name>.
#
#   syn/run_pnr.sh                   whole sm_top through the final report
#   syn/run_pnr.sh -t sm_ntt         one unit of the reduced build
#   syn/run_pnr.sh -t sm_dma_wr      a block inside a unit
#   syn/run_pnr.sh -t sm_ntt route   stop after detailed routing
#   syn/run_pnr.sh -t sm_modmul -i sm_top.u_ntt.u_datapath.g_unit[0].u_butterfly.u_mul
#   syn/run_pnr.sh -m -t sm_dma_wr   a block to be placed as a macro
#   syn/run_pnr.sh -t sm_dma -b 'sm_dma_wr sm_dma_rd'
#                                    a unit with laid-out blocks as macros
#   syn/run_pnr.sh -n sm_modmul_t32 -t sm_modmul -i ...
#                                    another build folder for the same module
#   syn/run_pnr.sh -t sm_cmd -s 'MACRO_PLACE_HALO=4 4'
#                                    a floorplan setting of this layout
#
# A unit or block is laid out with the parameters of its instance in the
# reduced sm_top, and every instance of it must have the same ones unless -i
# names the one to take.
# ORFS restarts from the last finished stage, so a second call resumes.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=sm_top
instance=
stem=
macro=0
blocks=
settings=()
while getopts "t:i:n:mb:s:" opt; do
  case $opt in
    t) top=$OPTARG ;;
    i) instance=$OPTARG ;;
    n) stem=$OPTARG ;;
    m) macro=1 ;;
    b) blocks=$OPTARG ;;
    s) settings+=("$OPTARG") ;;
    *) sed -n '2,23p' "$0"; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
target=${1:-finish}
name=${stem:-$top}_pnr
build="$root/build/syn/pnr/$name"
lists=(rtl/sm_top.f)
mkdir -p "$build"

# one run at a time in a build folder, a second one waits for the first
exec 9> "$build/lock"
flock 9

source "$root/syn/flow.sh"
if [ -f "$build/results/asap7/$name/base/1_2_yosys.v" ]; then
  prepare_sources keep
else
  prepare_sources
fi
export SM_TOP=$top
export SM_NICKNAME=$name

# A macro block routes up to M6 and leaves its M6 straps as power pins. A
# layout with blocks takes each one's abstract and timing models and powers
# it from M7 (syn/pnr/pdn_parent.tcl). Only a block that passed is taken.
export SM_MACRO=$macro
export SM_HARD_CELLS= SM_HARD_LEFS= SM_HARD_WC_LIBS= SM_HARD_BC_LIBS= SM_HARD_GDS=
export SM_HARD_PARAM_FILES= SM_HARD_RESULTS=
# the blocks of a unit are macro layouts, and those of sm_top are units
block_setting="macro 1"
[ "$top" = sm_top ] && block_setting="macro 0"
for block in $blocks; do
  block_build="$root/build/syn/pnr/${block}_pnr"
  block_results="$block_build/results/asap7/${block}_pnr/base"
  cell=$(cat "$block_build/module.txt" 2> /dev/null || true)
  if [ -z "$cell" ] || [ "$(tail -1 "$block_build/check.txt" 2> /dev/null)" != PASS ] ||
    [ ! -f "$block_results/$cell.lef" ]; then
    echo "layout of $top needs block $block, which has not passed"
    exit 1
  fi
  if [ "$(cut -d' ' -f1,2 "$block_build/setting.txt")" != "$block_setting" ]; then
    echo "block $block of $top was laid out with $(cat "$block_build/setting.txt")"
    exit 1
  fi
  SM_HARD_PARAM_FILES+=" $block_build/params.txt"
  SM_HARD_RESULTS+=" $block_results"
  SM_HARD_CELLS+=" $cell"
  SM_HARD_LEFS+=" $block_results/$cell.lef"
  SM_HARD_WC_LIBS+=" $block_results/${cell}_WC.lib"
  SM_HARD_BC_LIBS+=" $block_results/${cell}_BC.lib"
  SM_HARD_GDS+=" $block_results/6_final.gds"
done
export SM_BLACKBOXES=$SM_HARD_CELLS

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
setting="macro $macro blocks ${blocks:-none}${settings[*]:+ settings ${settings[*]}}"
if [ -f "$build/setting.txt" ] && [ "$(cat "$build/setting.txt")" != "$setting" ]; then
  echo "$build was laid out with $(cat "$build/setting.txt"); remove it to start again"
  exit 1
fi
echo "$setting" > "$build/setting.txt"
rm -f "$build/module.txt"

orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk"
  WORK_HOME="$build" FLOW_VARIANT=base "${settings[@]}")

echo "layout of $top to $target in $build"
/usr/bin/time -v -o "$build/$target.time" "${orfs[@]}" "$target" > "$build/$target.log" 2>&1 ||
  { tail -40 "$build/$target.log"; echo "layout of $top stopped before $target"; exit 1; }

logs="$build/logs/asap7/$name/base"
reports="$build/reports/asap7/$name/base"
results="$build/results/asap7/$name/base"
echo "$target reached: $(wall_time "$build/$target.time") wall, $(peak_memory "$build/$target.time") peak"
grep -H "Elapsed time" "$logs"/*.log > "$build/stage_times.txt" 2> /dev/null || true
if [ "$target" = finish ]; then
  context=()
  if [ -n "$blocks" ]; then
    # timing with the blocks' own netlists and parasitics, from the standard
    # cell and RAM libraries of each corner alone
    library_list() {
      "${orfs[@]}" -s "print-$1" SM_HARD_CELLS= SM_HARD_WC_LIBS= SM_HARD_BC_LIBS= |
        sed -n "s/^$1: //p"
    }
    SM_STA_WC_LIBS=$(library_list WC_LIB_FILES) SM_STA_BC_LIBS=$(library_list BC_LIB_FILES) \
      SM_STA_RESULTS=$results SM_STA_TOP=$top SM_STA_REPORT=$reports/6_context.rpt \
      sta -no_splash -exit "$root/syn/pnr/sta_blocks.tcl" > "$build/context.log" 2>&1 ||
      { tail -20 "$build/context.log"; echo "timing of $top with its blocks stopped"; exit 1; }
    context=(--context "$reports/6_context.rpt")
  fi
  python3 "$root/syn/pnr/check.py" "${context[@]}" "$logs" "$reports" "$results" |
    tee "$build/check.txt"
  if [ "$(tail -1 "$build/check.txt")" = PASS ]; then
    "${orfs[@]}" generate_abstract > "$build/abstract.log" 2>&1 ||
      { tail -20 "$build/abstract.log"; echo "no abstract of $top"; exit 1; }
    echo "$top" > "$build/module.txt"
    echo "abstract of $top written"
  fi
fi
