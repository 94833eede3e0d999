#!/usr/bin/env bash
# Lint and elaboration beside the tests and mutants, with each target's time
set -uo pipefail
cd "$(dirname "$0")/.."

build="${BUILD:-build}"
jobs="${JOBS:-$(nproc)}"
out="$build/ci"
mkdir -p "$out"
start=$SECONDS

# Run one make target in the background with its own log
background() {
  local target=$1
  shift
  (
    begin=$SECONDS
    env "$@" make --no-print-directory "$target" >"$out/$target.log" 2>&1
    status=$?
    echo "ci: make $target took $((SECONDS - begin)) s" >>"$out/$target.log"
    echo "$status" >"$out/$target.status"
  ) &
}

# Lint and elab need a few cores each for a few minutes, so they take two
# jobs out of the test pool
rm -f "$out"/*.status
echo "ci: make lint and make elab in the background, logs in $out"
background lint JOBS=2
background elab
test_jobs=$((jobs > 4 ? jobs - 2 : jobs))

# Tests and mutants share one job pool, each mutant after its test passes
begin=$SECONDS
echo "ci: make test and make mutants with $test_jobs jobs"
python3 scripts/tests.py run --build "$build" --jobs "$test_jobs" \
  --timeout "${TEST_TIMEOUT:-300}" --mutants --mutant-timeout "${MUTANT_TIMEOUT:-300}"
test_status=$?
echo "ci: make test and make mutants took $((SECONDS - begin)) s"
wait

# Show lint and elab, then the verdict
status=$test_status
for target in lint elab; do
  echo "ci: ---- make $target ----"
  cat "$out/$target.log"
  if [ "$(cat "$out/$target.status" 2>/dev/null)" != 0 ]; then
    status=1
  fi
done
echo "ci: lint $(cat "$out/lint.status"), elab $(cat "$out/elab.status"), test and mutants $test_status (0 is a pass), $((SECONDS - start)) s in all"
exit "$status"
