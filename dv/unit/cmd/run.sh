#!/usr/bin/env bash
# Build and run the sm_cmd unit testbench.
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="${SM_BUILD:-${BUILD:-$root/build}}/unit_cmd"
seeds=${SEEDS:-"1 2 3"}
mkdir -p "$build"
cd "$root"

# build name, then BUTTERFLIES LOGN_MAX L_MAX AXI_DATA_W AXI_ADDR_W, and the ID
# value of the multiply engine or of the rotation engine
configs=(
  "default 16 14 8 256 40 0x534D0100"
  "small 4 12 2 128 48 0x53520100"
)

total_pass=0
total_fail=0
for config in "${configs[@]}"; do
  read -r name butterflies logn_max l_max data_w addr_w id <<<"$config"
  obj="$build/$name"

  # The bench compares everything through one 256-bit helper and relies on
  # zero extension, so WIDTHEXPAND is off for the bench build only.
  if ! verilator --binary --timing --assert -Wno-WIDTHEXPAND -j 2 ${SM_VERILATOR_FLAGS:-} \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
    --top-module tb_cmd -Mdir "$obj" -o tb_cmd \
    -GBUTTERFLIES="$butterflies" -GLOGN_MAX="$logn_max" -GL_MAX="$l_max" \
    -GAXI_DATA_W="$data_w" -GAXI_ADDR_W="$addr_w" -GID_VALUE="32'h${id#0x}" \
    +incdir+rtl \
    rtl/common/sm_ram_sp.v rtl/common/sm_ram_1r1w.v rtl/cmd/sm_cmd_tables.v rtl/cmd/sm_cmd_ring.v \
    rtl/cmd/sm_cmd.v rtl/cmd/sm_cmd_chk.sv rtl/cmd/sm_cmd_ring_model_chk.sv \
    rtl/cmd/sm_cmd_ring_chk.sv rtl/common/sm_ram_1r1w_chk.sv \
    dv/unit/cmd/tb_cmd.sv >"$obj.log" 2>&1; then
    tail -40 "$obj.log"
    echo "$name: build failed"
    total_fail=$((total_fail + 1))
    continue
  fi

  for seed in $seeds; do
    vec="$obj/seed$seed"
    python3 dv/unit/cmd/gen_vectors.py --seed "$seed" --out "$vec" \
      --butterflies "$butterflies" --logn-max "$logn_max" --l-max "$l_max" \
      --data-w "$data_w" --addr-w "$addr_w" --id "$id"
    log="$vec/sim.log"
    if "$obj/tb_cmd" +vec="$vec" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$vec/sim.cov.dat" >"$log" 2>&1; then
      status=0
    else
      status=$?
    fi
    grep -E "^(FAIL|main run|%Error|\[)" "$log" | head -20 || true
    line=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$log" | tail -1 || true)
    if [ -z "$line" ] || [ "$status" -ne 0 ]; then
      echo "$name seed $seed: simulation did not finish cleanly (exit $status)"
      total_fail=$((total_fail + 1))
      continue
    fi
    echo "$name seed $seed: $line"
    total_pass=$((total_pass + $(echo "$line" | cut -d' ' -f1)))
    total_fail=$((total_fail + $(echo "$line" | cut -d' ' -f3)))
  done
done

echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
