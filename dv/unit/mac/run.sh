#!/usr/bin/env bash
# Build and run the sm_mac unit testbenches on fixed seeds: the unit against a
# behavioural scratchpad on three builds and the rotation build, and the unit
# through sm_spad.
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${SM_BUILD:-$root/build}/unit_mac
seeds=${SEEDS:-"1 2 3"}
# BUTTERFLIES:LOGN_MAX, and :rot for the build without TENSOR
configs=${CONFIGS:-"16:14 8:13 4:12 16:14:rot"}
spad_configs=${SPAD_CONFIGS:-"16:14"}
mkdir -p "$build"
cd "$root"

# every shared module, so the list follows the common folder
common_sources=(rtl/common/*.v)
unit_sources=(
  rtl/mac/sm_mac_port.v
  rtl/mac/sm_mac_lane.v
  rtl/mac/sm_mac_lanes.v
  rtl/mac/sm_mac_acc.v
  rtl/mac/sm_mac_red.v
  rtl/mac/sm_mac_out.v
  rtl/mac/sm_mac_core.v
  rtl/mac/sm_mac.v
  rtl/mac/sm_mac_acc_chk.sv
  rtl/mac/sm_mac_core_chk.sv
  rtl/mac/sm_mac_chk.sv
  rtl/mac/sm_mac_port_chk.sv
  rtl/mac/sm_mac_red_chk.sv
  rtl/common/sm_modred_chk.sv
  rtl/common/sm_modred_all_chk.sv
)
spad_sources=(
  rtl/spad/sm_spad_arb.v
  rtl/spad/sm_spad_group.v
  rtl/spad/sm_spad.v
  rtl/spad/sm_spad_chk.sv
)

passed=0
failed=0

for seed in $seeds; do
  if ! python3 dv/unit/mac/gen_vectors.py --seed "$seed" --out "$build/vectors$seed.hex"; then
    echo "vector generation failed for seed $seed"
    failed=$((failed + 1))
  fi
  if ! python3 dv/unit/mac/gen_vectors.py --seed "$seed" --out "$build/vectors${seed}_rot.hex" \
      --ops 1,2 --no-tensor; then
    echo "vector generation failed for seed $seed, rotation build"
    failed=$((failed + 1))
  fi
done

# run_bench NAME TOP CONFIG SOURCES...
run_bench() {
  local name=$1 top=$2 config=$3
  shift 3
  local butterflies logn_max variant suffix= options
  IFS=: read -r butterflies logn_max variant <<<"$config"
  options=(-GBUTTERFLIES="$butterflies" -GLOGN_MAX="$logn_max")
  if [ "$variant" = rot ]; then
    options+=(-GROTATION=1)
    suffix=_rot
  fi
  local dir=$build/${name}_b${butterflies}_l${logn_max}${suffix}
  local label="BUTTERFLIES=$butterflies LOGN_MAX=$logn_max${suffix:+ ROTATION=1}"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -Irtl "${options[@]}" ${SM_VERILATOR_FLAGS:-} \
      -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
      --top-module "$top" -Mdir "$dir" -j 2 "$@" > "$dir.build.log" 2>&1; then
    echo "$name build failed: $label (see $dir.build.log)"
    failed=$((failed + 1))
    return
  fi
  local seed log status line p f
  for seed in $seeds; do
    log=$dir/seed$seed.log
    "$dir/V$top" +seed="$seed" +vectors="$build/vectors$seed$suffix.hex" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$dir/seed$seed.cov.dat" > "$log" 2>&1
    status=$?
    line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
    if [ $status -ne 0 ] || [ -z "$line" ]; then
      echo "$name $label seed $seed: run error (see $log)"
      grep -E 'FAIL|Assertion|Error' "$log" | head -5
      failed=$((failed + 1))
      continue
    fi
    p=${line%% passed*}
    f=${line#*, }
    f=${f%% failed}
    passed=$((passed + p))
    failed=$((failed + f))
    echo "$name $label seed $seed: $line"
    grep -E '^rate|waited for a grant|FAIL' "$log" | head -8
  done
}

for config in $configs; do
  run_bench mac tb_mac "$config" "${common_sources[@]}" "${unit_sources[@]}" \
    dv/unit/mac/tb_mac.sv
done
for config in $spad_configs; do
  run_bench mac_spad tb_mac_spad "$config" "${common_sources[@]}" "${unit_sources[@]}" \
    "${spad_sources[@]}" \
    dv/unit/mac/tb_mac_spad.sv
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
