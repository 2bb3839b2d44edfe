#!/usr/bin/env bash
# Gate-level checks of the layout build (BUTTERFLIES = 4, LOGN_MAX = 12,
# L_MAX = 2): reset from X in Icarus, then one model case of the top-level
# bench in Verilator, both on the synthesized netlist of sm_top.
#
#   dv/gls/run.sh                        netlist of the whole layout build
#   GLS_UNITS="sm_seq sm_cmd" dv/gls/run.sh
#                                        netlists of these units, RTL for
#                                        the rest; a unit laid out with
#                                        syn/run_pnr.sh brings its own
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/gls"
params=(BUTTERFLIES=4 LOGN_MAX=12 L_MAX=2)
case_name=mulrelin_l1
seed=${SEED:-1}
units=${GLS_UNITS:-}
: "${FLOW_HOME:?FLOW_HOME must point at the ORFS flow directory}"
cells=("$FLOW_HOME"/platforms/asap7/verilog/stdcell/*RVT*.v
  "$FLOW_HOME/platforms/asap7/verilog/stdcell/empty.v")
macros="$root/syn/ram/fakeram_models.v"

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
  sources=("$netlist")
else
  build="$build/units"
  lists=(rtl/sm_top.f)
  source "$root/syn/flow.sh"
  replaced=()
  mkdir -p "$build"
  for unit in $units; do
    # the netlist of the unit's layout run, else a synthesis of its own
    netlist="$root/build/syn/pnr/${unit}_pnr/results/asap7/${unit}_pnr/base/1_2_yosys.v"
    if [ ! -f "$netlist" ]; then
      netlist="$root/build/syn/gls_units/$unit/results/asap7/$unit/base/1_2_yosys.v"
      if [ ! -f "$netlist" ]; then
        mapfile -t synth_args < <(module_params "$unit")
        "$root/syn/run_synth.sh" -N -t "$unit" -n "gls_units/$unit" -a "${synth_args[@]}" ||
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
    sources+=("$build/${unit}_gate.v" "$build/${unit}_wrap.v")
    replaced+=("$unit.v")
  done
  while read -r entry; do
    case $entry in
      incdir\ *) sources+=("+incdir+$root/${entry#incdir }") ;;
      *)
        path=${entry#file }
        [[ " ${replaced[*]} " == *" ${path##*/} "* ]] || sources+=("$root/$path")
        ;;
    esac
  done < <(read_list "$root/rtl/sm_top.f")
  sources+=("+incdir+$root/rtl")
fi
mkdir -p "$build"

# reset from X
echo "reset from X in Icarus"
icarus_sources=()
for source in "${sources[@]}"; do
  case $source in +incdir+*) icarus_sources+=("-I" "${source#+incdir+}") ;; *) icarus_sources+=("$source") ;; esac
done
defines=()
[ -z "$units" ] || defines=(-DSM_GLS_RTL_TOP)
iverilog -g2005 "${defines[@]}" -o "$build/reset.vvp" -s tb_gls_reset "$root/dv/gls/tb_gls_reset.v" \
  "${icarus_sources[@]}" "${cells[@]}" "$macros" > "$build/reset_build.log" 2>&1 ||
  { tail -20 "$build/reset_build.log"; echo "GLS FAIL: Icarus build"; exit 1; }
vvp -n "$build/reset.vvp" > "$build/reset.log" 2>&1 || true
grep "^GLS" "$build/reset.log" | head -20
grep -q "^GLS PASS" "$build/reset.log" || { echo "GLS FAIL: reset check, see $build/reset.log"; exit 1; }

# The netlists have their parameters folded in, so the parameter overrides
# of the bench and of sm_top find nothing to set there (PINNOTFOUND). Both
# are built with the netlists' values.
echo "model case $case_name, seed $seed, in Verilator"
case_dir="$build/case_${case_name}_s$seed"
python3 "$root/dv/model/gen_case.py" --case "$case_name" --out "$case_dir" --seed "$seed" \
  > "$build/case.log" 2>&1 || { tail -20 "$build/case.log"; echo "GLS FAIL: case generation"; exit 1; }
verilator_params=()
for param in "${params[@]}"; do verilator_params+=("-G$param"); done
(cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-PINNOTFOUND -j 2 \
  --timescale 1ns/1ps --top-module tb_top "${verilator_params[@]}" --Mdir "$build/obj" \
  -o tb_gls -f dv/tb/tb.f "${sources[@]}" "${cells[@]}" "$macros") > "$build/tb_build.log" 2>&1 ||
  { tail -30 "$build/tb_build.log"; echo "GLS FAIL: Verilator build"; exit 1; }
"$build/obj/tb_gls" "+case=$case_dir" "+seed=$seed" "+verilator+seed+$seed" \
  > "$build/case_run.log" 2>&1 || true
grep -E "TB (record|check|PASS|FAIL)|%Error|%Fatal|Assertion failed" "$build/case_run.log" | head -20
if grep -qE "TB FAIL|%Error|%Fatal|Assertion failed" "$build/case_run.log" ||
  ! grep -q "TB PASS" "$build/case_run.log"; then
  echo "GLS FAIL: model case $case_name, see $build/case_run.log"
  exit 1
fi
echo "GLS PASS: reset from X and model case $case_name"
