#!/usr/bin/env bash
# Unit testbench of sm_auto and sm_auto_galois.
# Usage: dv/unit/auto/run.sh [quick|long]
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${SM_BUILD:-${BUILD:-$root/build}}/unit_auto
mode=${1:-quick}
mkdir -p "$build"

# LOGN_MAX:SEED:VECTOR OPTIONS
case $mode in
  quick)
    runs="14:1:"
    limit=300
    ;;
  long)
    runs="14:1:--long 14:2:--long 14:3: 13:4:--long 12:5:"
    limit=1800
    ;;
  *)
    echo "unknown mode $mode"
    echo "0 passed, 1 failed"
    exit 1
    ;;
esac

# read_list FILE ARRAY: files relative to the repository, +incdir+ as -I
read_list() {
  local -n list=$2
  local line
  [ -f "$1" ] || return
  while read -r line; do
    case $line in
      '' | '#'* | '//'*) ;;
      +incdir+*) list+=("-I$root/${line#+incdir+}") ;;
      [-+]*) list+=("$line") ;;
      *) list+=("$root/$line") ;;
    esac
  done < "$1"
}

# RTL list, then the shared modules and the Galois unit if the list leaves them out
sources=()
read_list "$root/rtl/auto/sm_auto.f" sources
for file in "$root"/rtl/common/*.v "$root/rtl/auto/sm_auto_galois.v"; do
  case " ${sources[*]} " in
    *" $file "*) ;;
    *) [ -f "$file" ] && sources+=("$file") ;;
  esac
done
checkers=()
read_list "$root/rtl/auto/sm_auto_chk.f" checkers

passed=0
failed=0
built=""

for run in $runs; do
  IFS=: read -r logn_max seed options <<<"$run"
  name=l$logn_max
  dir=$build/$name
  vectors=$build/vectors_${name}_s$seed

  if ! python3 "$here/gen_vectors.py" --seed "$seed" --logn-max "$logn_max" $options \
      --out "$vectors" > "$vectors.log" 2>&1; then
    echo "vector generation failed for seed $seed, see $vectors.log"
    failed=$((failed + 1))
    continue
  fi

  case " $built " in
    *" $name "*) ;;
    *)
      if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique ${SM_VERILATOR_FLAGS:-} \
          -j 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" \
          -I"$root/rtl" --top-module tb_auto -GLOGN_MAX="$logn_max" \
          --Mdir "$dir" -o sim \
          "${sources[@]}" "${checkers[@]}" "$here/tb_auto_spad.sv" "$here/tb_auto.sv" \
          > "$dir.build.log" 2>&1; then
        echo "build LOGN_MAX=$logn_max failed, see $dir.build.log"
        grep -m 5 '%Error' "$dir.build.log"
        failed=$((failed + 1))
        continue
      fi
      built="$built $name"
      ;;
  esac

  log=$dir/seed$seed.log
  extra=""
  [ "$mode" = long ] && extra=+keep_going
  # a hang inside one time step never reaches the cycle watchdog
  timeout "$limit" stdbuf -oL "$dir/sim" +seed="$seed" +vectors="$vectors" +progress=1000000 $extra \
    +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$dir/seed$seed.cov.dat" > "$log" 2>&1
  status=$?
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
  if [ $status -eq 124 ]; then
    echo "LOGN_MAX=$logn_max seed $seed: stopped after $limit s, see $log"
    failed=$((failed + 1))
    continue
  fi
  if [ -z "$line" ]; then
    echo "LOGN_MAX=$logn_max seed $seed: no result (exit $status), see $log"
    grep -m 5 -E 'FAIL|Assertion|%Error' "$log"
    failed=$((failed + 1))
    continue
  fi
  p=${line%% passed*}
  f=${line#*, }
  f=${f%% failed}
  if [ $status -ne 0 ] || grep -q -E 'Assertion failed|%Error' "$log"; then
    f=$((f + 1))
  fi
  passed=$((passed + p))
  failed=$((failed + f))
  echo "LOGN_MAX=$logn_max seed $seed: $p passed, $f failed"
  grep -E '^(FAIL|rate|Galois:|stopped)' "$log" | head -12
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
