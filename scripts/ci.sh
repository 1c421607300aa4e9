#!/bin/bash
# make ci: the targets of make lint test elab coverage formal mutants, overlapped
set -uo pipefail
cd "$(dirname "$0")/.."

# The stages of make lint test elab coverage formal mutants overlap. Lint and elaboration
# need no results and start at once at normal priority, so that they finish and free their
# few GB before the top-level C++ compile. Below 4 cores they run one after the other, because
# make test keeps every core busy on its own and side by side they would only add memory.
# The mutant rows run at low priority, so they take the cores that make test leaves free and
# run on after it. Their run limit counts CPU seconds, and the wall-time limit is raised
# because a niced run can wait long for a core. The proofs run at normal priority, because
# their limits count wall time. make test runs one job per core. The mutant rows run in two
# jobs up to 7 cores and four from 8, because each row's build already runs two compiles.
# From 4 cores the mutant stage starts beside make test. Its unmutated builds need no results,
# and its baselines wait for the results of make test (MUTANT_AFTER). The proofs start once
# every unit test has its result, when only top-level runs are left. Below 4 cores make test
# alone keeps every core busy, so the mutant stage starts once every unit test has its result
# and the proofs follow make test, which keeps their wall time and the peak memory low.
cores=$(nproc)
export MUTANT_JOBS=${MUTANT_JOBS:-$((cores >= 8 ? 4 : 2))}
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-900}
export MUTANT_WALL=${MUTANT_WALL:-7200}
export MUTANT_AFTER=build/units.done
logs=build/ci
# results of an earlier run would pass as baselines before make test clears them
rm -rf "$logs" build/units.done build/results
mkdir -p "$logs"
start=$(date +%s)
declare -A pids

stage() {
  local name=$1
  shift
  {
    local begin=$(date +%s) status=0
    "$@" > "$logs/$name.log" 2>&1 || status=$?
    echo "$name: $(( $(date +%s) - begin )) s, from $(( begin - start )) s, exit $status" > "$logs/$name.time"
    exit $status
  } &
  pids[$name]=$!
}

if [ "$cores" -ge 4 ]; then
  stage lint make lint
  stage elab make elab
else
  stage lint make lint
  lint_pid=${pids[lint]}
  stage elab bash -c "while kill -0 $lint_pid 2> /dev/null; do sleep 5; done; make elab"
fi

# make test prints to the console, the other stages to their logs
status=0
make test &
test_pid=$!
[ "$cores" -lt 4 ] || stage mutants nice -n 10 make mutants
while [ ! -f build/units.done ] && kill -0 $test_pid 2> /dev/null; do
  sleep 10
done
if [ "$cores" -ge 4 ]; then
  stage formal make formal
else
  stage mutants nice -n 10 make mutants
fi
wait $test_pid || status=1
# a make test that stopped early must not leave the baselines waiting
touch build/units.done
echo "make test: done at $(( $(date +%s) - start )) s"

stage coverage make coverage
[ "$cores" -ge 4 ] || stage formal make formal

# every stage is reported in the order of the target list, any failure fails the run
for name in lint elab coverage formal mutants; do
  wait "${pids[$name]}" || status=1
  echo "==== $name"
  cat "$logs/$name.log"
  cat "$logs/$name.time"
done
echo ".ci/run: $(( $(date +%s) - start )) s, exit $status"
exit $status
