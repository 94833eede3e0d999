#!/usr/bin/env bash
# Gate-level runs of the reduced build

set -u
cd "$(dirname "$0")/.."

work=$(realpath -m "${GLS_WORK:-build/gls}")
netlist=${GLS_NETLIST:?}
test_netlist=${GLS_TEST_NETLIST:-$netlist}
test_params=${GLS_TEST_PARAMS:-}
test_name=${GLS_TEST:-private_write}
seed=${GLS_SEED:-2}
timeout_seconds=${GLS_TIMEOUT:-14400}
jobs=${GLS_JOBS:-2}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
seq_models=dv/gls/lpc_gls_seq_cells.v
# Verilator's data-flow optimization merges the AND-OR trees of a large unit
# into single expressions, one of which took 5.9 GB to compile in
# lpc_media_dispatch, so it is turned off for every netlist build
cell_flags=(--x-initial unique -fno-dfg)

# Verilator's own default optimization unless GLS_VERILATOR_OPT gives another
read -r -a netlist_opt <<<"${GLS_VERILATOR_OPT:-}"

# Build each library with one compile job, GLS_JOBS libraries at a time
lib_jobs=1
lib_make=(-MAKEFLAGS VM_PARALLEL_BUILDS=1 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0)

macros=(rtl/common/macros/*.sv)
mkdir -p "$work"

# Share compiled objects between the blocks, whose runtime files are the
# same, and between runs
cache_flags=()
if command -v ccache >/dev/null; then
  cache_flags=(-MAKEFLAGS OBJCACHE=ccache)
  export CCACHE_DIR=${CCACHE_DIR:-$work/ccache}
fi

# Run a command with its wall time and peak memory written to a file, and
# add both to the figures of the current check
timed() {
  local stats=$1 status
  shift
  /usr/bin/time -o "$stats" -f "%e s, %M KB" "$@"
  status=$?
  account "$stats"
  return $status
}

# Raise the peak memory of the current check to that of a stats file
account() {
  local kb
  kb=$(tail -n 1 "$1" 2>/dev/null | awk '{ print $3 }')
  if [[ "$kb" =~ ^[0-9]+$ ]] && [ "$kb" -gt "$check_kb" ]; then
    check_kb=$kb
  fi
}

# Print the wall time and peak memory of a step
report() {
  echo "gls: $1 took $(tail -n 1 "$2")"
}

# Add a row to the results table
record() {
  local name=$1 result=$2 cycles=$3 seconds=$4 kb=$5
  printf "%-28s %-30s %9s %9s %9s\n" "$name" "$result" "${cycles:--}" "$seconds" \
    "$((kb / 1024))" >>"$results"
}

# Find the tools, the cell models and a netlist
check_inputs() {
  local tool
  for tool in iverilog vvp verilator /usr/bin/time; do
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
  icarus_cells=("$cells"/*RVT*.v "$cells/empty.v")
  mapfile -t seq_file < <(ls "$cells"/*SEQ*RVT*.v)
  if [ ${#seq_file[@]} -ne 1 ]; then
    echo "gls: expected one sequential cell file under $cells, found ${#seq_file[@]}"
    return 1
  fi
  mapfile -t verilator_cells < <(ls "$cells"/*RVT*.v | grep -vxF "${seq_file[0]}")
  verilator_cells+=("$seq_models" "$cells/empty.v")
}

# Fail on a sequential cell of the platform that the flop models lack
check_seq_cells() {
  local net=$1 used missing
  used=$(awk 'FNR == NR && /^module / { name = $2; sub(/\(.*/, "", name); seq[name] = 1; next }
    FNR == NR { next }
    ($1 in seq) { count[$1]++ }
    END { for (name in count) print name, count[name] }' "${seq_file[0]}" "$net" | sort)
  echo "gls: sequential cells of $net: $(awk '{ printf "%s%s %s", sep, $1, $2; sep = ", " }' <<<"$used")"
  missing=$(awk 'FNR == NR && /^module / { name = $2; sub(/\(.*/, "", name); model[name] = 1; next }
    FNR == NR { next }
    NF && !($1 in model) { print $1 }' "$seq_models" <(echo "$used"))
  if [ -n "$missing" ]; then
    echo "gls: $seq_models has no model of" $missing
    return 1
  fi
}

check_netlist() {
  if [ ! -f "$1" ]; then
    echo "gls: netlist $1 is missing, run $2 first"
    return 1
  fi
}

# Reset check in Icarus, every register starting at X
run_reset() {
  local name=$1 net=$2 hint=$3 params=$4
  local log=$work/$name.log
  check_netlist "$net" "$hint" || return 1
  echo "gls: compiling the $name check on $net"

  # Icarus says sorry about conditional edge paths in the flop models and
  # leaves them out, which loses only their delays
  # shellcheck disable=SC2086
  if ! timed "$work/${name}_compile.time" iverilog -g2012 -s tb_gls_reset $params \
    -o "$work/$name.vvp" rtl/lpc_pkg.sv dv/gls/tb_gls_reset.sv "${macros[@]}" \
    "${icarus_cells[@]}" "$net" >"$work/${name}_compile.log" 2>&1; then
    echo "gls: the $name check did not compile, last lines of $work/${name}_compile.log:"
    grep -v "sorry: ifnone" "$work/${name}_compile.log" | tail -n 20
    return 1
  fi
  report "compiling the $name check" "$work/${name}_compile.time"

  # Run it and read its verdict
  echo "gls: running the $name check, log $log"
  timed "$work/$name.time" timeout "$timeout_seconds" vvp -n "$work/$name.vvp" >"$log" 2>&1
  local status=$?
  grep -E "X/Z on|GLS RESET" "$log" | head -n 50
  report "the $name check" "$work/$name.time"
  check_cycles=$(grep -oE "control outputs for [0-9]+ cycles" "$log" | grep -oE "[0-9]+")
  if [ $status -ne 0 ] || ! grep -q "^GLS RESET PASSED" "$log" || grep -q "FAILED" "$log"; then
    echo "gls: $name check FAILED (exit $status)"
    return 1
  fi
  echo "gls: $name check passed"
}

# Build a small testbench in Verilator and run it, log in $2/$3.log
verilate_small() {
  local top=$1 dir=$2 name=$3
  shift 3
  rm -rf "$dir/$name"
  if ! timed "$dir/$name.build.time" verilator --binary --timing -Wno-fatal "$@" \
    --Mdir "$dir/$name" --top-module "$top" >"$dir/${name}_build.log" 2>&1; then
    echo "gls: $top did not build in Verilator ($name), last lines of $dir/${name}_build.log:"
    grep -v "SPECIFYIGN" "$dir/${name}_build.log" | tail -n 10
    return 1
  fi
  timed "$dir/$name.run.time" "$dir/$name/V$top" +verilator+rand+reset+2 \
    ${run_args[@]+"${run_args[@]}"} >"$dir/$name.log" 2>&1
}

# Compile a small testbench in Icarus and run it, log in $2/$3.log
icarus_small() {
  local top=$1 dir=$2 name=$3
  shift 3
  if ! iverilog -g2012 -s "$top" -o "$dir/$name.vvp" "$@" >"$dir/${name}_compile.log" 2>&1; then
    echo "gls: $top did not compile in Icarus ($name), last lines of $dir/${name}_compile.log:"
    grep -v "sorry: ifnone" "$dir/${name}_compile.log" | tail -n 10
    return 1
  fi
  timed "$dir/$name.time" vvp -n "$dir/$name.vvp" ${run_args[@]+"${run_args[@]}"} >"$dir/$name.log" 2>&1
}

# Flop chain of the platform's models in Icarus and of the flop models in
# Verilator with the flags of the netlist, which must agree for the
# top-level test in Verilator to mean anything
run_cells() {
  local out=$work/cells status=0
  mkdir -p "$out"
  local -a run_args=()
  echo "gls: running the flop chain check in Icarus on the platform's models"
  icarus_small tb_gls_cells "$out" icarus dv/gls/tb_gls_cells.sv "${icarus_cells[@]}" || return 1
  grep -E "stage pattern|GLS CELLS" "$out/icarus.log"
  grep -q "^GLS CELLS PASSED" "$out/icarus.log" || status=1

  echo "gls: running the flop chain check in Verilator on the flop models"
  verilate_small tb_gls_cells "$out" verilator "${cell_flags[@]}" ${netlist_opt[@]+"${netlist_opt[@]}"} \
    dv/gls/tb_gls_cells.sv "${verilator_cells[@]}" || return 1
  grep -E "stage pattern|GLS CELLS" "$out/verilator.log"
  grep -q "^GLS CELLS PASSED" "$out/verilator.log" || status=1
  return $status
}

# Two flops loading each other. Verilator at its default optimization runs
# the platform's models wrongly and the flop models rightly, and Icarus runs
# the platform's models rightly. The check fails if any of that changes.
run_ring() {
  local out=$work/ring status=0
  mkdir -p "$out"
  local -a run_args=()
  echo "gls: running the flop ring in Icarus on the platform's models"
  icarus_small tb_gls_ring "$out" icarus dv/gls/tb_gls_ring.sv "${icarus_cells[@]}" || return 1
  grep "GLS RING" "$out/icarus.log"
  grep -q "^GLS RING PASSED" "$out/icarus.log" || status=1

  echo "gls: running the flop ring in Verilator at its default on the platform's models, expecting it to fail"
  verilate_small tb_gls_ring "$out" verilator_platform "${cell_flags[@]}" \
    dv/gls/tb_gls_ring.sv "${icarus_cells[@]}" || return 1
  grep "GLS RING" "$out/verilator_platform.log"
  if ! grep -q "^GLS RING FAILED" "$out/verilator_platform.log"; then
    echo "gls: the platform's flop models no longer fail in Verilator, so the flop models may not be needed"
    status=1
  fi

  echo "gls: running the flop ring in Verilator on the flop models"
  verilate_small tb_gls_ring "$out" verilator "${cell_flags[@]}" ${netlist_opt[@]+"${netlist_opt[@]}"} \
    dv/gls/tb_gls_ring.sv "${verilator_cells[@]}" || return 1
  grep "GLS RING" "$out/verilator.log"
  grep -q "^GLS RING PASSED" "$out/verilator.log" || status=1
  return $status
}

# Flop models against the platform's models in Icarus, on random clock, data
# and asynchronous pins
run_models() {
  local out=$work/models
  mkdir -p "$out"
  sed 's/^module \([A-Za-z0-9_]*_ASAP7_75t_R\) /module \1_behavioral /' "$seq_models" \
    >"$out/models_renamed.v"
  local -a run_args=("+seed=$seed")
  echo "gls: running the flop models against the platform's models in Icarus"
  icarus_small tb_gls_seq_models "$out" icarus dv/gls/tb_gls_seq_models.sv "$out/models_renamed.v" \
    "${icarus_cells[@]}" || return 1
  grep -E "^seq models: [0-9]+ checks|GLS SEQ MODELS|against" "$out/icarus.log"
  check_cycles=$(grep -oE "^seq models: [0-9]+ cycles" "$out/icarus.log" | grep -oE "[0-9]+")
  grep -q "^GLS SEQ MODELS PASSED" "$out/icarus.log"
}

# Split the netlist into one file per module, keeping the files that did not
# change, and list the modules that instantiate no other module of it
split_netlist() {
  local net=$1 dir=$2 file
  rm -rf "$dir.new"
  mkdir -p "$dir" "$dir.new"
  awk -v dir="$dir.new" '
    /^module / { name = $2; sub(/\(.*/, "", name); file = dir "/" name ".v" }
    file != "" { print > file }
    /^endmodule/ { close(file); file = "" }
  ' "$net"
  for file in "$dir.new"/*.v; do
    cmp -s "$file" "$dir/$(basename "$file")" || mv "$file" "$dir/"
  done
  rm -rf "$dir.new"
  awk '
    FNR == NR && /^module / { name = $2; sub(/\(.*/, "", name); modules[name] = 1; next }
    FNR == NR { next }
    /^module / { name = $2; sub(/\(.*/, "", name); parent[name] = 0 }
    /^ +[A-Za-z_][A-Za-z0-9_$]* / && ($1 in modules) { parent[name] = 1 }
    END { for (name in parent) print (parent[name] ? "glue" : "leaf"), name }
  ' "$net" "$net" | sort >"$dir.list"
  awk '
    FNR == NR && /^module / { name = $2; sub(/\(.*/, "", name); modules[name] = 1; next }
    FNR == NR { next }
    /^module / { name = $2; sub(/\(.*/, "", name) }
    /^ +[A-Za-z_][A-Za-z0-9_$]* / && ($1 in modules) { print name, $1 }
  ' "$net" "$net" | sort -u >"$dir.tree"
}

# Verilate one leaf module of the netlist into a library with its wrapper
build_block() {
  local module=$1 out=$2
  local dir=$out/blocks/$module
  local flags="${cell_flags[*]} ${netlist_opt[*]} ${lib_make[*]}"
  if [ -f "$dir/lib$module.a" ] && [ "$dir/lib$module.a" -nt "$out/netlist/$module.v" ] &&
    [ "$dir/lib$module.a" -nt "$seq_models" ] && [ "$(cat "$dir.flags" 2>/dev/null)" = "$flags" ]; then
    echo "gls: block $module is up to date"
    return 0
  fi
  rm -rf "$dir"
  mkdir -p "$dir"
  # Keep every C++ file a compile of its own, because one job would
  # otherwise group them all into one file
  if ! /usr/bin/time -o "$dir.time" -f "%e s, %M KB" verilator --cc --build -j "$lib_jobs" \
    --output-groups 0 --lib-create "$module" --top-module "$module" --Mdir "$dir" -Wno-fatal \
    "${cell_flags[@]}" ${netlist_opt[@]+"${netlist_opt[@]}"} "${lib_make[@]}" \
    ${cache_flags[@]+"${cache_flags[@]}"} \
    "${macros[@]}" "${verilator_cells[@]}" "$out/netlist/$module.v" \
    >"$dir.log" 2>&1; then
    echo "gls: block $module did not build, last lines of $dir.log:"
    grep -v "SPECIFYIGN" "$dir.log" | tail -n 10
    rm -f "$dir/lib$module.a"
    return 1
  fi
  echo "$flags" >"$dir.flags"
  echo "gls: block $module took $(tail -n 1 "$dir.time")"
}

# lpc_capacity of the test netlist against its RTL, with the stimulus that
# once stopped bring-up, in Verilator with the flags of the libraries and,
# for the netlist alone, in Icarus
run_capacity() {
  local dir=$work/capacity
  check_netlist "$test_netlist" "${GLS_TEST_NETLIST_HINT:-make synth}" || return 1
  mkdir -p "$dir"
  split_netlist "$test_netlist" "$work/top/netlist"
  check_seq_cells "$work/top/netlist/lpc_capacity.v" || return 1
  sed 's/^module lpc_capacity(/module lpc_capacity_gate(/' "$work/top/netlist/lpc_capacity.v" \
    >"$dir/lpc_capacity_gate.v"
  local -a run_args=(+trace)
  echo "gls: running the capacity case in Icarus, netlist alone"
  icarus_small tb_gls_capacity "$dir" icarus -DGLS_NETLIST_ONLY dv/gls/tb_gls_capacity.sv \
    "${icarus_cells[@]}" "$dir/lpc_capacity_gate.v" || return 1
  grep -E "GLS CAPACITY" "$dir/icarus.log"
  echo "gls: running the capacity case in Verilator ${netlist_opt[*]:-at its default}, RTL against netlist"
  verilate_small tb_gls_capacity "$dir" verilator "${cell_flags[@]}" ${netlist_opt[@]+"${netlist_opt[@]}"} \
    rtl/lpc_pkg.sv rtl/common/lpc_rr_arb.sv rtl/common/lpc_ram_1rw.sv "${macros[@]}" \
    rtl/cfg/lpc_capacity.sv dv/gls/tb_gls_capacity.sv "${verilator_cells[@]}" \
    "$dir/lpc_capacity_gate.v" || return 1
  grep -E "^cycle [0-9]+: RTL|GLS CAPACITY" "$dir/verilator.log" | head -n 10
  grep -q "^GLS CAPACITY PASSED" "$dir/icarus.log" && grep -q "^GLS CAPACITY PASSED" "$dir/verilator.log"
}

# Split the test netlist and verilate each module that holds only cells and
# macros as a block of its own, GLS_JOBS at a time, or only the blocks below
# the units given
prepare_blocks() {
  local units=${1:-} wanted
  out=$work/top
  check_netlist "$test_netlist" "${GLS_TEST_NETLIST_HINT:-make synth}" || return 1
  mkdir -p "$out/blocks"

  # A flat build of the whole netlist grows faster than its cell count in
  # Verilator's inlining and scheduling, and the two homes share the blocks of
  # one home
  split_netlist "$test_netlist" "$out/netlist"
  check_seq_cells "$test_netlist" || return 1
  leaves=$(awk '$1 == "leaf" { print $2 }' "$out/netlist.list" |
    while read -r module; do echo "$(wc -c <"$out/netlist/$module.v") $module"; done |
    sort -rn | awk '{ print $2 }')
  glue=$(awk '$1 == "glue" { print $2 }' "$out/netlist.list")
  if [ -n "${blocks_built:-}" ]; then
    return 0
  fi

  # Keep the blocks that the units given hold
  local -a build=()
  if [ -n "$units" ]; then
    wanted=$(for module in ${units//+/ }; do netlist_subtree "$module"; done | sort -u)
    mapfile -t build < <(grep -xF -f <(echo "$wanted") <<<"$leaves")
    echo "gls: building the ${#build[@]} blocks below $units, largest first"
  else
    mapfile -t build <<<"$leaves"
    echo "gls: building $(echo "$leaves" | wc -w) blocks of $test_netlist, largest first," \
      "and $(echo "$glue" | tr '\n' ' ')with tb_top"
  fi
  export -f build_block
  export seq_models lib_jobs
  export CACHE_FLAGS="${cache_flags[*]}"
  export CELL_FLAGS="${cell_flags[*]}"
  export NETLIST_OPT="${netlist_opt[*]}"
  export MACROS="${macros[*]}"
  export VERILATOR_CELLS="${verilator_cells[*]}"
  export LIB_MAKE="${lib_make[*]}"
  local start=$SECONDS module
  if [ ${#build[@]} -gt 0 ] && ! printf '%s\n' "${build[@]}" | xargs -P "$jobs" -I{} bash -c \
    'macros=($MACROS); cache_flags=($CACHE_FLAGS); cell_flags=($CELL_FLAGS)
     netlist_opt=($NETLIST_OPT); verilator_cells=($VERILATOR_CELLS); lib_make=($LIB_MAKE)
     build_block "$1" "$2"' _ {} "$out"; then
    echo "gls: a block of the netlist did not build"
    return 1
  fi
  for module in "${build[@]}"; do
    account "$out/blocks/$module.time"
  done
  echo "gls: the blocks took $((SECONDS - start)) s"
  if [ -z "$units" ]; then
    blocks_built=1
  fi
}

# Print the last cycle that a test log names
last_cycle() {
  grep -oE "^\[[0-9]+\] [^%]|watchdog expired at cycle [0-9]+" "$1" | tail -n 1 |
    grep -oE "[0-9]+" | head -n 1
}

# Run tb_top as tests.list runs it and write its verdict to a file
run_tb_top() {
  local dir=$1 log=$2 verdict=$3
  (cd "$dir" && /usr/bin/time -o "$dir/run.time" -f "%e s, %M KB" timeout "$timeout_seconds" \
    ./Vtb_top "+TEST=$test_name" "+SEED=$seed" "+verilator+seed+$seed" +verilator+rand+reset+2) \
    >"$log" 2>&1
  local status=$?
  account "$dir/run.time"
  check_cycles=$(last_cycle "$log")
  grep -E "^\[[0-9]+\]|TEST (PASSED|FAILED)|^ERROR" "$log" | grep -v "gls: cycle reached" |
    tail -n 15
  report "$test_name" "$dir/run.time"
  if [ $status -ne 0 ] || ! grep -qE "^\s*(\S+\s+)?TEST PASSED\s*$" "$log" ||
    grep -qE "TEST FAILED|^%(Error|Fatal)" "$log"; then
    if [ $status -eq 124 ]; then
      echo "stopped after $timeout_seconds s" >"$verdict"
    else
      echo "failed" >"$verdict"
    fi
    return 1
  fi
  echo "passed" >"$verdict"
}

# Fail on a port of a netlist module that does not match its instance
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

# The netlist modules below a module, itself included
netlist_subtree() {
  local module=$1 child
  echo "$module"
  for child in $(awk -v name="$module" '$1 == name { print $2 }' "$out/netlist.tree"); do
    netlist_subtree "$child"
  done
}

# tb_top on RTL with one unit and the units below it taken from the netlist
run_mixed_unit() {
  local unit=$1
  local dir=$work/mixed/$unit${GLS_PROBE:+.probe_$GLS_PROBE}
  local -a replaced=() sources=() cell_files=()
  local module
  mkdir -p "$dir"
  rm -f "$dir/verdict" "$dir/Vtb_top"
  # Take several units at once when they are joined by +
  if [ "$unit" != none ]; then
    for module in ${unit//+/ }; do
      if ! grep -qE "^(leaf|glue) $module$" "$out/netlist.list" || [ "$module" = lpc_top ]; then
        echo "gls: $module is not a unit of the netlist below lpc_top"
        echo "not a unit" >"$dir/verdict"
        return 1
      fi
    done
    mapfile -t replaced < <(for module in ${unit//+/ }; do netlist_subtree "$module"; done | sort -u)
  fi
  echo "gls: mixed run of $unit, netlist modules ${replaced[*]:-none}"

  # Take the RTL and the testbench without the checkers bound into the netlist
  local -a probe=()
  if [ -n "${GLS_PROBE:-}" ]; then
    probe=(--probe "$GLS_PROBE" --probe-netlist "$out/netlist/$GLS_PROBE.v")
  fi
  if ! python3 scripts/gls_mixed.py --out "$dir" ${probe[@]+"${probe[@]}"} \
    --replace ${replaced[@]+"${replaced[@]}"}; then
    echo "no file list" >"$dir/verdict"
    return 1
  fi
  local -a top_opt=()
  for module in ${replaced[@]+"${replaced[@]}"}; do
    if grep -qE "^glue $module$" "$out/netlist.list"; then
      sources+=("$out/netlist/$module.v")
      cell_files=("${verilator_cells[@]}")
      top_opt=(${netlist_opt[@]+"${netlist_opt[@]}"})
    else
      sources+=("$out/blocks/$module/$module.sv" "$(realpath "$out/blocks/$module/lib$module.a")")
    fi
  done

  # shellcheck disable=SC2086
  if ! timed "$dir/build.time" verilator --binary --timing --assert -Wno-fatal \
    -Werror-USERERROR -Werror-USERFATAL -Wwarn-PINNOTFOUND "${cell_flags[@]}" -j "$jobs" \
    ${top_opt[@]+"${top_opt[@]}"} \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS "-f $PWD/scripts/tb_top_opt.mk" --Mdir "$dir/obj" \
    ${cache_flags[@]+"${cache_flags[@]}"} \
    -o ../Vtb_top -f "$dir/mixed.f" --top-module tb_top $test_params \
    ${cell_files[@]+"${cell_files[@]}"} ${sources[@]+"${sources[@]}"} \
    >"$dir/build.log" 2>&1 || [ ! -x "$dir/Vtb_top" ]; then
    echo "gls: the mixed build of $unit failed, last lines of $dir/build.log:"
    grep -v "SPECIFYIGN" "$dir/build.log" | tail -n 20
    echo "did not build" >"$dir/verdict"
    return 1
  fi
  if ! check_ports "$dir/build.log"; then
    echo "ports differ" >"$dir/verdict"
    return 1
  fi
  report "building the mixed run of $unit" "$dir/build.time"
  echo "gls: running $test_name seed $seed with $unit from the netlist, log $dir/run.log"
  run_tb_top "$dir" "$dir/run.log" "$dir/verdict"
}

# Mixed runs of every unit, or of those in GLS_UNITS, each a row of the
# results table. The default starts with the RTL alone (none) for its cycles.
run_mixed() {
  local units unit failed=0 dir start
  out=$work/top
  if [ "${GLS_UNITS:-}" != none ]; then
    prepare_blocks "${GLS_UNITS:-}" || return 1
    record "mixed: libraries" passed "" "$((SECONDS - check_start))" "$check_kb"
  fi
  units=${GLS_UNITS:-none $(awk '$2 != "lpc_top" { print $2 }' "$out/netlist.list")}
  for unit in $units; do
    start=$SECONDS
    check_kb=0
    check_cycles=
    run_mixed_unit "$unit" || failed=1
    dir=$work/mixed/$unit${GLS_PROBE:+.probe_$GLS_PROBE}
    record "mixed $unit" "$(cat "$dir/verdict" 2>/dev/null || echo "no verdict")" "$check_cycles" \
      "$((SECONDS - start))" "$check_kb"
  done
  recorded=1
  return $failed
}

# One top-level test of tb_top on the netlist in Verilator
run_test() {
  local log=$work/$test_name.log
  prepare_blocks || return 1

  # A parameter that tb_top passes to the netlist's lpc_top is not found, so
  # PINNOTFOUND is kept a warning and any such warning about a port fails
  echo "gls: building tb_top with $test_params"
  local -a sources=()
  for module in $glue; do
    sources+=("$out/netlist/$module.v")
  done
  for module in $leaves; do
    sources+=("$out/blocks/$module/$module.sv" "$(realpath "$out/blocks/$module/lib$module.a")")
  done
  rm -f "$out/Vtb_top"
  # shellcheck disable=SC2086
  if ! timed "$work/top_build.time" verilator --binary --timing --assert -Wno-fatal \
    -Werror-USERERROR -Werror-USERFATAL -Wwarn-PINNOTFOUND "${cell_flags[@]}" -j "$jobs" \
    ${netlist_opt[@]+"${netlist_opt[@]}"} \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS "-f $PWD/scripts/tb_top_opt.mk" --Mdir "$out" \
    ${cache_flags[@]+"${cache_flags[@]}"} \
    -o Vtb_top -f dv/gls/gls_top.f --top-module tb_top $test_params \
    "${verilator_cells[@]}" "${sources[@]}" >"$work/top_build.log" 2>&1 ||
    [ ! -x "$out/Vtb_top" ]; then
    echo "gls: tb_top did not build, last lines of $work/top_build.log:"
    grep -v "SPECIFYIGN" "$work/top_build.log" | tail -n 20
    return 1
  fi
  check_ports "$work/top_build.log" || return 1
  report "building tb_top" "$work/top_build.time"

  # Run the test as tests.list runs it
  echo "gls: running $test_name seed $seed, log $log"
  run_tb_top "$out" "$log" "$out/verdict" || {
    echo "gls: $test_name FAILED"
    return 1
  }
  echo "gls: $test_name passed"
}

# Run each check, print the results table and fail if any check fails
check_inputs || exit 1
results=$work/results.txt
printf "%-28s %-30s %9s %9s %9s\n" check result cycles wall_s peak_mb >"$results"
steps=${GLS_STEPS:-cells ring models capacity reset test_reset mixed test}
failed=0
for step in $steps; do
  check_start=$SECONDS
  check_kb=0
  check_cycles=
  recorded=
  echo "gls: check $step"
  case $step in
    cells)
      run_cells
      ;;
    ring)
      run_ring
      ;;
    models)
      run_models
      ;;
    reset)
      run_reset reset "$netlist" "${GLS_NETLIST_HINT:-make synth SYNTH_BUILD=reduced}" ""
      ;;
    test_reset)
      run_reset test_reset "$test_netlist" "${GLS_TEST_NETLIST_HINT:-make synth}" \
        "${GLS_TEST_RESET_PARAMS:-}"
      ;;
    capacity)
      run_capacity
      ;;
    mixed)
      run_mixed
      ;;
    test)
      run_test
      ;;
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
    record "$step" "$result" "$check_cycles" "$((SECONDS - check_start))" "$check_kb"
  elif [ "$result" = FAILED ]; then
    record "$step" "FAILED, see the rows above" "" "$((SECONDS - check_start))" "$check_kb"
  fi
done
echo "gls: results, $results:"
cat "$results"
exit $failed
