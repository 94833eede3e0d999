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
# Verilator's data-flow optimization lets a flop model of the cells take the
# value that the flop before it takes at the same edge, so it is turned off
# wherever Verilator reads the cell models
cell_flags=(--x-initial unique -fno-dfg)

# Verilate the netlist at -O0, because at its default optimizations Verilator
# holds two outputs of the lpc_capacity netlist one cycle too long in the
# capacity case, where Icarus and -O0 follow the RTL. An empty
# GLS_VERILATOR_OPT gives Verilator's own default
read -r -a netlist_opt <<<"${GLS_VERILATOR_OPT--O0}"

macros=(rtl/common/macros/*.sv)
mkdir -p "$work"

# Share compiled objects between the blocks, whose runtime files are the
# same, and between runs
cache_flags=()
if command -v ccache >/dev/null; then
  cache_flags=(-MAKEFLAGS OBJCACHE=ccache)
  export CCACHE_DIR=${CCACHE_DIR:-$work/ccache}
fi

# Run a command with its wall time and peak memory written to a file
timed() {
  local stats=$1
  shift
  /usr/bin/time -o "$stats" -f "%e s, %M KB" "$@"
}

# Print the wall time and peak memory of a step
report() {
  echo "gls: $1 took $(tail -n 1 "$2")"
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
    "$cells"/*RVT*.v "$cells/empty.v" "$net" >"$work/${name}_compile.log" 2>&1; then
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
  if [ $status -ne 0 ] || ! grep -q "^GLS RESET PASSED" "$log" || grep -q "FAILED" "$log"; then
    echo "gls: $name check FAILED (exit $status)"
    return 1
  fi
  echo "gls: $name check passed"
}

# Flop chain of the cell models in both simulators, which must agree for the
# top-level test in Verilator to mean anything
run_cells() {
  local out=$work/cells
  local status=0
  mkdir -p "$out"
  echo "gls: running the flop chain check in Icarus"
  if ! iverilog -g2012 -s tb_gls_cells -o "$out/cells.vvp" dv/gls/tb_gls_cells.sv \
    "$cells"/*RVT*.v "$cells/empty.v" >"$out/icarus_compile.log" 2>&1; then
    echo "gls: the flop chain check did not compile in Icarus"
    return 1
  fi
  vvp -n "$out/cells.vvp" >"$out/icarus.log" 2>&1
  grep -E "stage pattern|GLS CELLS" "$out/icarus.log"
  grep -q "^GLS CELLS PASSED" "$out/icarus.log" || status=1

  echo "gls: running the flop chain check in Verilator"
  if ! verilator --binary --timing -Wno-fatal "${cell_flags[@]}" --Mdir "$out/obj" \
    --top-module tb_gls_cells dv/gls/tb_gls_cells.sv "$cells"/*RVT*.v "$cells/empty.v" \
    >"$out/verilator_build.log" 2>&1; then
    echo "gls: the flop chain check did not build in Verilator"
    return 1
  fi
  "$out/obj/Vtb_gls_cells" +verilator+rand+reset+2 >"$out/verilator.log" 2>&1
  grep -E "stage pattern|GLS CELLS" "$out/verilator.log"
  grep -q "^GLS CELLS PASSED" "$out/verilator.log" || status=1
  return $status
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
  if [ -f "$dir/lib$module.a" ] && [ "$dir/lib$module.a" -nt "$out/netlist/$module.v" ] &&
    [ "$(cat "$dir.flags" 2>/dev/null)" = "${cell_flags[*]} ${netlist_opt[*]}" ]; then
    echo "gls: block $module is up to date"
    return 0
  fi
  rm -rf "$dir"
  mkdir -p "$dir"
  # Keep every C++ file a compile of its own, because one job would
  # otherwise group them all into one file
  if ! timed "$dir.time" verilator --cc --build -j 1 --output-groups 0 --lib-create "$module" \
    --top-module "$module" --Mdir "$dir" -Wno-fatal "${cell_flags[@]}" ${netlist_opt[@]+"${netlist_opt[@]}"} \
    -MAKEFLAGS VM_PARALLEL_BUILDS=1 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
    ${cache_flags[@]+"${cache_flags[@]}"} \
    "${macros[@]}" "$cells"/*RVT*.v "$cells/empty.v" "$out/netlist/$module.v" \
    >"$dir.log" 2>&1; then
    echo "gls: block $module did not build, last lines of $dir.log:"
    grep -v "SPECIFYIGN" "$dir.log" | tail -n 10
    rm -f "$dir/lib$module.a"
    return 1
  fi
  echo "${cell_flags[*]} ${netlist_opt[*]}" >"$dir.flags"
  echo "gls: block $module took $(tail -n 1 "$dir.time")"
}

# lpc_capacity of the test netlist against its RTL, with the stimulus that
# stops bring-up in the mixed run of lpc_config, in Verilator with the flags of
# the libraries and, for the netlist alone, in Icarus
run_capacity() {
  local dir=$work/capacity
  check_netlist "$test_netlist" "${GLS_TEST_NETLIST_HINT:-make synth}" || return 1
  mkdir -p "$dir"
  split_netlist "$test_netlist" "$work/top/netlist"
  sed 's/^module lpc_capacity(/module lpc_capacity_gate(/' "$work/top/netlist/lpc_capacity.v" \
    >"$dir/lpc_capacity_gate.v"
  echo "gls: running the capacity case in Icarus, netlist alone"
  if ! iverilog -g2012 -DGLS_NETLIST_ONLY -s tb_gls_capacity -o "$dir/capacity.vvp" \
    dv/gls/tb_gls_capacity.sv "$cells"/*RVT*.v "$cells/empty.v" "$dir/lpc_capacity_gate.v" \
    >"$dir/icarus_compile.log" 2>&1; then
    echo "gls: the capacity case did not compile in Icarus"
    return 1
  fi
  vvp -n "$dir/capacity.vvp" +trace >"$dir/icarus.log" 2>&1
  grep -E "GLS CAPACITY" "$dir/icarus.log"
  echo "gls: running the capacity case in Verilator ${netlist_opt[*]:-at its default}, RTL against netlist"
  if ! verilator --binary --timing -Wno-fatal "${cell_flags[@]}" \
    ${netlist_opt[@]+"${netlist_opt[@]}"} --Mdir "$dir/obj" --top-module tb_gls_capacity rtl/lpc_pkg.sv rtl/common/lpc_rr_arb.sv \
    rtl/common/lpc_ram_1rw.sv "${macros[@]}" rtl/cfg/lpc_capacity.sv dv/gls/tb_gls_capacity.sv \
    "$cells"/*RVT*.v "$cells/empty.v" "$dir/lpc_capacity_gate.v" >"$dir/verilator_build.log" 2>&1; then
    echo "gls: the capacity case did not build in Verilator"
    return 1
  fi
  "$dir/obj/Vtb_gls_capacity" +verilator+rand+reset+2 +trace >"$dir/verilator.log" 2>&1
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
  export -f build_block timed
  export cells
  export CACHE_FLAGS="${cache_flags[*]}"
  export CELL_FLAGS="${cell_flags[*]}"
  export NETLIST_OPT="${netlist_opt[*]}"
  export MACROS="${macros[*]}"
  local start=$SECONDS
  if [ ${#build[@]} -gt 0 ] && ! printf '%s\n' "${build[@]}" | xargs -P "$jobs" -I{} bash -c \
    'macros=($MACROS); cache_flags=($CACHE_FLAGS); cell_flags=($CELL_FLAGS)
     netlist_opt=($NETLIST_OPT)
     build_block "$1" "$2"' _ {} "$out"; then
    echo "gls: a block of the netlist did not build"
    return 1
  fi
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
  (cd "$dir" && timed "$dir/run.time" timeout "$timeout_seconds" ./Vtb_top \
    "+TEST=$test_name" "+SEED=$seed" "+verilator+seed+$seed" +verilator+rand+reset+2) \
    >"$log" 2>&1
  local status=$?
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
      cell_files=("$cells"/*RVT*.v "$cells/empty.v")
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

# Mixed runs of every unit, or of those in GLS_UNITS, with a table of results
run_mixed() {
  local units unit failed=0 table=$work/mixed.txt
  out=$work/top
  if [ "${GLS_UNITS:-}" != none ]; then
    prepare_blocks "${GLS_UNITS:-}" || return 1
  fi
  units=${GLS_UNITS:-$(awk '$2 != "lpc_top" { print $2 }' "$out/netlist.list")}
  printf "%-24s %-26s %8s %10s %10s %10s\n" unit result cycles build_s run_s run_kb >"$table"
  for unit in $units; do
    run_mixed_unit "$unit" || failed=1
    local dir=$work/mixed/$unit${GLS_PROBE:+.probe_$GLS_PROBE}
    printf "%-24s %-26s %8s %10s %10s %10s\n" "$unit" "$(cat "$dir/verdict" 2>/dev/null)" \
      "$(last_cycle "$dir/run.log" 2>/dev/null)" \
      "$(tail -n 1 "$dir/build.time" 2>/dev/null | awk '{ print $1 }')" \
      "$(tail -n 1 "$dir/run.time" 2>/dev/null | awk '{ print $1 }')" \
      "$(tail -n 1 "$dir/run.time" 2>/dev/null | awk '{ print $3 }')" >>"$table"
  done
  echo "gls: mixed runs, $table:"
  cat "$table"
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
    "$cells"/*RVT*.v "$cells/empty.v" "${sources[@]}" >"$work/top_build.log" 2>&1 ||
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

# Run each check and fail if any fails
check_inputs || exit 1
steps=${GLS_STEPS:-cells capacity reset test_reset mixed test}
failed=0
summary=
for step in $steps; do
  case $step in
    cells)
      run_cells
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
    summary="$summary $step passed,"
  else
    summary="$summary $step FAILED,"
    failed=1
  fi
done
echo "gls:${summary%,}"
exit $failed
