#!/usr/bin/env bash
# Runs one SymbiYosys proof under a time limit and prints one line: name, engine,
# result, seconds. PASS only if sby exits 0, its status file says PASS and its log
# ends in DONE (PASS); anything else (fail, undecided, time-out, crash) is FAIL.
# Usage: run_proof.sh <name> <sby file> <task or -> <output folder> <limit in s>
set -u
name=$1 sby_file=$2 task=$3 out=$4 limit=$5
dir=$out/$name
[ "$task" = - ] && task=
mkdir -p "$out"
rm -rf "$dir"
start=$(date +%s)
timeout "$limit" sby -f -d "$dir" "$sby_file" $task > "$out/$name.log" 2>&1
rc=$?
secs=$(($(date +%s) - start))
# The engine of the task: its own "<task>: engine" line, else the first plain one.
engine=$(awk -v t="$task" '/^\[/ { on = ($0 == "[engines]"); next }
  on && NF { if (t != "" && index($0, t ":") == 1) { sub(/^[^:]*: */, ""); print; exit }
             if ($0 !~ /^[A-Za-z0-9_]+:/ && first == "") first = $0 }
  END { if (first != "") print first }' "$sby_file" | head -1)
# A bounded check says so, with its depth.
opt() { awk -v t="$task" -v k="$1" '/^\[/ { on = ($0 == "[options]"); next }
  on { line = $0; if (t != "" && index(line, t ":") == 1) sub(/^[^:]*: */, "", line)
       else if (line ~ /^[A-Za-z0-9_]+:/) next
       if ($1 == k || (split(line, f, " ") && f[1] == k)) { split(line, f, " "); print f[2]; exit } }' "$sby_file"; }
[ "$(opt mode)" = bmc ] && engine="$engine, bounded $(opt depth)"
result=FAIL
if [ "$rc" -eq 0 ] && [ "$(cut -d' ' -f1 "$dir/status" 2>/dev/null)" = PASS ] &&
  grep -q 'DONE (PASS, rc=0)' "$dir/logfile.txt" 2>/dev/null; then
  result=PASS
fi
[ "$rc" -eq 124 ] && result="FAIL (time-out after ${limit} s)"
echo "$result" > "$out/$name.result"
printf '%-22s %-24s %-6s %4d s\n' "$name" "${engine:-?}" "$result" "$secs"
