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

# RUN_LIMIT (seconds) raises the limit for the long tracker runs of dv/mk/top.mk
"$(dirname "$0")/timed.sh" "${BUILD:-build}/times/run.$name" \
  timeout ${RUN_LIMIT:-900} "$bin" "$@" "${cov[@]}" > "$out" 2>&1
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
