#!/usr/bin/env bash
# Gate-level runs of the reduced build

set -u
cd "$(dirname "$0")/.."

# Refuse an empty step list, which would pass with no check run
if [ -z "${GLS_STEPS// /}" ]; then
  echo "gls: no step given in GLS_STEPS"
  exit 1
fi

work=$(realpath -m "$GLS_WORK")
read -r -a test_params <<<"$GLS_TEST_PARAMS"
read -r -a test_reset_params <<<"$GLS_TEST_RESET_PARAMS"
read -r -a netlist_opt <<<"$GLS_VERILATOR_OPT"
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
seq_models=dv/gls/lpc_gls_seq_cells.v
macros=(rtl/common/macros/*.sv)
results=$work/results.txt
netlist_dir=$work/top/netlist
blocks=$work/top/blocks
# Verilator's data-flow optimization merges the AND-OR trees of
# lpc_media_dispatch into expressions, one of which took 5.9 GB to compile
cell_flags=(--x-initial unique -fno-dfg)
# Library job counts
lib_make=(-MAKEFLAGS VM_PARALLEL_BUILDS=1 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0)
top_flags=(--binary --timing --assert -Wno-fatal -Werror-USERERROR -Werror-USERFATAL
  -Wwarn-PINNOTFOUND -j "$GLS_JOBS" -MAKEFLAGS OPT_FAST=-O1
  -MAKEFLAGS "-f $PWD/scripts/tb_top_opt.mk")

# Share the Verilator runtime
cache_flags=()
if command -v ccache >/dev/null; then
  cache_flags=(-MAKEFLAGS OBJCACHE=ccache)
  export CCACHE_DIR=${CCACHE_DIR:-$work/ccache}
fi

# Run a command with its output in a log, print its wall time and peak
# memory, and keep the peak memory of the check
timed() {
  local log=$1 stats=${1%.log}.time status
  shift
  /usr/bin/time -o "$stats" -f "%e s, %M KB" "$@" >"$log" 2>&1
  status=$?
  account "$stats"
  echo "gls: $(basename "$stats" .time) took $(tail -n 1 "$stats")"
  return $status
}

account() {
  local kb
  kb=$(tail -n 1 "$1" 2>/dev/null | awk '{ print $3 }')
  if [[ "$kb" =~ ^[0-9]+$ ]] && [ "$kb" -gt "$check_kb" ]; then
    check_kb=$kb
  fi
}

record() {
  printf "%-28s %-30s %9s %9s %9s\n" "$1" "$2" "${3:--}" "$4" "$(($5 / 1024))" >>"$results"
}

# Print the verdict lines of a log and fail unless it has the expected one
verdict() {
  grep -E "$3" "$1" | head -n 50
  grep -q "^$2" "$1"
}

# Find tools and cell models
check_inputs() {
  local tool
  for tool in iverilog vvp verilator /usr/bin/time timeout; do
    if ! command -v "$tool" >/dev/null; then
      echo "gls: $tool not found"
      return 1
    fi
  done
  if [ -z "${FLOW_HOME:-}" ] || ! ls "$cells"/*RVT*.v >/dev/null 2>&1 || [ ! -f "$cells/empty.v" ]; then
    echo "gls: no ASAP7 cell models under FLOW_HOME ($cells)"
    return 1
  fi

  # Icarus runs the platform's models, Verilator the flop models of dv/gls
  # in place of the sequential file
  mapfile -t seq_file < <(ls "$cells"/*SEQ*RVT*.v)
  if [ ${#seq_file[@]} -ne 1 ]; then
    echo "gls: expected one sequential cell file under $cells, found ${#seq_file[@]}"
    return 1
  fi
  icarus_cells=("$cells"/*RVT*.v "$cells/empty.v")
  mapfile -t verilator_cells < <(ls "$cells"/*RVT*.v | grep -vxF "${seq_file[0]}")
  verilator_cells+=("$seq_models" "$cells/empty.v")
}

check_netlist() {
  if [ ! -f "$1" ]; then
    echo "gls: netlist $1 is missing, run $2 first"
    return 1
  fi
}

# Check sequential cells
check_seq_cells() {
  local used missing
  used=$(awk 'FNR == NR && /^module / { name = $2; sub(/\(.*/, "", name); seq[name] = 1; next }
    FNR == NR { next }
    ($1 in seq) { count[$1]++ }
    END { for (name in count) print name, count[name] }' "${seq_file[0]}" "$1" | sort)
  echo "gls: sequential cells of $1:" $used
  missing=$(awk '{ print $1 }' <<<"$used" | while read -r cell; do
    [ -z "$cell" ] || grep -q "^module $cell " "$seq_models" || echo "$cell"
  done)
  if [ -n "$missing" ]; then
    echo "gls: $seq_models has no model of" $missing
    return 1
  fi
}

# Icarus testbench run
icarus_run() {
  local top=$1 name=$2
  shift 2
  if ! iverilog -g2012 -s "$top" -o "$out/$name.vvp" "$@" >"$out/${name}_compile.log" 2>&1; then
    echo "gls: $top did not compile in Icarus, last lines of $out/${name}_compile.log:"
    grep -v "sorry: ifnone" "$out/${name}_compile.log" | tail -n 10
    return 1
  fi
  timed "$out/$name.log" vvp -n "$out/$name.vvp" "${run_args[@]}"
}

# Verilator testbench run
verilator_run() {
  local top=$1 name=$2
  shift 2
  rm -rf "${out:?}/$name"
  if ! verilator --binary --timing -Wno-fatal "$@" --Mdir "$out/$name" --top-module "$top" \
    >"$out/${name}_build.log" 2>&1; then
    echo "gls: $top did not build in Verilator, last lines of $out/${name}_build.log:"
    grep -v "SPECIFYIGN" "$out/${name}_build.log" | tail -n 10
    return 1
  fi
  timed "$out/$name.log" "$out/$name/V$top" +verilator+rand+reset+2 "${run_args[@]}"
}

# Flop chain on the platform's models in Icarus and on the flop models in
# Verilator with the flags of the netlist
run_cells() {
  local status=0
  echo "gls: flop chain in Icarus on the platform's models"
  icarus_run tb_gls_cells icarus dv/gls/tb_gls_cells.sv "${icarus_cells[@]}" || return 1
  verdict "$out/icarus.log" "GLS CELLS PASSED" "stage pattern|GLS CELLS" || status=1
  echo "gls: flop chain in Verilator on the flop models"
  verilator_run tb_gls_cells verilator "${cell_flags[@]}" "${netlist_opt[@]}" \
    dv/gls/tb_gls_cells.sv "${verilator_cells[@]}" || return 1
  verdict "$out/verilator.log" "GLS CELLS PASSED" "stage pattern|GLS CELLS" || status=1
  return $status
}

# Two flops loading each other. The check fails if Verilator at its default
# optimization stops getting the platform's models wrong, because the flop
# models may then no longer be needed.
run_ring() {
  local status=0
  echo "gls: flop ring in Icarus on the platform's models"
  icarus_run tb_gls_ring icarus dv/gls/tb_gls_ring.sv "${icarus_cells[@]}" || return 1
  verdict "$out/icarus.log" "GLS RING PASSED" "GLS RING" || status=1
  echo "gls: flop ring in Verilator at its default on the platform's models, expecting it to fail"
  verilator_run tb_gls_ring verilator_platform "${cell_flags[@]}" dv/gls/tb_gls_ring.sv \
    "${icarus_cells[@]}" || return 1
  verdict "$out/verilator_platform.log" "GLS RING FAILED" "GLS RING" || status=1
  echo "gls: flop ring in Verilator on the flop models"
  verilator_run tb_gls_ring verilator "${cell_flags[@]}" "${netlist_opt[@]}" \
    dv/gls/tb_gls_ring.sv "${verilator_cells[@]}" || return 1
  verdict "$out/verilator.log" "GLS RING PASSED" "GLS RING" || status=1
  return $status
}

# Flop models in Icarus
run_models() {
  local -a run_args=("+seed=$GLS_SEED")
  sed 's/^module \([A-Za-z0-9_]*_ASAP7_75t_R\) /module \1_behavioral /' "$seq_models" \
    >"$out/models_renamed.v"
  echo "gls: flop models against the platform's models in Icarus"
  icarus_run tb_gls_seq_models icarus dv/gls/tb_gls_seq_models.sv "$out/models_renamed.v" \
    "${icarus_cells[@]}" || return 1
  check_cycles=$(grep -oE "^seq models: [0-9]+ cycles" "$out/icarus.log" | grep -oE "[0-9]+")
  verdict "$out/icarus.log" "GLS SEQ MODELS PASSED" "^seq models: [0-9]+ checks|GLS SEQ MODELS|against"
}

# Icarus reset check
run_reset() {
  local net=$1 hint=$2 status
  shift 2
  check_netlist "$net" "$hint" || return 1
  echo "gls: compiling the reset check on $net"
  # Icarus says sorry about conditional edge paths in the flop models and
  # leaves them out, which loses only their delays
  if ! timed "$out/compile.log" iverilog -g2012 -s tb_gls_reset "$@" -o "$out/reset.vvp" \
    rtl/lpc_pkg.sv dv/gls/tb_gls_reset.sv "${macros[@]}" "${icarus_cells[@]}" "$net"; then
    echo "gls: the reset check did not compile, last lines of $out/compile.log:"
    grep -v "sorry: ifnone" "$out/compile.log" | tail -n 20
    return 1
  fi
  echo "gls: running the reset check, log $out/reset.log"
  timed "$out/reset.log" timeout "$GLS_TIMEOUT" vvp -n "$out/reset.vvp"
  status=$?
  check_cycles=$(grep -oE "control outputs for [0-9]+ cycles" "$out/reset.log" | grep -oE "[0-9]+")
  verdict "$out/reset.log" "GLS RESET PASSED" "X/Z on|GLS RESET" && [ $status -eq 0 ] &&
    ! grep -q "FAILED" "$out/reset.log"
}

# Split the test netlist into one file per module
# Unchanged files are kept, and each module is listed as a leaf (cells and macros
# only) or as glue with its children.
split_netlist() {
  local file
  check_netlist "$GLS_TEST_NETLIST" "$GLS_TEST_NETLIST_HINT" || return 1
  [ -n "${leaves:-}" ] && return 0
  rm -rf "$netlist_dir.new"
  mkdir -p "$netlist_dir" "$netlist_dir.new"
  awk -v dir="$netlist_dir.new" '
    /^module / { name = $2; sub(/\(.*/, "", name); file = dir "/" name ".v" }
    file != "" { print > file }
    /^endmodule/ { close(file); file = "" }
  ' "$GLS_TEST_NETLIST"
  for file in "$netlist_dir.new"/*.v; do
    cmp -s "$file" "$netlist_dir/${file##*/}" || mv "$file" "$netlist_dir/"
  done
  rm -rf "$netlist_dir.new"
  awk '
    FNR == NR && /^module / { name = $2; sub(/\(.*/, "", name); modules[name] = 1; next }
    FNR == NR { next }
    /^module / { name = $2; sub(/\(.*/, "", name); glue[name] += 0 }
    /^ +[A-Za-z_][A-Za-z0-9_$]* / && ($1 in modules) { glue[name] = 1; print "child", name, $1 }
    END { for (name in glue) print (glue[name] ? "glue" : "leaf"), name }
  ' "$GLS_TEST_NETLIST" "$GLS_TEST_NETLIST" | sort -u >"$netlist_dir.list"
  check_seq_cells "$GLS_TEST_NETLIST" || return 1
  leaves=$(awk '$1 == "leaf" { print $2 }' "$netlist_dir.list" |
    while read -r module; do echo "$(wc -c <"$netlist_dir/$module.v") $module"; done |
    sort -rn | awk '{ print $2 }')
}

# Netlist subtree
netlist_subtree() {
  local child
  echo "$1"
  for child in $(awk -v name="$1" '$1 == "child" && $2 == name { print $3 }' "$netlist_dir.list"); do
    netlist_subtree "$child"
  done
}

# Verilate one leaf module of the netlist into a library with its wrapper,
# only when the module, the flop models or the flags changed
build_block() {
  local module=$1 dir=$blocks/$1
  local flags="${cell_flags[*]} ${netlist_opt[*]} ${lib_make[*]}"
  if [ "$dir/lib$module.a" -nt "$netlist_dir/$module.v" ] && [ "$dir/lib$module.a" -nt "$seq_models" ] &&
    [ "$(cat "$dir.flags" 2>/dev/null)" = "$flags" ]; then
    echo "gls: block $module is up to date"
    return 0
  fi
  rm -rf "$dir" "$dir.flags"
  # Keep every C++ file a compile of its own, because one job would
  # otherwise group them all into one file
  if ! /usr/bin/time -o "$dir.time" -f "%e s, %M KB" verilator --cc --build -j 1 \
    --output-groups 0 --lib-create "$module" --top-module "$module" --Mdir "$dir" -Wno-fatal \
    "${cell_flags[@]}" "${netlist_opt[@]}" "${lib_make[@]}" "${cache_flags[@]}" \
    "${macros[@]}" "${verilator_cells[@]}" "$netlist_dir/$module.v" >"$dir.log" 2>&1; then
    echo "gls: block $module did not build, last lines of $dir.log:"
    grep -v "SPECIFYIGN" "$dir.log" | tail -n 10
    rm -f "$dir/lib$module.a"
    return 1
  fi
  echo "$flags" >"$dir.flags"
  echo "gls: block $module took $(tail -n 1 "$dir.time")"
}

# Build leaf libraries
build_blocks() {
  local module start=$SECONDS status=0
  mkdir -p "$blocks"
  echo "gls: building $# libraries of the test netlist, largest first"
  for module in "$@"; do
    while [ "$(jobs -rp | wc -l)" -ge "$GLS_JOBS" ]; do
      wait -n
    done
    build_block "$module" &
  done
  wait
  for module in "$@"; do
    [ -f "$blocks/$module/lib$module.a" ] || status=1
    account "$blocks/$module.time"
  done
  echo "gls: the libraries took $((SECONDS - start)) s"
  return $status
}

# Fail on a port of a netlist module that does not match its instance. The
# netlist's lpc_top has no parameters, so a parameter not found stays a warning.
check_ports() {
  if grep -E "^%Warning-PINNOTFOUND" "$1" | grep -v "Parameter not found"; then
    echo "gls: a port of the netlist does not match its instance in $1"
    return 1
  fi
  if grep -A2 -E "^%Warning-(WIDTH|PINMISSING|PINCONNECTEMPTY)" "$1" | grep -B1 -E "Pin|pin"; then
    echo "gls: a port of the netlist has another width or is left open in $1"
    return 1
  fi
}

# Build tb_top from a file list with the netlist modules given, run the test
# as tests.list runs it, and write its verdict to $dir/verdict
run_tb_top() {
  local dir=$1 list=$2 module status
  shift 2
  local -a sources=() netlist_cells=()
  for module in "$@"; do
    if grep -qx "glue $module" "$netlist_dir.list"; then
      sources+=("$netlist_dir/$module.v")
      netlist_cells=("${verilator_cells[@]}" "${netlist_opt[@]}")
    else
      sources+=("$blocks/$module/$module.sv" "$(realpath "$blocks/$module/lib$module.a")")
    fi
  done
  rm -f "$dir/Vtb_top"
  echo "failed" >"$dir/verdict"
  if ! timed "$dir/build.log" verilator "${top_flags[@]}" "${cell_flags[@]}" "${cache_flags[@]}" \
    --Mdir "$dir/obj" -o ../Vtb_top -f "$list" --top-module tb_top "${test_params[@]}" \
    "${netlist_cells[@]}" "${sources[@]}" || [ ! -x "$dir/Vtb_top" ]; then
    echo "gls: tb_top did not build, last lines of $dir/build.log:"
    grep -v "SPECIFYIGN" "$dir/build.log" | tail -n 20
    echo "did not build" >"$dir/verdict"
    return 1
  fi
  if ! check_ports "$dir/build.log"; then
    echo "ports differ" >"$dir/verdict"
    return 1
  fi

  echo "gls: running $GLS_TEST seed $GLS_SEED, log $dir/run.log"
  timed "$dir/run.log" env -C "$dir" timeout "$GLS_TIMEOUT" ./Vtb_top "+TEST=$GLS_TEST" \
    "+SEED=$GLS_SEED" "+verilator+seed+$GLS_SEED" +verilator+rand+reset+2
  status=$?
  check_cycles=$(grep -oE "^\[[0-9]+\] [^%]|watchdog expired at cycle [0-9]+" "$dir/run.log" |
    tail -n 1 | grep -oE "[0-9]+" | head -n 1)
  grep -E "^\[[0-9]+\]|TEST (PASSED|FAILED)|^ERROR" "$dir/run.log" | grep -v "gls: cycle reached" |
    tail -n 15
  if [ $status -eq 124 ]; then
    echo "stopped after $GLS_TIMEOUT s" >"$dir/verdict"
  elif [ $status -eq 0 ] && grep -qE "^\s*(\S+\s+)?TEST PASSED\s*$" "$dir/run.log" &&
    ! grep -qE "TEST FAILED|^%(Error|Fatal)" "$dir/run.log"; then
    echo "passed" >"$dir/verdict"
  fi
  grep -qx passed "$dir/verdict"
}

# lpc_capacity of the test netlist against its RTL in Verilator with the
# flags of the libraries, and the netlist alone in Icarus
run_capacity() {
  local -a run_args=(+trace)
  split_netlist || return 1
  check_seq_cells "$netlist_dir/lpc_capacity.v" || return 1
  sed 's/^module lpc_capacity(/module lpc_capacity_gate(/' "$netlist_dir/lpc_capacity.v" \
    >"$out/lpc_capacity_gate.v"
  echo "gls: capacity case in Icarus, netlist alone"
  icarus_run tb_gls_capacity icarus -DGLS_NETLIST_ONLY dv/gls/tb_gls_capacity.sv \
    "${icarus_cells[@]}" "$out/lpc_capacity_gate.v" || return 1
  echo "gls: capacity case in Verilator ${netlist_opt[*]:-at its default}, RTL against netlist"
  verilator_run tb_gls_capacity verilator "${cell_flags[@]}" "${netlist_opt[@]}" \
    rtl/lpc_pkg.sv rtl/common/lpc_rr_arb.sv rtl/common/lpc_ram_1rw.sv "${macros[@]}" \
    rtl/cfg/lpc_capacity.sv dv/gls/tb_gls_capacity.sv "${verilator_cells[@]}" \
    "$out/lpc_capacity_gate.v" || return 1
  verdict "$out/icarus.log" "GLS CAPACITY PASSED" "GLS CAPACITY" &&
    verdict "$out/verilator.log" "GLS CAPACITY PASSED" "^cycle [0-9]+: RTL|GLS CAPACITY"
}

# tb_top on the RTL with one unit and the units below it from the netlist,
# a row of the results table
mixed_one() {
  local unit=$1 dir=$work/mixed/$1 start=$SECONDS
  local -a replaced=()
  check_kb=0
  check_cycles=
  mkdir -p "$dir"
  [ "$unit" = none ] || mapfile -t replaced < <(netlist_subtree "$unit" | sort -u)
  echo "gls: mixed run of $unit, netlist modules ${replaced[*]:-none}"
  if [ "$unit" != none ] && ! grep -qE "^(leaf|glue) $unit$" "$netlist_dir.list"; then
    echo "gls: $unit is not a module of the netlist"
    echo "not a unit" >"$dir/verdict"
  elif ! python3 scripts/gls_mixed.py --out "$dir" --replace "${replaced[@]}"; then
    echo "no file list" >"$dir/verdict"
  else
    run_tb_top "$dir" "$dir/mixed.f" "${replaced[@]}" >"$dir/mixed.log" 2>&1
    tail -n 20 "$dir/mixed.log"
  fi
  echo "gls: mixed run of $unit $(cat "$dir/verdict")"
  record "mixed $unit" "$(cat "$dir/verdict")" "$check_cycles" "$((SECONDS - start))" "$check_kb"
}

# One mixed run per netlist module, GLS_MIXED_RUNS at a time, after the
# libraries are built once. The first run, none, is the RTL alone.
run_mixed() {
  local unit status=0
  local -a units
  split_netlist || return 1
  build_blocks $leaves || return 1
  read -r -a units <<<"${GLS_UNITS:-none $(awk '$1 != "child" && $2 != "lpc_top" { print $2 }' "$netlist_dir.list" | sort | tr '\n' ' ')}"
  echo "gls: ${#units[@]} mixed runs, $GLS_MIXED_RUNS at a time"
  rm -rf "$work/mixed"
  for unit in "${units[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$GLS_MIXED_RUNS" ]; do
      wait -n
    done
    mixed_one "$unit" &
  done
  wait
  for unit in "${units[@]}"; do
    grep -qx passed "$work/mixed/$unit/verdict" 2>/dev/null || status=1
  done
  recorded=1
  return $status
}

# Whole-netlist test
run_test() {
  split_netlist || return 1
  build_blocks $leaves || return 1
  echo "gls: building tb_top on the whole netlist with ${test_params[*]}"
  run_tb_top "$out" dv/gls/gls_top.f $(awk '$1 != "child" { print $2 }' "$netlist_dir.list")
}

# Run every step
check_inputs || exit 1
mkdir -p "$work"
printf "%-28s %-30s %9s %9s %9s\n" check result cycles wall_s peak_mb >"$results"
failed=0
for step in $GLS_STEPS; do
  start=$SECONDS
  check_kb=0
  check_cycles=
  recorded=
  out=$work/$step
  run_args=()
  mkdir -p "$out"
  echo "gls: check $step"
  case $step in
    cells | ring | models | capacity | mixed | test) "run_$step" ;;
    reset) run_reset "$GLS_NETLIST" "$GLS_NETLIST_HINT" ;;
    test_reset) run_reset "$GLS_TEST_NETLIST" "$GLS_TEST_NETLIST_HINT" "${test_reset_params[@]}" ;;
    *)
      echo "gls: unknown step $step"
      false
      ;;
  esac
  if [ $? -eq 0 ]; then
    result=passed
  else
    result=FAILED
    failed=1
  fi
  echo "gls: check $step $result"
  if [ -z "$recorded" ]; then
    record "$step" "$result" "$check_cycles" "$((SECONDS - start))" "$check_kb"
  elif [ $result = FAILED ]; then
    record "$step" "FAILED, see the rows above" "" "$((SECONDS - start))" "$check_kb"
  fi
done
echo "gls: results, $results:"
cat "$results"
exit $failed
