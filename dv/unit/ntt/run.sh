#!/usr/bin/env bash
# sm_ntt unit bench: builds and runs every configuration, prints the totals.
set -u
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${SM_BUILD:-${BUILD:-$root/build}}/unit_ntt"
mkdir -p "$build"

# BUTTERFLIES LOGN_MAX SEED
configs="${NTT_CONFIGS:-16:14:1 8:14:2 4:14:3 16:13:4 16:12:5 8:12:6 4:12:7}"

rtl=("$root"/rtl/common/*.v)
while read -r file; do
  rtl+=("$root/$file")
done <"$root/rtl/ntt/sm_ntt.f"
rtl+=("$root/rtl/ntt/sm_ntt_chk.sv" "$root/rtl/ntt/sm_ntt_pass_chk.sv")
rtl+=("$root/rtl/common/sm_modred_chk.sv" "$root/rtl/common/sm_modred_all_chk.sv")

total_pass=0
total_fail=0
for config in $configs; do
  IFS=: read -r bf lmax seed <<<"$config"
  name="b${bf}_l${lmax}"
  dir="$build/$name"
  mkdir -p "$dir/vectors"
  echo "== BUTTERFLIES=$bf LOGN_MAX=$lmax seed $seed"
  if ! python3 "$here/ntt_ref.py" --logn-max "$lmax" --seed "$seed" --out "$dir/vectors"; then
    echo "vector generation failed"
    total_fail=$((total_fail + 1))
    continue
  fi
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -O2 --x-assign unique --x-initial unique ${SM_VERILATOR_FLAGS:-} \
      -j 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" \
      -I"$root/rtl" --top-module tb_ntt \
      -GBUTTERFLIES="$bf" -GLOGN_MAX="$lmax" -GSEED="$seed" \
      -GVECTORS="\"$dir/vectors\"" \
      --Mdir "$dir/obj" -o sim \
      "${rtl[@]}" "$here/tb_ntt.sv" >"$dir/build.log" 2>&1; then
    echo "build failed, see $dir/build.log"
    tail -20 "$dir/build.log"
    total_fail=$((total_fail + 1))
    continue
  fi
  "$dir/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$dir/run.cov.dat" >"$dir/run.log" 2>&1
  status=$?
  grep -v -e "^pass " -e "^- " "$dir/run.log" | tail -12
  # cycles of one back-to-back pass per direction and size
  grep "^pass .*back to back" "$dir/run.log" |
    awk '!seen[$3" "$6]++ {printf "  %-7s log2 N %s %s cycles, ideal %s %s\n", $3, $6, $7, $10, $11}' | sort
  line="$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$dir/run.log" | tail -1)"
  if [ -z "$line" ] || [ $status -ne 0 ]; then
    total_fail=$((total_fail + 1))
    [ -n "$line" ] && total_fail=$((total_fail + $(echo "$line" | awk '{print $3}')))
    [ -n "$line" ] && total_pass=$((total_pass + $(echo "$line" | awk '{print $1}')))
  else
    total_pass=$((total_pass + $(echo "$line" | awk '{print $1}')))
    total_fail=$((total_fail + $(echo "$line" | awk '{print $3}')))
  fi
done

echo "$total_pass passed, $total_fail failed"
[ $total_fail -eq 0 ]
