#!/usr/bin/env bash
# Applies one deliberate test bug of a block's table to a copy of the tree, runs the
# test named for it there (or, for a row marked equivalent, its eqy proof) and prints
# one result line, after the block's name: killed, survived, waived (survived, waiver
# in the table), equivalent (proved by eqy) or error (stale line, build error,
# time-out, undecided proof). The id base:<test> runs <test> on an unmutated copy: a
# kill counts only while that passes. With MUTANT_BASE_RESULTS set (the build folder
# of a make test run just before), that run's result of <test> stands for it.
# Arguments: block, table, id.
set -uo pipefail
block=$1 table=$2 id=$3
work=${MUTANT_WORK:-build/mutants}/$block/${id/:/-}
file= expect=killed
start=$(date +%s)
say() { echo "$block" "$@" "($(( $(date +%s) - start )) s)"; }
if [[ $id == base:* ]]; then
    test=${id#base:}
    done_result=${MUTANT_BASE_RESULTS:+$MUTANT_BASE_RESULTS/$test/$test.result}
    if [ -n "$done_result" ] && [ -f "$done_result" ]; then
        [ "$(cat "$done_result")" = PASS ] && say "$id passed unmutated (make test's run)" \
            || { say "$id error: $test fails unmutated (make test's run)"; exit 1; }
        exit 0
    fi
else
    row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
    [ -n "$row" ] || { say "$id error: no such mutant"; exit 1; }
    IFS=$'\t' read -r _ kind file line old new test expect <<<"$row"
fi

rm -rf "$work" && mkdir -p "$work"
tar -c Makefile rtl tests lint | tar -x -C "$work"
if [ -n "$file" ]; then
    # The unmutated file stays beside the copy as the gold design of a proof.
    mkdir -p "$work/gold/$(dirname "$file")" && cp "$file" "$work/gold/$file"
    # The fault is one textual change on one line; the line must still hold the old text.
    python3 - "$work/$file" "$line" "$old" "$new" <<'PY' || { say "$id error: stale line $file:$line"; exit 1; }
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split('\n')
if old == new or text[line - 1].count(old) != 1:
    sys.exit(1)
text[line - 1] = text[line - 1].replace(old, new)
open(path, 'w').write('\n'.join(text))
PY
fi

if [[ $expect == equivalent:* ]]; then
    proof=$(awk '{print $2}' <<<"$expect")
    (cd "$work" && timeout "${MUTANT_EQY_TIMEOUT:-1500}" eqy -f -d eqy "$proof") > "$work/eqy.log" 2>&1
    if grep -q 'Successfully proved designs equivalent' "$work/eqy.log"; then
        say "$id equivalent: proved by eqy ($proof)"
    else
        say "$id error: eqy did not prove $proof (see $work/eqy.log)"; exit 1
    fi
    exit 0
fi

(cd "$work" && make --no-print-directory test-"$test" BUILD=build JOBS=1 PYTHON="${PYTHON:-python3}") \
    > "$work/make.log" 2>&1
bench_log="$work/build/$test/$test.log"
rc=$(cat "$work/build/$test/$test.rc" 2>/dev/null || echo none)
result=$(cat "$work/build/$test/$test.result" 2>/dev/null || echo none)
if [ "$rc" = none ] || [ ! -f "$bench_log" ]; then
    [[ $expect == waived:* ]] && { say "$id waived: build error (reason in $table)"; exit 0; }
    say "$id error: build error (see $work/make.log)"; exit 1
elif [ "$rc" = 124 ]; then
    say "$id error: wall-clock time-out is no kill"; exit 1
elif [ -z "$file" ]; then
    [ "$result" = PASS ] && say "$id passed unmutated" || { say "$id error: $test fails unmutated"; exit 1; }
elif [ "$result" = FAIL ]; then
    # The bench's own cycle watchdog, an assertion or a mismatch: a kill.
    reason=$(grep -m1 -iE 'error|fail|mismatch|assert|watchdog' "$bench_log" | cut -c1-100)
    say "$id killed by $test: $reason"
elif [[ $expect == waived:* ]]; then
    say "$id waived: survived $test (reason in $table)"
else
    say "$id survived $test"; exit 1
fi
