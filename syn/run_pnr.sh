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
#                                    the module laid out as cell sm_modmul_t32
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
cell=${stem:-$top}
name=${cell}_pnr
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
export SM_CELL=$cell
export SM_NICKNAME=$name

# A macro block routes up to M6 and leaves its M6 straps as power pins. A
# layout with blocks takes each one's abstract and timing models and powers
# it from M7 (syn/pnr/pdn_parent.tcl). Only a block that passed is taken.
export SM_MACRO=$macro
export SM_HARD_CELLS= SM_HARD_LEFS= SM_HARD_WC_LIBS= SM_HARD_BC_LIBS= SM_HARD_GDS=
export SM_HARD_MODULES= SM_HARD_PARAM_FILES= SM_HARD_RESULTS=
# the blocks of a unit are macro layouts, and those of sm_top are units
block_setting="macro 1"
[ "$top" = sm_top ] && block_setting="macro 0"
declare -A layout_of
for block in $blocks; do
  block_build="$root/build/syn/pnr/${block}_pnr"
  block_results="$block_build/results/asap7/${block}_pnr/base"
  block_cell=$(cat "$block_build/module.txt" 2> /dev/null || true)
  if [ -z "$block_cell" ] || [ "$(tail -1 "$block_build/check.txt" 2> /dev/null)" != PASS ] ||
    [ ! -f "$block_results/$block_cell.lef" ]; then
    echo "layout of $top needs block $block, which has not passed"
    exit 1
  fi
  if [ "$(cut -d' ' -f1,2 "$block_build/setting.txt")" != "$block_setting" ]; then
    echo "block $block of $top was laid out with $(cat "$block_build/setting.txt")"
    exit 1
  fi

  # A layout is a cell of its own name (the name of its build folder), so a
  # block with another cell name comes from an older version of this script.
  if [ "$block_cell" != "$block" ]; then
    echo "block $block of $top is a cell named $block_cell; remove $block_build and lay it out again"
    exit 1
  fi
  # A block laid out before its module was recorded is a cell of its own
  # module's name, which the check above has just confirmed.
  module=$(cat "$block_build/rtl_module.txt" 2> /dev/null || echo "$block_cell")

  # Synthesis black-boxes the block under its module name and gives the black
  # box the ports of the first instance it meets, so a second layout of the
  # same module, with other parameters, could not be connected right.
  if [ -n "${layout_of[$module]:-}" ]; then
    echo "blocks ${layout_of[$module]} and $block of $top are both layouts of $module;" \
      "a unit can place one layout of a module"
    exit 1
  fi
  layout_of[$module]=$block

  SM_HARD_MODULES+=" $module"
  SM_HARD_PARAM_FILES+=" $block_build/params.txt"
  SM_HARD_RESULTS+=" $block_results"
  SM_HARD_CELLS+=" $block_cell"
  SM_HARD_LEFS+=" $block_results/$block_cell.lef"
  SM_HARD_WC_LIBS+=" $block_results/${block_cell}_WC.lib"
  SM_HARD_BC_LIBS+=" $block_results/${block_cell}_BC.lib"
  SM_HARD_GDS+=" $block_results/6_final.gds"
done
export SM_BLACKBOXES=$SM_HARD_MODULES

# The GDS of this layout takes in every block's GDS, which holds the cells of
# that block's own blocks, and KLayout silently keeps only one of two cells
# that share a name. So every hard cell below this layout, found through the
# blocks listed in each block's setting.txt, must have a name of its own.
declare -A made_in
made_in[$cell]=$build
collect_hard_cells() {
  local block_build=$1 block_cell word listing=0
  local -a words
  block_cell=$(cat "$block_build/module.txt" 2> /dev/null || true)
  if [ -z "$block_cell" ] || [ ! -f "$block_build/setting.txt" ]; then
    echo "layout of $cell merges the block in ${block_build#"$root"/}, which has no module.txt or setting.txt"
    exit 1
  fi
  if [ -n "${made_in[$block_cell]:-}" ] && [ "${made_in[$block_cell]}" != "$block_build" ]; then
    echo "layout of $cell would merge two different cells named $block_cell," \
      "from ${made_in[$block_cell]#"$root"/} and ${block_build#"$root"/}"
    exit 1
  fi
  made_in[$block_cell]=$block_build
  read -r -a words < "$block_build/setting.txt"
  for word in "${words[@]}"; do
    case $listing/$word in
      */settings) break ;;
      0/blocks) listing=1 ;;
      1/none | 0/*) ;;
      1/*) collect_hard_cells "$root/build/syn/pnr/${word}_pnr" ;;
    esac
  done
}
for block in $blocks; do
  collect_hard_cells "$root/build/syn/pnr/${block}_pnr"
done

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
if [ -f "$build/rtl_module.txt" ] && [ "$(cat "$build/rtl_module.txt")" != "$top" ]; then
  echo "$build was laid out from module $(cat "$build/rtl_module.txt"); remove it to start again"
  exit 1
fi
echo "$top" > "$build/rtl_module.txt"

# A layout under another cell name synthesizes a wrapper of that name around
# one instance of the module, which syn/pnr/canonicalize.tcl then renames.
# The wrapper is rewritten only when it changes, because ORFS would otherwise
# take the new file date as a reason to synthesize again.
if [ "$cell" != "$top" ]; then
  netlist="$build/results/asap7/$name/base/1_2_yosys.v"
  if [ -f "$netlist" ] && ! grep -q "^module $cell(" "$netlist"; then
    echo "the netlist in $build has no module $cell; remove it to start again"
    exit 1
  fi
  read -r -a pairs <<< "$SM_TOP_PARAMS"
  declarations=()
  overrides=()
  for ((index = 0; index < ${#pairs[@]}; index += 2)); do
    declarations+=("parameter ${pairs[index]} = ${pairs[index + 1]}")
    overrides+=(".${pairs[index]}(${pairs[index]})")
  done
  wrapper="$build/$cell.v"
  {
    echo "// Written by syn/run_pnr.sh for the layout of $top as cell $cell"
    (IFS=,; echo "module $cell #(${declarations[*]}) ();")
    (IFS=,; echo "  $top #(${overrides[*]}) core ();")
    echo "endmodule"
  } > "$wrapper.new"
  if cmp -s "$wrapper.new" "$wrapper"; then
    rm "$wrapper.new"
  else
    mv "$wrapper.new" "$wrapper"
  fi
  SM_VERILOG_FILES+=" $wrapper"
fi
setting="macro $macro blocks ${blocks:-none}${settings[*]:+ settings ${settings[*]}}"
if [ -f "$build/setting.txt" ] && [ "$(cat "$build/setting.txt")" != "$setting" ]; then
  echo "$build was laid out with $(cat "$build/setting.txt"); remove it to start again"
  exit 1
fi
echo "$setting" > "$build/setting.txt"
rm -f "$build/module.txt"

orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk"
  WORK_HOME="$build" FLOW_VARIANT=base "${settings[@]}")

echo "layout of $cell to $target in $build"
/usr/bin/time -v -o "$build/$target.time" "${orfs[@]}" "$target" > "$build/$target.log" 2>&1 ||
  { tail -40 "$build/$target.log"; echo "layout of $cell stopped before $target"; exit 1; }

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
      SM_STA_RESULTS=$results SM_STA_TOP=$cell SM_STA_REPORT=$reports/6_context.rpt \
      sta -no_splash -exit "$root/syn/pnr/sta_blocks.tcl" > "$build/context.log" 2>&1 ||
      { tail -20 "$build/context.log"; echo "timing of $top with its blocks stopped"; exit 1; }
    context=(--context "$reports/6_context.rpt")
  fi
  python3 "$root/syn/pnr/check.py" "${context[@]}" "$logs" "$reports" "$results" |
    tee "$build/check.txt"
  if [ "$(tail -1 "$build/check.txt")" = PASS ]; then
    "${orfs[@]}" generate_abstract > "$build/abstract.log" 2>&1 ||
      { tail -20 "$build/abstract.log"; echo "no abstract of $cell"; exit 1; }
    echo "$cell" > "$build/module.txt"
    echo "abstract of $cell written"
  fi
fi
