#!/bin/sh
# Unit testbench of sm_bconv: vectors, Verilator builds, runs.
# Usage: dv/unit/bconv/run.sh [quick]
set -u

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
HERE=$ROOT/dv/unit/bconv
BUILD=${SM_BUILD:-$ROOT/build}/unit_bconv
RTL=$ROOT/rtl
MODE=${1:-full}

SOURCES="$RTL/common/sm_modmul.v $RTL/common/sm_modred.v $RTL/common/sm_fifo.v $RTL/common/sm_ram_1r1w.v $RTL/common/sm_ram_fifo.v $(sed -e "s|^|$ROOT/|" "$RTL/bconv/sm_bconv.f")"
CHECKERS="$RTL/bconv/sm_bconv_chk.sv $RTL/common/sm_ram_1r1w_chk.sv $RTL/common/sm_ram_fifo_chk.sv $RTL/common/sm_modred_chk.sv $RTL/common/sm_modred_all_chk.sv"

mkdir -p "$BUILD"
if [ "$MODE" = quick ]; then
  python3 "$HERE/gen_bconv.py" "$BUILD/vec" --seed 1 || exit 1
else
  python3 "$HERE/gen_bconv.py" "$BUILD/vec" --seed 1 --large || exit 1
fi

# build NAME PARAMS...
build() {
  name=$1
  shift
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -O2 -CFLAGS -O1 -j 2 -I"$RTL" -Mdir "$BUILD/obj_$name" -o tb "$@" ${SM_VERILATOR_FLAGS:-} \
      $SOURCES $CHECKERS "$HERE/tb_bconv.sv" --top-module tb_bconv \
      > "$BUILD/build_$name.log" 2>&1; then
    echo "build $name failed, see $BUILD/build_$name.log"
    exit 1
  fi
}

TOTAL_PASS=0
TOTAL_FAIL=0

# run BUILD SCENARIO SEED ARGS...
run() {
  name=$1
  scen=$2
  seed=$3
  shift 3
  log="$BUILD/run_${name}_${scen}_$seed.log"
  "$BUILD/obj_$name/tb" +vec="$BUILD/vec/$scen" +seed="$seed" "$@" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"${log%.log}.cov.dat" > "$log" 2>&1
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [ -z "$line" ]; then
    echo "$name/$scen seed $seed: no result, see $log"
    TOTAL_FAIL=$((TOTAL_FAIL + 1))
    return
  fi
  p=$(echo "$line" | cut -d' ' -f1)
  f=$(echo "$line" | cut -d' ' -f3)
  if grep -q '%Error\|Assertion failed' "$log"; then
    f=$((f + 1))
  fi
  echo "$name/$scen seed $seed: $p passed, $f failed"
  TOTAL_PASS=$((TOTAL_PASS + p))
  TOTAL_FAIL=$((TOTAL_FAIL + f))
}

build b16
run b16 l1 1
run b16 l8 1
if [ "$MODE" != quick ]; then
  run b16 l8 2 +tin=40 +tout=30 +xrdy=20 +latmax=900
  run b16 l8n14 6 +latmax=300
  run b16 l8 9 +tin=100 +tout=100 +xrdy=100 +latmax=12
  # column-pass rates against a fixed 300-cycle memory
  RATE="+latmin=300 +latmax=300 +tin=100 +tout=100 +xrdy=100"
  run b16 l1 11 $RATE
  run b16 l8 11 $RATE
  run b16 l8n14 11 $RATE
  build b4 -GBUTTERFLIES=4
  run b4 l1 3
  run b4 l8 7 +tin=95 +tout=90
  build l2 -GL_MAX=2 -GLOGN_MAX=13
  run l2 l1 8
  build b8 -GBUTTERFLIES=8 -GLOGN_MAX=12
  run b8 l1 4 +tin=60 +tout=50
  run b8 l8 5
  # rotation builds: MODUP and PCONV at l = 8 and at the layout size
  build rot -GROTATION=1
  run rot rot 12
  run rot rot 13 $RATE
  build rot_l2 -GROTATION=1 -GBUTTERFLIES=4 -GLOGN_MAX=12 -GL_MAX=2
  run rot_l2 rot_l2 14 +tin=70 +tout=60
fi

[ "$MODE" != quick ] && grep -h "^RATE" "$BUILD"/run_b16_*_11.log
echo "$TOTAL_PASS passed, $TOTAL_FAIL failed"
[ "$TOTAL_FAIL" -eq 0 ]
