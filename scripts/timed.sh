#!/bin/bash
# run a command and write its start, end, wall and cpu seconds (user, system) to a file
file=$1; shift
mkdir -p "$(dirname "$file")"
start=$(date +%s.%N)
TIMEFORMAT='%R %U %S'

# the command keeps its own stderr on fd 3, the shell's time report goes to the file
{ time "$@" 2>&3 3>&-; } 3>&2 2> "$file.tmp"
rc=$?

echo "$start $(date +%s.%N) $(tail -1 "$file.tmp")" > "$file"
rm -f "$file.tmp"
exit $rc
