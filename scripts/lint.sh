#!/usr/bin/env bash
# Lint of the builds and testbenches
set -uo pipefail
cd "$(dirname "$0")/.."

out="${BUILD:-build}/lint"
jobs="${JOBS:-$(nproc)}"
finding='^%(Warning|Error)|(^|: )(warning|error):'
labels=()
start=$SECONDS
mkdir -p "$out"
rm -f "$out"/*.status "$out"/*.time

for tool in verilator slang verible-verilog-format; do
  if ! command -v "$tool" >/dev/null; then
    echo "lint: $tool is not on PATH"
    exit 1
  fi
done

# Start one background step
run_step() {
  local label=$1 log="$out/${1// /_}.log"
  shift
  labels+=("$label")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "lint: started $label"
  (
    TIMEFORMAT='%R %U %S'
    { time "$@" >"$log" 2>&1; } 2>"$log.time"
    status=$?
    echo $status >"$log.status"
    echo "lint: ended $label, exit $status"
  ) &
}

# Check that rtl/lpc.f lists every RTL file once and nothing else
check_file_list() {
  local listed file status=0
  listed=$(grep -E '^[[:space:]]*rtl/.*\.sv[[:space:]]*$' rtl/lpc.f | sed 's/[[:space:]]//g' | sort)
  for file in $(find rtl -name '*.sv' | sort); do
    grep -qx "$file" <<<"$listed" || { echo "warning: $file is not in rtl/lpc.f"; status=1; }
  done
  for file in $(uniq -d <<<"$listed"); do
    echo "error: rtl/lpc.f lists $file more than once"
    status=1
  done
  for file in $listed; do
    [ -f "$file" ] || { echo "error: rtl/lpc.f lists $file, which does not exist"; status=1; }
  done
  return $status
}

# Check the Verible format
check_format() {
  local file status=0
  for file in $(find rtl -name '*.sv' | sort); do
    if ! verible-verilog-format --flagfile=lint/verible_format.flags --verify "$file" \
      >/dev/null 2>&1; then
      echo "error: $file differs from verible-verilog-format --flagfile=lint/verible_format.flags"
      status=1
    fi
  done
  return $status
}

# Expect a refused build
check_rejected() {
  local tool=$1 message=$2 output status=0
  shift 2
  # Make the refusal an error, so Verilator stops after elaboration
  if [ "$tool" = verilator ]; then
    output=$(verilator --lint-only -Wall -Wno-fatal -Werror-USERERROR lint/verilator.vlt \
      -f rtl/lpc.f --top-module lpc_top "$@" 2>&1) || status=$?
  else
    output=$(slang -q --error-limit=0 -f lint/slang.f -f rtl/lpc.f --top lpc_top "$@" 2>&1) ||
      status=$?
  fi
  if [ "$status" -eq 0 ]; then
    echo "error: the build was accepted, expected \"$message\""
    return 1
  fi
  if ! grep -qF -- "$message" <<<"$output"; then
    echo "error: the build was refused without \"$message\":"
    grep -E "$finding" <<<"$output" | head -n 5
    return 1
  fi
  echo "refused with \"$message\""
}

# Lint one build
lint_build() {
  local build=$1 file_list=$2
  shift 2
  run_step "$build lpc_top verilator" \
    verilator --lint-only -Wall lint/verilator.vlt -f "$file_list" --top-module lpc_top "$@"
  run_step "$build lpc_top slang" slang -q -f lint/slang.f -f "$file_list" --top lpc_top "$@"
}

run_step "file list" check_file_list
run_step "verible format" check_format
run_step "pnr units" python3 scripts/pnr_units_check.py

# Lint shipped and range builds
lint_build default rtl/lpc.f
lint_build minimal rtl/lpc_minimal.f
for build in range_min range_max home2048 sf128k; do
  if ! args=$(awk -v name="$build" '$1 == name { $1 = ""; print; found = 1 }
      END { exit !found }' dv/tests/configs); then
    echo "lint: build $build is not in dv/tests/configs"
    exit 1
  fi
  # shellcheck disable=SC2086
  lint_build "$build" rtl/lpc.f $args
done

# Check that each size that cannot work is refused with its message
while read -r name line; do
  [ -n "$name" ] && [ "${name:0:1}" != "#" ] || continue
  params=${line%% : *} message=${line#* : }
  if [ -z "$params" ] || [ -z "$message" ] || [ "$message" = "$line" ]; then
    echo "lint: lint/rejected_builds: cannot read \"$name $line\""
    exit 1
  fi
  for tool in verilator slang; do
    # shellcheck disable=SC2086
    run_step "rejected $name $tool" check_rejected "$tool" "$message" $params
  done
done <lint/rejected_builds

# Lint every testbench
testbench=(verilator --lint-only -Wall --timing lint/verilator.vlt lint/testbench.vlt)
run_step "testbench tb_top verilator" "${testbench[@]}" -f rtl/lpc.f -f dv/tb/tb.f \
  --top-module tb_top
for file_list in dv/unit/*/tb.f; do
  unit=$(basename "$(dirname "$file_list")")
  run_step "testbench tb_$unit verilator" "${testbench[@]}" -f "$file_list" --top-module "tb_$unit"
done
wait

# Report every step in order
failures=0
for label in "${labels[@]}"; do
  log="$out/${label// /_}.log"
  status=$(cat "$log.status" 2>/dev/null || echo missing)
  read -r wall user system <"$log.time" 2>/dev/null || wall=0 user=0 system=0
  took=$(awk -v w="$wall" -v u="$user" -v s="$system" 'BEGIN { printf "%.0f s, %.0f CPU s", w, u + s }')
  if [ "$status" = 0 ]; then
    echo "lint: $label: clean ($took)"
  else
    failures=$((failures + 1))
    count=$(grep -E "$finding" "$log" | grep -cv "Exiting due to")
    echo "lint: $label: FAILED (exit $status, $took), $count findings"
    grep -E "$finding" "$log" | grep -v "Exiting due to" | head -n 40 | sed 's/^/    /'
  fi
done
echo "lint: ${#labels[@]} steps, $failures failed in $((SECONDS - start)) s (logs in $out)"
[ "$failures" -eq 0 ]
