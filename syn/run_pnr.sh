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
# A second call resumes from the last finished stage. If an input of the
# layout changed since its build folder was started (the RTL, the ORFS
# configuration, the constraints, the layout scripts, the parameters or the
# options), the call removes the earlier work and starts again.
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
    *) awk 'NR == 1 { next } !/^#/ { exit } { sub(/^# ?/, ""); print }' "$0"; exit 2 ;;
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

# A run that stops early must not leave the pass of an earlier run behind.
rm -f "$build/module.txt" "$build/check.txt"

source "$root/syn/flow.sh"

# RTL fingerprint over the rtl tree below a folder and the sources that the
# file lists name. A source outside the tree is hashed where it is.
rtl_fingerprint() {
  local list kind path
  {
    (cd "$1" && find rtl \( -type f -o -type l \) -print0 | LC_ALL=C sort -z | xargs -0 sha256sum) ||
      exit 1
    for list in "${lists[@]}"; do
      read_list "$root/$list" | while read -r kind path; do
        echo "$kind $path"
        case $kind/$path in
          file/rtl/*) ;;
          file//*) sha256sum "$path" ;;
          file/*) sha256sum "$root/$path" ;;
        esac
      done
    done
  } | sha256sum | cut -d' ' -f1
}
rtl=$(rtl_fingerprint "$root")

export SM_TOP=$top
export SM_CELL=$cell
export SM_NICKNAME=$name

# parameters of the block where the reduced sm_top instances it
export SM_TOP_PARAMS=
if [ "$top" != sm_top ]; then
  reduced=$(sed -n 's/^SM_REDUCED_PARAMS = //p' "$root/syn/pnr/config.mk")
  SM_TOP_PARAMS=$(cd "$root" &&
    python3 "$root/syn/pnr/params.py" ${instance:+--instance "$instance"} "$top" $reduced)
  echo "parameters of $top: $SM_TOP_PARAMS"
fi

# A layout reads the files of its blocks, and of their blocks, under a shared
# lock, so that none of them can be laid out again while this run uses them.
declare -A lock_of
lock_layout() {
  local block_build=$1 descriptor
  if [ -n "${lock_of[$block_build]:-}" ]; then
    return
  fi
  if [ ! -f "$block_build/lock" ]; then
    echo "layout of $cell needs the block in ${block_build#"$root"/}, which has not been laid out"
    exit 1
  fi
  exec {descriptor}< "$block_build/lock"
  if ! flock -n -s "$descriptor"; then
    echo "waiting for the layout in ${block_build#"$root"/}"
    flock -s "$descriptor"
  fi
  lock_of[$block_build]=$descriptor
}

# A block is placed as its abstract and timing models. A unit powers its
# blocks, whose power pins are their M6 straps, from M7
# (syn/pnr/pdn_parent.tcl), and sm_top powers its units, whose power pins are
# their M7 straps, from M8 (syn/pnr/pdn_top.tcl). Only a block that passed
# is taken.
export SM_MACRO=$macro
export SM_HARD_CELLS= SM_HARD_LEFS= SM_HARD_WC_LIBS= SM_HARD_BC_LIBS= SM_HARD_GDS=
export SM_HARD_MODULES= SM_HARD_PARAM_FILES= SM_HARD_RESULTS=
# the blocks of a unit are macro layouts, and those of sm_top are units
block_setting="macro 1"
[ "$top" = sm_top ] && block_setting="macro 0"
declare -A layout_of
for block in $blocks; do
  block_build="$root/build/syn/pnr/${block}_pnr"
  lock_layout "$block_build"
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
# Every one of them must also come from the RTL of this layout.
declare -A made_in
made_in[$cell]=$build
collect_hard_cells() {
  local block_build=$1 block_cell word listing=0
  local -a words
  lock_layout "$block_build"
  if [ "$(sed -n 's/^rtl //p' "$block_build/inputs.txt" 2> /dev/null)" != "$rtl" ]; then
    echo "layout of $cell merges the block in ${block_build#"$root"/}, which was not laid out" \
      "from the present RTL; lay it out again"
    exit 1
  fi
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

setting="macro $macro blocks ${blocks:-none}${settings[*]:+ settings ${settings[*]}}"

# inputs of the layout, one line each
layout_inputs() {
  local block block_params
  echo "rtl $rtl"
  (cd "$root" && sha256sum syn/config.mk syn/constraint.sdc syn/pnr/config.mk \
    syn/pnr/canonicalize.tcl syn/pnr/strip_params.tcl syn/pnr/pdn_parent.tcl \
    syn/pnr/pdn_top.tcl syn/pnr/signoff.tcl syn/pnr/corner_slack.tcl) |
    awk '{ print $2, $1 }' || return 1
  echo "module $top"
  echo "cell $cell"
  echo "parameters ${SM_TOP_PARAMS:-none}"
  echo "setting $setting"
  for block in $blocks; do
    block_params=$(cat "$root/build/syn/pnr/${block}_pnr/params.txt") || return 1
    echo "block $block ${block_params:-none}"
  done
}
inputs=$(layout_inputs)

# A build folder resumes only with the inputs it was started with, because
# ORFS would otherwise go on with a netlist of other RTL or settings. The
# snapshot of a fresh start must match the fingerprint that we record.
if [ -f "$build/results/asap7/$name/base/1_2_yosys.v" ] &&
  [ "$(cat "$build/inputs.txt" 2> /dev/null)" = "$inputs" ]; then
  prepare_sources keep
else
  if [ -n "$(find "$build" -mindepth 1 -maxdepth 1 ! -name lock)" ]; then
    if [ ! -f "$build/inputs.txt" ]; then
      echo "$build has no record of its inputs"
    elif [ "$(cat "$build/inputs.txt")" != "$inputs" ]; then
      changed=$(printf '%s\n' "$inputs" | awk '
        { key = $1 == "block" ? $1 " " $2 : $1 }
        NR == FNR { old[key] = $0; next }
        old[key] != $0 { print key }
        { delete old[key] }
        END { for (key in old) print key }' "$build/inputs.txt" - | sort -u | paste -sd, -)
      echo "inputs of the layout in $build changed since it was started: $changed"
    else
      echo "synthesis in $build did not finish"
    fi
    echo "removing the earlier work in $build and starting again"
    find "$build" -mindepth 1 -maxdepth 1 ! -name lock -exec rm -rf {} +
  fi
  prepare_sources
  if [ "$(rtl_fingerprint "$build/src")" != "$rtl" ]; then
    echo "the RTL changed while it was copied to $build/src; run again"
    exit 1
  fi
  printf '%s\n' "$inputs" > "$build/inputs.txt"
fi
echo "$SM_TOP_PARAMS" > "$build/params.txt"
echo "$top" > "$build/rtl_module.txt"
echo "$setting" > "$build/setting.txt"

# A layout under another cell name synthesizes a wrapper of that name around
# one instance of the module, which syn/pnr/canonicalize.tcl then renames.
# The wrapper is rewritten only when it changes, because ORFS would otherwise
# take the new file date as a reason to synthesize again.
if [ "$cell" != "$top" ]; then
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
    # The ORFS target is phony, and a rewritten LEF would make every parent
    # redo its layout from synthesis, so we run it only for a new design.
    abstract_current() {
      local file
      for file in "$results/$cell.lef" "$results/${cell}_WC.lib" "$results/${cell}_BC.lib"; do
        [ "$file" -nt "$results/6_final.odb" ] || return 1
      done
    }
    if abstract_current; then
      echo "abstract of $cell is up to date"
    else
      "${orfs[@]}" generate_abstract > "$build/abstract.log" 2>&1 ||
        { tail -20 "$build/abstract.log"; echo "no abstract of $cell"; exit 1; }
      abstract_current || { echo "generate_abstract left no new abstract of $cell"; exit 1; }
      echo "abstract of $cell written"
    fi
    echo "$cell" > "$build/module.txt"
  fi
fi
