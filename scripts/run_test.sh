#!/bin/bash
# run one simulation, record PASS or FAIL in build/results
name=$1; shift
bin=$1; shift
out=${BUILD:-build}/$name/run.log
mkdir -p ${BUILD:-build}/results

# a Verilator model writes its coverage data into the test's own folder
cov=()
case $(basename "$bin") in
  V*)
    rm -f "${BUILD:-build}/$name/coverage.dat"
    cov=("+verilator+coverage+file+${BUILD:-build}/$name/coverage.dat")
    ;;
esac

# The limit counts CPU seconds, so a run slowed by load or by fewer cores is not stopped early.
# A run that waits without using the CPU is stopped at three times the limit in wall time.
# RUN_LIMIT raises the limit for the long tracker runs of dv/mk/top.mk.
limit=${RUN_LIMIT:-900}
(
  ulimit -t "$limit"
  exec "$(dirname "$0")/timed.sh" "${BUILD:-build}/times/run.$name" \
    timeout $((limit * 3)) "$bin" "$@" "${cov[@]}"
) > "$out" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$out" && ! grep -q "^TEST FAILED" "$out"; then
  echo PASS > ${BUILD:-build}/results/$name
  echo "PASS $name"
else
  echo FAIL > ${BUILD:-build}/results/$name
  echo "FAIL $name (rc $rc, log $out)"
  tail -15 "$out"
fi
exit 0
