#!/usr/bin/env bash
# Checks the ASAP7 macro tiling of sm_ram_sp, sm_ram_1r1w and sm_ram_fifo
# against plain models.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/syn/ram_check"
mkdir -p "$build"

if ! verilator --binary --timing --assert -j 2 -Wno-fatal -DSM_ASAP7_MACROS -I"$root/syn/ram" \
  --top-module tb_ram_map --Mdir "$build/obj" -o tb_ram_map \
  "$root/rtl/common/sm_ram_sp.v" "$root/rtl/common/sm_ram_1r1w.v" \
  "$root/rtl/common/sm_fifo.v" "$root/rtl/common/sm_ram_fifo.v" \
  "$root/rtl/common/sm_ram_1r1w_chk.sv" "$root/rtl/common/sm_ram_fifo_chk.sv" \
  "$root/syn/ram/fakeram_models.v" \
  "$root/syn/ram/tb_ram_map.sv" > "$build/build.log" 2>&1; then
  tail -30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"$build/obj/tb_ram_map" > "$build/run.log" 2>&1
grep -v '^- ' "$build/run.log" | grep -v ' passed, ' || true
result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run.log" || echo "0 passed, 1 failed")
echo "$result"
[[ $result == *" 0 failed" ]]
