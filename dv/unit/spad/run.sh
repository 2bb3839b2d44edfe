#!/usr/bin/env bash
# Build and run the sm_spad unit testbench on four builds and fixed seeds.
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${SM_BUILD:-$root/build}/unit_spad
seeds=${SEEDS:-"1 2 3"}
# BUTTERFLIES:LOGN_MAX, and :CLIENTS where it is not eight
configs=${CONFIGS:-"16:14 8:13 4:12 16:14:9"}
mkdir -p "$build"
cd "$root"

# every shared module, so the list follows the common folder
sources=(
  rtl/common/*.v
  rtl/spad/sm_spad_arb.v
  rtl/spad/sm_spad_group.v
  rtl/spad/sm_spad.v
  rtl/spad/sm_spad_chk.sv
  dv/unit/spad/tb_spad.sv
)

passed=0
failed=0
for config in $configs; do
  IFS=: read -r butterflies logn_max clients <<<"$config"
  clients=${clients:-8}
  dir=$build/b${butterflies}_l${logn_max}
  name="BUTTERFLIES=$butterflies LOGN_MAX=$logn_max"
  if [ "$clients" != 8 ]; then
    dir=${dir}_c${clients}
    name="$name CLIENTS=$clients"
  fi
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -Irtl -GBUTTERFLIES="$butterflies" -GLOGN_MAX="$logn_max" -GCLIENTS="$clients" \
      ${SM_VERILATOR_FLAGS:-} \
      -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
      --top-module tb_spad -Mdir "$dir" -j 2 "${sources[@]}" > "$dir.build.log" 2>&1; then
    echo "build failed: $name (see $dir.build.log)"
    failed=$((failed + 1))
    continue
  fi
  for seed in $seeds; do
    log=$dir/seed$seed.log
    "$dir/Vtb_spad" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$dir/seed$seed.cov.dat" > "$log" 2>&1
    status=$?
    line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
    if [ $status -ne 0 ] || [ -z "$line" ]; then
      echo "$name seed $seed: run error (see $log)"
      grep -E 'FAIL|Assertion|Error' "$log" | head -5
      failed=$((failed + 1))
      continue
    fi
    p=${line%% passed*}
    f=${line#*, }
    f=${f%% failed}
    passed=$((passed + p))
    failed=$((failed + f))
    echo "$name seed $seed: $line"
    grep -E 'FAIL' "$log" | head -5
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
