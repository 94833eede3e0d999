#!/usr/bin/env bash
# Lint, tests, elaboration, coverage, formal proofs and mutants, with each target's time
set -uo pipefail
cd "$(dirname "$0")/.."

build="${BUILD:-build}"
jobs="${JOBS:-$(nproc)}"
out="$build/ci"
mkdir -p "$out"
rm -f "$out"/*.status "$out"/*.time "$build/test/cpu.json"
start=$SECONDS
TIMEFORMAT='%R %U %S'

# Run one make target with its own log, keeping its status and times
timed() {
  local target=$1
  shift
  { time env "$@" make --no-print-directory "$target" >"$out/$target.log" 2>&1; } \
    2>"$out/$target.time"
  echo $? >"$out/$target.status"
}

# Lint, elab and formal run beside the test pool. They end within the first
# third of the run, and the compiles of a build join the pool's job server,
# so the pool takes every core rather than leave two idle after they end.
# Below four cores each of them takes one job, which leaves most of the
# machine to the pool.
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
test_jobs=$jobs

# Tests and mutants share one job pool, each mutant after its test passes
echo "ci: make test and make mutants with $test_jobs jobs"
{ time python3 scripts/tests.py run --build "$build" --jobs "$test_jobs" \
  --timeout "${TEST_TIMEOUT:-300}" --mutants --mutant-timeout "${MUTANT_TIMEOUT:-300}"; } \
  2>"$out/pool.time"
test_status=$?

# Coverage reads the coverage files that the test runs left
echo "ci: make coverage"
timed coverage
cat "$out/coverage.log"
wait

# Show lint, elab and formal
status=$test_status
for target in lint elab formal; do
  echo "ci: ---- make $target ----"
  cat "$out/$target.log"
done

# Print every target's wall and CPU seconds, the pool split by tests.py
cpu_of() {
  python3 -c 'import json, sys; print("%.0f" % json.load(open(sys.argv[1])).get(sys.argv[2], 0))' \
    "$build/test/cpu.json" "$1" 2>/dev/null || echo 0
}
read -r pool_wall pool_user pool_system <"$out/pool.time"
pool_cpu=$(python3 -c "print('%.0f' % ($pool_user + $pool_system))")
test_cpu=$(cpu_of test)
mutant_cpu=$(cpu_of mutants)
total_cpu=0
echo "ci: target      status  wall s   CPU s"
for target in lint test elab coverage formal mutants; do
  case $target in
    test)
      result=$test_status wall=$pool_wall cpu=$((pool_cpu - mutant_cpu)) ;;
    mutants)
      result=$test_status wall=$pool_wall cpu=$mutant_cpu ;;
    *)
      result=$(cat "$out/$target.status" 2>/dev/null || echo missing)
      read -r wall user system <"$out/$target.time" || wall=0 user=0 system=0
      cpu=$(python3 -c "print('%.0f' % ($user + $system))") ;;
  esac
  if [ "$result" != 0 ]; then
    status=1
  fi
  total_cpu=$((total_cpu + cpu))
  printf 'ci: %-10s %7s %7.0f %7s\n' "$target" "$result" "$wall" "$cpu"
done
printf 'ci: make test and make mutants share one pool of %.0f s, %s s of CPU in builds and tests, %s s in mutants\n' \
  "$pool_wall" "$test_cpu" "$mutant_cpu"
printf 'ci: %-10s %7s %7s %7s\n' all "$status" "$((SECONDS - start))" "$total_cpu"
exit "$status"
