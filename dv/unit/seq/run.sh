#!/bin/sh
# Build and run the sm_seq unit bench on the multiply and rotation builds; prints "N passed, M failed".
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${SM_BUILD:+$SM_BUILD/unit_seq}
BUILD=${BUILD:-$ROOT/build/unit_seq}
RTL=${RTL:-$ROOT/rtl}
SEEDS=${SEEDS:-"1 2 3"}
CONFIGS=${CONFIGS:-"14_8 12_4 14_8_rot 12_4_rot"}
mkdir -p "$BUILD"

passed=0
failed=0
for config in $CONFIGS; do
  # logn_l, or logn_l_rot for the rotation build
  logn_max=$(echo "$config" | cut -d_ -f1)
  l_max=$(echo "$config" | cut -d_ -f2)
  rotation=0
  gen_flags=
  extra_rtl=
  if [ "$(echo "$config" | cut -d_ -f3)" = rot ]; then
    rotation=1
    gen_flags=--rotation
    extra_rtl=$RTL/auto/sm_auto_galois.v
  fi
  out="$BUILD/$config"
  mkdir -p "$out"
  python3 "$ROOT/dv/unit/seq/gen.py" "$out/cases" --logn-max "$logn_max" --l-max "$l_max" $gen_flags

  if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style ${SM_VERILATOR_FLAGS:-} \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
    --top-module tb_seq -GLOGN_MAX="$logn_max" -GL_MAX="$l_max" -GROTATION="$rotation" \
    -Mdir "$out/obj" -o tb_seq -I"$RTL" \
    "$RTL/common/sm_fifo.v" \
    "$RTL/seq/sm_seq_rom.v" \
    "$RTL/seq/sm_seq_decode.v" \
    "$RTL/seq/sm_seq_expand.v" \
    "$RTL/seq/sm_seq_queue.v" \
    "$RTL/seq/sm_seq_sb.v" \
    "$RTL/seq/sm_seq_ready.v" \
    "$RTL/seq/sm_seq_xfer.v" \
    "$RTL/seq/sm_seq_retire.v" \
    "$RTL/seq/sm_seq_issue.v" \
    "$RTL/seq/sm_seq.v" \
    $extra_rtl \
    "$RTL/seq/sm_seq_chk.sv" \
    "$RTL/seq/sm_seq_order_chk.sv" \
    "$ROOT/dv/unit/seq/tb_seq.sv" > "$out/build.log" 2>&1; then
    cat "$out/build.log"
    echo "build $config failed"
    failed=$((failed + 1))
    continue
  fi

  for name in $(cat "$out/cases/cases.txt"); do
    for seed in $SEEDS; do
      log="$out/$name.$seed.log"
      timeout 600 "$out/obj/tb_seq" +case="$out/cases/$name" +seed="$seed" \
        +verilator+seed+"$seed" +verilator+rand+reset+2 \
        +verilator+coverage+file+"${log%.log}.cov.dat" > "$log" 2>&1 || true
      result=$(grep '^RESULT ' "$log" | tail -n 1)
      if [ -z "$result" ]; then
        echo "$config $name seed $seed: no result (see $log)"
        failed=$((failed + 1))
        continue
      fi
      p=$(echo "$result" | cut -d' ' -f2)
      f=$(echo "$result" | cut -d' ' -f3)
      passed=$((passed + p))
      failed=$((failed + f))
      if [ "$f" != "0" ]; then
        echo "$config $name seed $seed: FAIL (see $log)"
      fi
    done
  done
done
# utilization points under the timing model of the fake units
for perf in 14_8/relin_l8_d2_k10 14_8_rot/rot_l8_d2; do
  config=${perf%/*}
  perf_case="$BUILD/$config/cases/${perf#*/}"
  if echo " $CONFIGS " | grep -q " $config " && [ -d "$perf_case" ]; then
    log="$BUILD/$config/perf.log"
    timeout 900 "$BUILD/$config/obj/tb_seq" +case="$perf_case" +seed=1 +perf \
      +verilator+seed+1 +verilator+rand+reset+2 \
      +verilator+coverage+file+"${log%.log}.cov.dat" > "$log" 2>&1 || true
    grep '^PERF' "$log" || true
    if grep -q '^RESULT 1 0' "$log"; then
      passed=$((passed + 1))
    else
      echo "utilization check $config: FAIL (see $log)"
      failed=$((failed + 1))
    fi
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
