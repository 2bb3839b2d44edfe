# Shared set-up of the ORFS runs of run_synth.sh and run_pnr.sh

: "${FLOW_HOME:?FLOW_HOME must point at the ORFS flow directory}"

read_list() {
  local list=$1 line
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    case $line in
      '' | '#'*) ;;
      +incdir+*) echo "incdir ${line#+incdir+}" ;;
      -f\ *) read_list "$root/${line#-f }" ;;
      *) echo "file $line" ;;
    esac
  done < "$list"
}

# Sources named by the file lists in the array lists, with paths relative to
# root. We synthesize a snapshot under the build folder so that edits made
# while the flow runs cannot mix two versions of the RTL. Pass "keep" to
# reuse the snapshot of an earlier run.
prepare_sources() {
  local entries=() entry list path
  for list in "${lists[@]}"; do
    case $list in /*) ;; *) list="$root/$list" ;; esac
    while read -r entry; do entries+=("$entry"); done < <(read_list "$list")
  done

  snapshot="$build/src"
  if [ "${1:-}" != keep ]; then
    rm -rf "$snapshot"
    mkdir -p "$snapshot"
    cp -r "$root/rtl" "$snapshot/"
  fi

  files=()
  incdirs=()
  for entry in "${entries[@]}"; do
    path=${entry#* }
    case $path in
      rtl/*) path="$snapshot/$path" ;;
      /*) ;;
      *) path="$root/$path" ;;
    esac
    case $entry in
      incdir\ *) incdirs+=("$path") ;;
      *) files+=("$path") ;;
    esac
  done

  # a file named twice would define its module twice
  mapfile -t files < <(printf '%s\n' "${files[@]}" | awk '!seen[$0]++')
  mapfile -t incdirs < <(printf '%s\n' "${incdirs[@]}" "$snapshot/rtl" | awk '!seen[$0]++')

  export SM_VERILOG_FILES="${files[*]}"
  export SM_INCLUDE_DIRS="${incdirs[*]}"
  export NUM_CORES=${NUM_CORES:-4}
}

# RTL file that defines a module
module_file() {
  grep -l "^module $1\\b" "$root"/rtl/*/*.v | head -1
}

# -G options for the entries of params (NAME=VALUE) that a module declares
module_params() {
  local file param
  file=$(module_file "$1")
  for param in "${params[@]}"; do
    if grep -q "parameter  *${param%%=*}\\b" "$file"; then
      echo "-G"
      echo "$param"
    fi
  done
}

peak_memory() {
  awk -F': ' '/Maximum resident/ {printf "%.1f GiB", $2 / 1048576}' "$1"
}

wall_time() {
  awk -F': ' '/Elapsed \(wall/ {print $2}' "$1"
}
