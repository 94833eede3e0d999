#!/usr/bin/env bash
# Yosys elaboration checks of the shipped builds
set -uo pipefail
cd "$(dirname "$0")/.."

out="${BUILD:-build}/elab"
mkdir -p "$out"

for tool in yosys slang; do
  if ! command -v "$tool" >/dev/null; then
    echo "elab: $tool is not on PATH"
    exit 1
  fi
done

# Elaborate one build and count latches, loops, undriven and multiply driven nets
elab_build() {
  local build=$1 file_list=$2
  local log="$out/$build.log"
  local undriven_log="$out/$build.undriven.log"
  echo "elab: $build build ($file_list), top lpc_top"
  if ! yosys -l "$log" -q -p "
    read_slang -f $file_list --top lpc_top
    hierarchy -check -top lpc_top
    proc
    log ELAB_LATCH_CELLS
    select -count t:\$dlatch t:\$adlatch t:\$dlatchsr
    check -nolatches
  " >/dev/null 2>&1; then
    echo "  FAILED: yosys did not finish, last lines of $log:"
    tail -n 20 "$log" | sed 's/^/    /'
    return 1
  fi

  # read_slang turns a variable that nothing drives into an x constant, which
  # check cannot see, so slang's own analysis counts those
  slang -q --top lpc_top -f "$file_list" -Wundriven-port -Wunassigned-variable >"$undriven_log" 2>&1
  local status=$?

  local latch_messages latch_cells loops multiple used_undriven problems undriven
  latch_messages=$(grep -c 'Latch inferred' "$log")
  latch_cells=$(sed -n '/^ELAB_LATCH_CELLS$/,/objects/p' "$log" | grep -oE '^[0-9]+ objects' | cut -d' ' -f1)
  loops=$(grep -c 'found logic loop' "$log")
  multiple=$(grep -c 'multiple conflicting drivers' "$log")
  used_undriven=$(grep -c 'is used but has no driver' "$log")
  problems=$(grep -oE 'Found and reported [0-9]+ problems' "$log" | grep -oE '[0-9]+' | tail -n 1)
  undriven=$(grep -cE 'warning: .*\[-W(undriven-port|unassigned-variable)\]' "$undriven_log")

  if [ -z "$latch_cells" ] || [ -z "$problems" ] || [ "$status" -ne 0 ]; then
    echo "  FAILED: could not read the results from $log and $undriven_log"
    tail -n 10 "$undriven_log" | sed 's/^/    /'
    return 1
  fi
  echo "  latches inferred by proc: $latch_messages, latch cells: $latch_cells"
  echo "  combinational loops: $loops"
  echo "  multiply driven nets: $multiple"
  echo "  used nets without a driver: $used_undriven"
  echo "  undriven output ports and unassigned variables (slang): $undriven"
  echo "  problems reported by check: $problems"
  if [ "$latch_messages" -ne 0 ] || [ "$latch_cells" -ne 0 ] || [ "$problems" -ne 0 ] ||
    [ "$undriven" -ne 0 ]; then
    echo "  FAILED, findings:"
    grep -E 'Latch inferred|found logic loop|multiple conflicting|has no driver|is a latch' "$log" |
      head -n 20 | sed 's/^/    /'
    grep -E 'warning: ' "$undriven_log" | head -n 20 | sed 's/^/    /'
    return 1
  fi
  echo "  clean"
}

# Elaborate both builds side by side
elab_build default rtl/lpc.f >"$out/default.report" &
default_job=$!
elab_build minimal rtl/lpc_minimal.f >"$out/minimal.report" &
minimal_job=$!
failures=0
wait "$default_job" || failures=$((failures + 1))
cat "$out/default.report"
wait "$minimal_job" || failures=$((failures + 1))
cat "$out/minimal.report"

echo "elab: 2 builds, $failures failed (logs in $out)"
[ "$failures" -eq 0 ]
