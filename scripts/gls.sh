#!/usr/bin/env bash
# Gate-level runs of the reduced build

set -u
cd "$(dirname "$0")/.."

work=${GLS_WORK:-build/gls}
netlist=${GLS_NETLIST:?}
test_netlist=${GLS_TEST_NETLIST:-$netlist}
test_params=${GLS_TEST_PARAMS:-}
test_name=${GLS_TEST:-private_write}
seed=${GLS_SEED:-2}
timeout_seconds=${GLS_TIMEOUT:-14400}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
macros=(rtl/common/macros/*.sv)
mkdir -p "$work"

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
  local log=$work/reset.log
  check_netlist "$netlist" "${GLS_NETLIST_HINT:-make synth SYNTH_BUILD=reduced}" || return 1
  echo "gls: compiling the reset check on $netlist"

  # Icarus says sorry about conditional edge paths in the flop models and
  # leaves them out, which loses only their delays
  if ! timed "$work/reset_compile.time" iverilog -g2012 -s tb_gls_reset -o "$work/reset.vvp" \
    rtl/lpc_pkg.sv dv/gls/tb_gls_reset.sv "${macros[@]}" "$cells"/*RVT*.v "$cells/empty.v" \
    "$netlist" >"$work/reset_compile.log" 2>&1; then
    echo "gls: the reset check did not compile, last lines of $work/reset_compile.log:"
    grep -v "sorry: ifnone" "$work/reset_compile.log" | tail -n 20
    return 1
  fi
  report "compiling the reset check" "$work/reset_compile.time"

  # Run it and read its verdict
  echo "gls: running the reset check, log $log"
  timed "$work/reset.time" timeout "$timeout_seconds" vvp -n "$work/reset.vvp" >"$log" 2>&1
  local status=$?
  grep -E "X/Z on|GLS RESET" "$log" | head -n 50
  report "the reset check" "$work/reset.time"
  if [ $status -ne 0 ] || ! grep -q "^GLS RESET PASSED" "$log" || grep -q "FAILED" "$log"; then
    echo "gls: reset check FAILED (exit $status)"
    return 1
  fi
  echo "gls: reset check passed"
}

# One top-level test of tb_top on the netlist in Verilator
run_test() {
  local out=$work/top
  local log=$work/$test_name.log
  check_netlist "$test_netlist" "${GLS_TEST_NETLIST_HINT:-make synth}" || return 1
  mkdir -p "$out"
  echo "gls: building tb_top on $test_netlist with $test_params"

  # A parameter that tb_top passes to the netlist's lpc_top is not found, so
  # PINNOTFOUND is kept a warning and any such warning about a port fails
  rm -f "$out/Vtb_top"
  if ! timed "$work/top_build.time" verilator --binary --timing --assert -Wno-fatal \
    -Werror-USERERROR -Werror-USERFATAL -Wwarn-PINNOTFOUND --x-initial unique -j 2 \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS "-f $PWD/scripts/tb_top_opt.mk" --Mdir "$out" \
    -o Vtb_top -f dv/gls/gls_top.f --top-module tb_top $test_params \
    "$cells"/*RVT*.v "$cells/empty.v" "$test_netlist" >"$work/top_build.log" 2>&1 ||
    [ ! -x "$out/Vtb_top" ]; then
    echo "gls: tb_top did not build, last lines of $work/top_build.log:"
    grep -v "SPECIFYIGN" "$work/top_build.log" | tail -n 20
    return 1
  fi
  if grep "PINNOTFOUND" "$work/top_build.log" | grep -v "Parameter not found"; then
    echo "gls: a port of the netlist's lpc_top does not match tb_top"
    return 1
  fi
  report "building tb_top" "$work/top_build.time"

  # Run the test as tests.list runs it
  echo "gls: running $test_name seed $seed, log $log"
  (cd "$out" && timed "../top_run.time" timeout "$timeout_seconds" ./Vtb_top \
    "+TEST=$test_name" "+SEED=$seed" "+verilator+seed+$seed" +verilator+rand+reset+2) \
    >"$log" 2>&1
  local status=$?
  grep -E "^\[[0-9]+\]|TEST (PASSED|FAILED)" "$log" | tail -n 15
  report "$test_name" "$work/top_run.time"
  if [ $status -ne 0 ] || ! grep -qE "^\s*(\S+\s+)?TEST PASSED\s*$" "$log" ||
    grep -qE "TEST FAILED|^%(Error|Fatal)" "$log"; then
    echo "gls: $test_name FAILED (exit $status)"
    return 1
  fi
  echo "gls: $test_name passed"
}

# Run both and fail if either fails
check_inputs || exit 1
reset_status=0
test_status=0
run_reset || reset_status=1
run_test || test_status=1
echo "gls: reset check $([ $reset_status -eq 0 ] && echo passed || echo FAILED)," \
  "$test_name $([ $test_status -eq 0 ] && echo passed || echo FAILED)"
exit $((reset_status | test_status))
