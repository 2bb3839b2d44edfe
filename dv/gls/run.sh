#!/usr/bin/env bash
# Gate-level checks of the layout build (BUTTERFLIES = 4, LOGN_MAX = 12,
# L_MAX = 2): reset from X in Icarus on the ASAP7 cell models, then one model
# case of the top-level bench in Verilator from random initial state. For
# Verilator, Yosys flattens each netlist with the Liberty functions of its
# cells into one plain module, which builds far faster than the cell models.
# The fakeram macros stay black boxes there and are simulated by their
# behavioural models. Every step logs its wall time and peak memory.
#
#   dv/gls/run.sh                        netlist of the whole layout build
#   GLS_UNITS="sm_seq sm_cmd" dv/gls/run.sh
#                                        netlists of these units, RTL for
#                                        the rest; a unit laid out whole
#                                        with syn/run_pnr.sh brings its own
#   GLS_RESET=flat dv/gls/run.sh         reset check on the flattened
#                                        netlist, for netlists too large for
#                                        Icarus on the cell models
#   GLS_CHECKS=reset dv/gls/run.sh       one check only (reset or case)
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/gls"
params=(BUTTERFLIES=4 LOGN_MAX=12 L_MAX=2)
case_name=mulrelin_l1
seed=${SEED:-1}
units=${GLS_UNITS:-}
checks=${GLS_CHECKS:-reset case}
reset_on=${GLS_RESET:-cells}
passed=()
jobs=${GLS_JOBS:-4}
: "${FLOW_HOME:?FLOW_HOME must point at the ORFS flow directory}"
cells=("$FLOW_HOME"/platforms/asap7/verilog/stdcell/*RVT*.v
  "$FLOW_HOME/platforms/asap7/verilog/stdcell/empty.v")
libs=("$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib*)
macros="$root/syn/ram/fakeram_models.v"

# wall time and peak memory of a step, appended to $build/times
timed() {
  local step=$1
  shift
  /usr/bin/time -a -o "$build/times" -f "GLS TIME $step: %e s, %M kB peak" "$@"
}

# Netlist with the cells' Liberty functions inlined, as one module without
# internal names. Yosys needs about 27 kB per cell for this (7.9 GB for
# sm_ntt), so the netlist of the whole layout build needs a larger machine.
flatten() {
  local netlist=$1 top=$2 name=$3 out=$4
  [ "$out" -nt "$netlist" ] && return 0
  [[ " $checks " == *" case "* || $reset_on == flat ]] || return 0
  timed "flatten $top" yosys -q -l "$out.log" -p "read_liberty -ignore_miss_func ${libs[*]};
    read_verilog -lib $macros; read_verilog $netlist; hierarchy -top $top;
    setattr -mod -unset keep_hierarchy; flatten -noscopeinfo; rename -hide w:* i:* o:* %u %d;
    rename -hide c:*; opt_clean -purge; rename $top $name; write_verilog -noattr $out.tmp" \
    > /dev/null 2>&1 && mv "$out.tmp" "$out" || { tail -20 "$out.log"; echo "GLS FAIL: flattening $top"; exit 1; }
}

# design sources: one netlist, or unit netlists in place of their RTL
sources=()
if [ -z "$units" ]; then
  run=pnr_build
  netlist="$root/build/syn/$run/results/asap7/$run/base/1_2_yosys.v"
  if [ ! -f "$netlist" ]; then
    synth_args=()
    for param in "${params[@]}"; do synth_args+=(-G "$param"); done
    "$root/syn/run_synth.sh" -t sm_top -n "$run" -a "${synth_args[@]}"
  fi
  mkdir -p "$build"
  rm -f "$build/times"
  flatten "$netlist" sm_top sm_top "$build/sm_top_flat.v"
  sources=("$netlist")
  flat_sources=("$build/sm_top_flat.v")
else
  build="$build/units/$(echo $units | tr ' ' '-')"
  lists=(rtl/sm_top.f)
  source "$root/syn/flow.sh"
  replaced=()
  mkdir -p "$build"
  rm -f "$build/times"
  for unit in $units; do
    # The netlist of the unit's layout run, else a synthesis of its own. A
    # unit layout that places laid-out blocks has them as black boxes, so
    # only a unit laid out whole brings its netlist.
    layout="$root/build/syn/pnr/${unit}_pnr"
    netlist="$layout/results/asap7/${unit}_pnr/base/1_2_yosys.v"
    if [ ! -f "$netlist" ] || [ "$(cut -d' ' -f3,4 "$layout/setting.txt" 2> /dev/null)" != "blocks none" ]; then
      netlist="$root/build/syn/gls_units/$unit/results/asap7/$unit/base/1_2_yosys.v"
      if [ ! -f "$netlist" ]; then
        mapfile -t synth_args < <(module_params "$unit")
        timed "synthesis $unit" "$root/syn/run_synth.sh" -N -t "$unit" -n "gls_units/$unit" -a "${synth_args[@]}" ||
          { echo "GLS FAIL: synthesis of $unit"; exit 1; }
      fi
    fi
    # The unit netlist is renamed and wrapped in a module that takes the
    # build parameters of sm_top, checks them and connects every port.
    sed "s/^module $unit(/module ${unit}_gate(/" "$netlist" > "$build/${unit}_gate.v"
    awk -v unit="$unit" -v checks="${params[*]}" '
      $0 ~ "^module " unit "\\(" { inside = 1; header = $0; sub("^module " unit, "", header); next }
      inside && header !~ /;$/ { header = header $0; next }
      inside && /^ *(input|output|inout) / { decls = decls $0 "\n"; name = $NF; sub(";", "", name);
        ports = ports (ports == "" ? "" : ",\n") "      ." name "(" name ")"; next }
      inside && /^endmodule/ { inside = 0 }
      END {
        print "module " unit " #("
        print "    parameter BUTTERFLIES = 16, parameter LOGN_MAX = 14, parameter L_MAX = 8,"
        print "    parameter AXI_DATA_W = 256, parameter AXI_ADDR_W = 40, parameter AXI_ID_W = 5"
        print ")" header
        printf "%s", decls
        print "  initial begin"
        split(checks, pairs, " ")
        for (i in pairs) { split(pairs[i], kv, "=");
          print "    if (" kv[1] " != " kv[2] ") begin"
          print "      $display(\"GLS FAIL: the " unit " netlist has " kv[1] " = " kv[2] ", sm_top asks for %0d\", " kv[1] ");"
          print "      $finish;"
          print "    end" }
        print "  end"
        print "  " unit "_gate u_gate (\n" ports "\n  );"
        print "endmodule"
      }' "$netlist" > "$build/${unit}_wrap.v"
    flatten "$netlist" "$unit" "${unit}_gate" "$build/${unit}_flat.v"
    sources+=("$build/${unit}_gate.v" "$build/${unit}_wrap.v")
    flat_sources+=("$build/${unit}_flat.v" "$build/${unit}_wrap.v")
    replaced+=("$unit.v")
  done
  while read -r entry; do
    case $entry in
      incdir\ *)
        sources+=("+incdir+$root/${entry#incdir }")
        flat_sources+=("+incdir+$root/${entry#incdir }")
        ;;
      *)
        path=${entry#file }
        [[ " ${replaced[*]} " == *" ${path##*/} "* ]] || {
          sources+=("$root/$path")
          flat_sources+=("$root/$path")
        }
        ;;
    esac
  done < <(read_list "$root/rtl/sm_top.f")
  sources+=("+incdir+$root/rtl")
  flat_sources+=("+incdir+$root/rtl")
fi

# reset from X
if [[ " $checks " == *" reset "* ]]; then
  echo "reset from X in Icarus, on the $reset_on netlist"
  if [ "$reset_on" = flat ]; then
    reset_sources=("${flat_sources[@]}")
  else
    reset_sources=("${sources[@]}" "${cells[@]}")
  fi
  icarus_sources=()
  for source in "${reset_sources[@]}"; do
    case $source in +incdir+*) icarus_sources+=("-I" "${source#+incdir+}") ;; *) icarus_sources+=("$source") ;; esac
  done
  defines=()
  [ -z "$units" ] || defines=(-DSM_GLS_RTL_TOP)
  timed "Icarus build" iverilog -g2005 "${defines[@]}" -o "$build/reset.vvp" -s tb_gls_reset \
    "$root/dv/gls/tb_gls_reset.v" "${icarus_sources[@]}" "$macros" > "$build/reset_build.log" 2>&1 ||
    { tail -20 "$build/reset_build.log"; echo "GLS FAIL: Icarus build"; exit 1; }
  timed "Icarus run" vvp -n "$build/reset.vvp" > "$build/reset.log" 2>&1 ||
    { tail -20 "$build/reset.log"; echo "GLS FAIL: Icarus run"; exit 1; }
  grep "^GLS" "$build/reset.log" | head -20
  grep -q "^GLS PASS" "$build/reset.log" || { echo "GLS FAIL: reset check, see $build/reset.log"; exit 1; }
  passed+=("reset from X")
fi

# The netlist of sm_top has its parameters folded in, so the parameter
# overrides of the bench find nothing to set there (PINNOTFOUND), and the
# bench is built with the netlist's values. The unit wrappers take every
# parameter, so there a PINNOTFOUND can only be a missing port.
if [[ " $checks " == *" case "* ]]; then
  echo "model case $case_name, seed $seed, in Verilator"
  case_dir="$build/case_${case_name}_s$seed"
  python3 "$root/dv/model/gen_case.py" --case "$case_name" --out "$case_dir" --seed "$seed" \
    > "$build/case.log" 2>&1 || { tail -20 "$build/case.log"; echo "GLS FAIL: case generation"; exit 1; }
  verilator_params=()
  for param in "${params[@]}"; do verilator_params+=("-G$param"); done
  waivers=()
  [ -n "$units" ] || waivers=(-Wno-PINNOTFOUND)
  # A flat unit gives hundreds of MB of C++. gcc at -Os had not finished
  # sm_ntt's after 10 minutes, so we compile at -O0 and accept a slower run.
  (cd "$root" && timed "Verilator build" verilator --binary --timing --assert -Wno-fatal "${waivers[@]}" \
    -j "$jobs" -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
    --x-initial unique --x-assign unique --timescale 1ns/1ps --top-module tb_top "${verilator_params[@]}" \
    --Mdir "$build/obj" -o tb_gls -f dv/tb/tb.f "${flat_sources[@]}" "$macros") \
    > "$build/tb_build.log" 2>&1 || { tail -30 "$build/tb_build.log"; echo "GLS FAIL: Verilator build"; exit 1; }
  ! grep -m5 "PINNOTFOUND" "$build/tb_build.log" || { echo "GLS FAIL: port not found"; exit 1; }
  run_status=0
  timed "model case" "$build/obj/tb_gls" "+case=$case_dir" "+seed=$seed" "+verilator+seed+$seed" \
    +verilator+rand+reset+2 > "$build/case_run.log" 2>&1 || run_status=$?
  grep -E "TB (record|check|PASS|FAIL)|%Error|%Fatal|Assertion failed" "$build/case_run.log" | head -20
  if [ "$run_status" -ne 0 ] || grep -qE "TB FAIL|%Error|%Fatal|Assertion failed" "$build/case_run.log" ||
    ! grep -q "TB PASS" "$build/case_run.log"; then
    echo "GLS FAIL: model case $case_name, exit status $run_status, see $build/case_run.log"
    exit 1
  fi
  passed+=("model case $case_name")
fi

[ ${#passed[@]} -gt 0 ] || { echo "GLS FAIL: no check selected in GLS_CHECKS"; exit 1; }
cat "$build/times"
echo "GLS PASS: $(IFS=,; echo "${passed[*]}" | sed 's/,/ and /g')"
