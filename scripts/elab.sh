#!/usr/bin/env bash
# Yosys elaboration checks of the builds
set -uo pipefail
cd "$(dirname "$0")/.."

out="${BUILD:-build}/elab"
jobs="${ELAB_JOBS:-2}"
start=$SECONDS
mkdir -p "$out"

for tool in yosys slang; do
  if ! command -v "$tool" >/dev/null; then
    echo "elab: $tool is not on PATH"
    exit 1
  fi
done

# Elaborate and count findings
elab_build() {
  local build=$1 file_list=$2 begin=$SECONDS log="$out/$1.log" undriven_log="$out/$1.undriven.log"
  shift 2
  echo "elab: $build build ($file_list${*:+ $*}), top lpc_top"
  # The quota counters unroll one step per host and tracker entry, past
  # slang's default limit of 4,000 in a home of 2,048 entries
  if ! yosys -l "$log" -q -p "
    read_slang -f $file_list --top lpc_top --unroll-limit=65536 $*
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
  slang -q --top lpc_top -f "$file_list" -Wundriven-port -Wunassigned-variable "$@" \
    >"$undriven_log" 2>&1
  local status=$? latch_messages latch_cells loops multiple used_undriven problems undriven
  latch_messages=$(grep -c 'Latch inferred' "$log")
  latch_cells=$(sed -n '/^ELAB_LATCH_CELLS$/,/objects/p' "$log" | grep -oE '^[0-9]+ objects' |
    cut -d' ' -f1)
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
  if [ $((latch_messages + latch_cells + problems + undriven)) -ne 0 ]; then
    echo "  FAILED, findings:"
    grep -E 'Latch inferred|found logic loop|multiple conflicting|has no driver|is a latch' "$log" |
      head -n 20 | sed 's/^/    /'
    grep -E 'warning: ' "$undriven_log" | head -n 20 | sed 's/^/    /'
    return 1
  fi
  echo "  clean in $((SECONDS - begin)) s"
}

# Elaborate the builds named on the command line, or else the shipped, corner
# and range builds, $jobs at a time. range_max goes first and home2048 last to
# keep the two largest apart, because each of them takes 5 to 10 GB.
builds=("$@")
[ "$#" -ne 0 ] || builds=(range_max sf128k h2m16 default h8m3 minimal range_min home2048)
declare -A args
for build in "${builds[@]}"; do
  case $build in
    default) args[$build]="rtl/lpc.f" ;;
    minimal) args[$build]="rtl/lpc_minimal.f" ;;
    *)
      if ! args[$build]="rtl/lpc.f $(awk -v name="$build" '$1 == name { $1 = ""; print; found = 1 }
          END { exit !found }' dv/tests/configs)"; then
        echo "elab: build $build is not in dv/tests/configs"
        exit 1
      fi
      ;;
  esac
done
declare -A job
for build in "${builds[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "elab: started $build"
  # shellcheck disable=SC2086
  elab_build "$build" ${args[$build]} >"$out/$build.report" &
  job[$build]=$!
done

# Report each build in order
failures=0
for build in "${builds[@]}"; do
  wait "${job[$build]}" || failures=$((failures + 1))
  cat "$out/$build.report"
done
echo "elab: ${#builds[@]} builds, $failures failed in $((SECONDS - start)) s (logs in $out)"
[ "$failures" -eq 0 ]
