#!/usr/bin/env bash
# make formal: runs every SymbiYosys job of dv/formal (one .sby file per cell, one task per
# parameter set) and prints one line per task: cell, parameters, result, time. Fails when any
# task is not proved: a failed property, an undecided proof (TIMEOUT or UNKNOWN), an error or
# a missing status all fail.
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${HCE_BUILD_DIR:-$here/../../build}/formal
export TMPDIR=/tmp
mkdir -p "$out"
command -v sby > /dev/null || { echo "FORMAL sby not found"; exit 1; }
fail=0
ran=0
for sby in "$here"/*.sby; do
  job=$(basename "$sby" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby" | grep -v '^\[' | grep -v '^$')
  (cd "$here" && sby -f -j 2 --prefix "$out/$job" "$job.sby" > "$out/$job.log" 2>&1)
  for task in $tasks; do
    dir=$out/${job}_$task
    params=$(grep "^$task: read_slang" "$sby" | grep -o '\-G [A-Za-z]*=[0-9]*' | sed 's/-G //' |
      tr '\n' ' ')
    status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null || echo MISSING)
    secs=$(grep -o 'Elapsed clock time .*(\([0-9]*\))' "$dir/logfile.txt" 2>/dev/null |
      sed 's/.*(\([0-9]*\))/\1/' | tail -1)
    echo "FORMAL hce_$job ${params% } $status ${secs:-?} s"
    [ "$status" = PASS ] || fail=1
    ran=$((ran + 1))
  done
done
[ $ran -gt 0 ] || { echo "FORMAL no task found"; fail=1; }
[ $fail = 0 ] && echo "FORMAL all proved" || echo "FORMAL not all proved (logs in $out)"
exit $fail
