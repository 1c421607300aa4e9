#!/bin/bash
# count results; a test listed in the known-issues file may fail without failing the run
dir=$1; xfail=$2; shift 2
pass=0; fail=0; known=0

# longest builds and runs, from the files of scripts/timed.sh beside the results
times=$(dirname "$dir")/times
if compgen -G "$times/*.*" > /dev/null; then
  echo "longest builds and runs (wall and cpu seconds):"
  for file in "$times"/*.*; do
    name=$(basename "$file")
    awk -v name="$name" 'NF == 5 { printf "%-44s %7.0f %7.0f\n", name, $3, $4 + $5 }' "$file"
  done | sort -k2,2nr | head -15
fi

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
