#!/bin/bash
# count results; a test listed in the known-issues file may fail without failing the run
dir=$1; xfail=$2; shift 2
pass=0; fail=0; known=0
for t in "$@"; do
  r=$(cat "$dir/$t" 2>/dev/null || echo MISSING)
  if [ "$r" = PASS ]; then
    pass=$((pass+1))
  elif grep -q "^$t " "$xfail" 2>/dev/null; then
    known=$((known+1)); echo "known issue: $t ($r)"
  else
    fail=$((fail+1)); echo "failed: $t ($r)"
  fi
done
echo "$pass passed, $fail failed, $known skipped"
[ $fail -eq 0 ] && [ $pass -gt 0 ]
