#!/usr/bin/env bash
# sm_dma unit bench at both AXI widths. Usage: dv/unit/dma/run.sh [seed]
set -u
cd "$(dirname "$0")/../../.."
seed=${1:-1}
build=${SM_BUILD:-build}/unit_dma
mkdir -p "$build"

rtl="rtl/common/sm_fifo.v rtl/common/sm_ram_sp.v rtl/dma/sm_dma_pool.v
     rtl/dma/sm_dma_xtab.v rtl/dma/sm_dma_gen.v rtl/dma/sm_dma_arb.v
     rtl/dma/sm_dma_rd.v rtl/dma/sm_dma_wr.v rtl/dma/sm_dma.v rtl/dma/sm_dma_chk.sv"
bench="dv/unit/dma/tb_dma_mem.sv dv/unit/dma/tb_dma_spad.sv dv/unit/dma/tb_dma.sv"

pass=0
fail=0
for width in 256 128; do
  obj=$build/w$width
  log=$build/w$width.log
  if ! verilator --binary --timing --assert -O2 -j 2 -Wno-fatal -Wno-lint -Wno-style ${SM_VERILATOR_FLAGS:-} \
      -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
      +incdir+rtl -GAXI_DATA_W=$width --top-module tb_dma --Mdir "$obj" -o tb_dma \
      $rtl $bench >"$build/w$width.build.log" 2>&1; then
    echo "build failed at AXI_DATA_W=$width, see $build/w$width.build.log"
    fail=$((fail + 1))
    continue
  fi
  "$obj/tb_dma" +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 \
    +verilator+coverage+file+"$build/w$width.cov.dat" >"$log" 2>&1
  status=$?
  grep -E '^(PASS|FAIL)|rate|transfers|interleaved|cut short|tb:|mem:|spad:|Assertion|sm_dma_chk' "$log" | head -60
  p=$(grep -c '^PASS' "$log")
  f=$(grep -c '^FAIL' "$log")
  if [ $status -ne 0 ] && [ "$f" -eq 0 ]; then
    echo "simulation at AXI_DATA_W=$width ended with status $status"
    f=1
  fi
  pass=$((pass + p))
  fail=$((fail + f))
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
