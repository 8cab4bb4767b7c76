#!/usr/bin/env bash
# Runs one test command. A failing test that dv/tests/cases/known_failures.txt
# lists is reported as a known failure and does not fail the caller.
set -uo pipefail

list=$(cd "$(dirname "$0")/../.." && pwd)/dv/tests/cases/known_failures.txt
name=$1
shift

listed=0
awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' "$list" && listed=1

"$@"
status=$?
if [ $status -eq 0 ]; then
  [ $listed = 1 ] && echo "$name: passes, but is listed in dv/tests/cases/known_failures.txt"
  exit 0
fi
if [ $listed = 1 ]; then
  echo "$name: known failure, listed in dv/tests/cases/known_failures.txt"
  exit 0
fi
exit $status
