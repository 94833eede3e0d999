#!/usr/bin/env bash
# Verilator and slang lint of the shipped builds
set -uo pipefail
cd "$(dirname "$0")/.."

out="${BUILD:-build}/lint"
mkdir -p "$out"
failures=0
checked=0

# Run one lint step and show its findings
run_step() {
  local label=$1
  shift
  local log="$out/${label// /_}.log"
  checked=$((checked + 1))
  if "$@" >"$log" 2>&1; then
    echo "lint: $label: clean"
  else
    failures=$((failures + 1))
    echo "lint: $label: FAILED, $(grep -cE '^%(Warning|Error)|(^|: )(warning|error):' "$log") findings"
    grep -E '^%(Warning|Error)|(^|: )(warning|error):' "$log" | head -n 40 | sed 's/^/    /'
  fi
}

for tool in verilator slang; do
  if ! command -v "$tool" >/dev/null; then
    echo "lint: $tool is not on PATH"
    exit 1
  fi
done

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

run_step "file list" check_file_list

# Lint one top with both tools
lint_top() {
  local build=$1 file_list=$2 top=$3
  run_step "$build $top verilator" \
    verilator --lint-only -Wall lint/verilator.vlt -f "$file_list" --top-module "$top"
  run_step "$build $top slang" slang -q -f lint/slang.f -f "$file_list" --top "$top"
}

lint_top default rtl/lpc.f lpc_top
lint_top minimal rtl/lpc_minimal.f lpc_top

# Lint each unit top that the file list has and lpc_top does not instantiate yet
for unit in lpc_host_side lpc_home lpc_config; do
  if grep -Eq "^[[:space:]]*rtl/.*/$unit\.sv[[:space:]]*$" rtl/lpc.f &&
    ! grep -Eq "^[[:space:]]*$unit([[:space:]]|$)" rtl/lpc_top.sv; then
    lint_top unit "rtl/lpc.f" "$unit"
  fi
done

echo "lint: $checked steps, $failures failed (logs in $out)"
[ "$failures" -eq 0 ]
