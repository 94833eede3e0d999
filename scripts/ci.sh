#!/usr/bin/env bash
# CI targets with their times
set -uo pipefail
cd "$(dirname "$0")/.."

: "${TEST_TIMEOUT:?must be set, run make ci}" "${MUTANT_TIMEOUT:?must be set, run make ci}"
build="${BUILD:-build}"
jobs="${JOBS:-$(nproc)}"
out="$build/ci"
start=$SECONDS
TIMEFORMAT='%R %U %S'
mkdir -p "$out"
rm -f "$out"/*.status "$out"/*.time "$build/test/cpu.json"

# Run one timed target
timed() {
  local target=$1
  shift
  { time env "$@" make --no-print-directory "$target" >"$out/$target.log" 2>&1; } \
    2>"$out/$target.time"
  echo $? >"$out/$target.status"
}

# Run lint, elab and formal beside the test pool. They end within the first
# third of the run, so the pool takes every core. Below four cores they take
# one job each.
if [ "$jobs" -ge 4 ]; then
  lint_jobs=2 elab_jobs=2 formal_jobs=3
else
  lint_jobs=1 elab_jobs=1 formal_jobs=1
fi
echo "ci: make lint, make elab and make formal in the background with $lint_jobs, $elab_jobs" \
  "and $formal_jobs jobs, logs in $out"
timed lint JOBS=$lint_jobs &
timed elab ELAB_JOBS=$elab_jobs &
timed formal FORMAL_JOBS=$formal_jobs &

# Tests and mutants pool
echo "ci: make test and make mutants with $jobs jobs"
{ time python3 scripts/tests.py run --build "$build" --jobs "$jobs" --timeout "$TEST_TIMEOUT" \
  --mutants --mutant-timeout "$MUTANT_TIMEOUT"; } 2>"$out/pool.time"
echo $? >"$out/pool.status"

# Read the coverage files
echo "ci: make coverage"
timed coverage
cat "$out/coverage.log"
wait
for target in lint elab formal; do
  echo "ci: ---- make $target ----"
  cat "$out/$target.log"
done

# Print the target table
status=0 total_cpu=0
if ! cpu_split=$(python3 -c 'import json, sys; table = json.load(open(sys.argv[1]))
print("%.0f %.0f" % (table["test"], table["mutants"]))' "$build/test/cpu.json" 2>/dev/null); then
  echo "ci: $build/test/cpu.json has no CPU time of the tests and the mutants"
  cpu_split="0 0" status=1
fi
read -r test_cpu mutant_cpu <<<"$cpu_split"
# The time is the last line, below anything that tests.py wrote to stderr
if ! read -r pool_wall _ < <(tail -n 1 "$out/pool.time" 2>/dev/null); then
  echo "ci: $out/pool.time is missing"
  pool_wall=0 status=1
fi
echo "ci: target      status  wall s   CPU s"
for target in lint test elab coverage formal mutants; do
  case $target in
    test | mutants) file=pool ;;
    *) file=$target ;;
  esac
  result=$(cat "$out/$file.status" 2>/dev/null || echo missing)
  if ! read -r wall user system < <(tail -n 1 "$out/$file.time" 2>/dev/null); then
    echo "ci: $out/$file.time is missing"
    wall=0 user=0 system=0 result=missing
  fi
  cpu=$(awk -v u="$user" -v s="$system" 'BEGIN { printf "%.0f", u + s }')
  [ "$target" = test ] && cpu=$((cpu - mutant_cpu))
  [ "$target" = mutants ] && cpu=$mutant_cpu
  [ "$result" = 0 ] || status=1
  total_cpu=$((total_cpu + cpu))
  printf 'ci: %-10s %7s %7.0f %7s\n' "$target" "$result" "$wall" "$cpu"
done
printf 'ci: make test and make mutants share one pool of %.0f s, %s s of CPU in builds and tests, %s s in mutants\n' \
  "$pool_wall" "$test_cpu" "$mutant_cpu"
printf 'ci: %-10s %7s %7s %7s\n' all "$status" "$((SECONDS - start))" "$total_cpu"
exit "$status"
