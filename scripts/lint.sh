#!/usr/bin/env bash
# Verilator and slang lint of the shipped builds, the range builds and the testbench
set -uo pipefail
cd "$(dirname "$0")/.."

out="${BUILD:-build}/lint"
jobs="${JOBS:-$(nproc)}"
mkdir -p "$out"
rm -f "$out"/*.status "$out"/*.time
labels=()
start=$SECONDS

# Report patterns of both tools
finding='^%(Warning|Error)|(^|: )(warning|error):'

for tool in verilator slang verible-verilog-format; do
  if ! command -v "$tool" >/dev/null; then
    echo "lint: $tool is not on PATH"
    exit 1
  fi
done

# Start one lint step in the background, at most $jobs at a time
run_step() {
  local label=$1
  shift
  local log="$out/${label// /_}.log"
  labels+=("$label")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  (
    TIMEFORMAT='%R %U %S'
    { time "$@" >"$log" 2>&1; } 2>"$log.time"
    echo $? >"$log.status"
  ) &
}

# Check that rtl/lpc.f lists every RTL file and nothing else
check_file_list() {
  local listed status=0
  listed=$(grep -E '^[[:space:]]*rtl/.*\.sv[[:space:]]*$' rtl/lpc.f | sed 's/[[:space:]]//g' | sort)
  for file in $(find rtl -name '*.sv' | sort); do
    if ! grep -qx "$file" <<<"$listed"; then
      echo "warning: $file is not in rtl/lpc.f"
      status=1
    fi
  done
  for file in $(uniq -d <<<"$listed"); do
    echo "error: rtl/lpc.f lists $file more than once"
    status=1
  done
  for file in $listed; do
    if [ ! -f "$file" ]; then
      echo "error: rtl/lpc.f lists $file, which does not exist"
      status=1
    fi
  done
  return $status
}

# Expect a build to be refused at elaboration with its message
check_rejected() {
  local tool=$1 message=$2
  shift 2
  local status=0 output
  # Make the refusal an error, so that Verilator stops after elaboration rather
  # than lint the whole design at a size that cannot work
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

# Parameters of a build in dv/tests/configs
config_args() {
  awk -v name="$1" '$1 == name { $1 = ""; print; found = 1 } END { exit !found }' dv/tests/configs
}

# Lint one top with both tools
lint_top() {
  local build=$1 file_list=$2 top=$3
  shift 3
  run_step "$build $top verilator" \
    verilator --lint-only -Wall lint/verilator.vlt -f "$file_list" --top-module "$top" "$@"
  run_step "$build $top slang" slang -q -f lint/slang.f -f "$file_list" --top "$top" "$@"
}

run_step "file list" check_file_list

# Check that every RTL file is in the Verible format of lint/verible_format.flags
check_format() {
  local file status=0
  for file in $(find rtl -name '*.sv' | sort); do
    if ! verible-verilog-format --flagfile=lint/verible_format.flags --verify "$file" >/dev/null 2>&1; then
      echo "error: $file differs from verible-verilog-format --flagfile=lint/verible_format.flags"
      status=1
    fi
  done
  return $status
}

run_step "verible format" check_format

# Check the unit list of make pnr against the elaborated reduced build
run_step "pnr units" python3 scripts/pnr_units_check.py

# Shipped builds
lint_top default rtl/lpc.f lpc_top
lint_top minimal rtl/lpc_minimal.f lpc_top

# Range builds at the ends of every size range
for build in range_min range_max home2048; do
  if ! args=$(config_args "$build"); then
    echo "lint: build $build is not in dv/tests/configs"
    exit 1
  fi
  # shellcheck disable=SC2086
  lint_top "$build" rtl/lpc.f lpc_top $args
done

# Lint each unit top that the file list has and lpc_top does not instantiate yet
for unit in lpc_host_side lpc_home lpc_config; do
  if grep -Eq "^[[:space:]]*rtl/.*/$unit\.sv[[:space:]]*$" rtl/lpc.f &&
    ! grep -Eq "^[[:space:]]*$unit([[:space:]]|$)" rtl/lpc_top.sv; then
    lint_top unit "rtl/lpc.f" "$unit"
  fi
done

# Sizes that cannot work, each refused with its message
while IFS= read -r line; do
  line=${line%%#*}
  [ -n "${line// /}" ] || continue
  name=$(awk '{print $1}' <<<"$line")
  params=$(sed -E 's/^[^ ]+ +//; s/ +: .*$//' <<<"$line")
  message=$(sed -E 's/^[^:]*: +//' <<<"$line")
  if [ -z "$params" ] || [ -z "$message" ] || [ "$message" = "$line" ]; then
    echo "lint: lint/rejected_builds: cannot read \"$line\""
    exit 1
  fi
  for tool in verilator slang; do
    # shellcheck disable=SC2086
    run_step "rejected $name $tool" check_rejected "$tool" "$message" $params
  done
done <lint/rejected_builds

# Testbench at the default parameters, and every unit testbench
run_step "testbench tb_top verilator" \
  verilator --lint-only -Wall --timing lint/verilator.vlt lint/testbench.vlt \
  -f rtl/lpc.f -f dv/tb/tb.f --top-module tb_top
for file_list in dv/unit/*/tb.f; do
  unit=$(basename "$(dirname "$file_list")")
  run_step "testbench tb_$unit verilator" \
    verilator --lint-only -Wall --timing lint/verilator.vlt lint/testbench.vlt \
    -f "$file_list" --top-module "tb_$unit"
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
