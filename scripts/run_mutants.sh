#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : run every mutant row against its tests
# =============================================================================
# Usage: scripts/run_mutants.sh [BUILD_DIR]   (ROWS="3 10" runs only those data rows,
#                                              JOBS=2 runs two rows at a time)
# Each row of dv/mutants/table.csv is applied to a copy of rtl/ under BUILD_DIR.
# A mutant is killed only when a testbench reports FAIL (a check, its cycle
# watchdog or a bound assertion). A build error or a wall-clock time-out is
# reported as such and never counts as a kill.
set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
TABLE=$ROOT/dv/mutants/table.csv
BUILD=$(mkdir -p "${1:-$ROOT/build/mutants}" && cd "${1:-$ROOT/build/mutants}" && pwd)
SEED=${SEED:-1}
TIMEOUT=${TIMEOUT:-900}
SURVIVORS=$ROOT/dv/mutants/survivors.txt
survivor_rows=""

# Field n of data row i, parsed as CSV.
field() {
    python3 - "$TABLE" "$1" "$2" <<'PYEOF'
import csv, sys
rows = [r for r in csv.reader(l for l in open(sys.argv[1]) if not l.startswith('#'))][1:]
print(rows[int(sys.argv[2])][int(sys.argv[3])], end='')
PYEOF
}

rows=$(grep -v '^#' "$TABLE" | tail -n +2 | python3 -c 'import csv,sys; print(sum(1 for _ in csv.reader(sys.stdin)))')

# Copy of the design and the unit testbenches.
make_copy() {
    rm -rf "$1"
    mkdir -p "$1/dv"
    cp -r "$ROOT/rtl" "$1/rtl"
    cp -r "$ROOT/dv/unit" "$1/dv/unit"
}

# Unit of every unit test, from the unit Makefile's list of unit:test pairs.
declare -A UNIT_OF
for entry in $(make -s --no-print-directory -C "$ROOT/dv/unit" --eval='list-tests: ; @echo $(ALL_TESTS)' list-tests); do
    UNIT_OF[${entry#*:}]=${entry%%:*}
done

# Run one test in a copy; prints PASS, FAIL <reason>, BUILD or TIMEOUT.
run_test() {
    local copy=$1 test=$2 unit=${UNIT_OF[$2]:-} args=${3:-} out rc
    if [ -z "$unit" ]; then echo "ERROR (test $test is not in the unit Makefile)"; return; fi
    out=$(timeout "$TIMEOUT" make -s -C "$copy/dv/unit" one UNIT="$unit" TEST="$test" \
          BUILD="$copy/build" SEED="$SEED" ARGS="$args" 2>&1)
    rc=$?
    if [ $rc -eq 124 ]; then echo "TIMEOUT"; return; fi
    if grep -q "^BUILD FAILED" <<< "$out"; then echo "BUILD"; return; fi
    if grep -q "^PASS $test" <<< "$out"; then echo "PASS"; return; fi
    if grep -q "^FAIL $test" <<< "$out"; then
        echo "FAIL $(grep "^FAIL $test" <<< "$out" | head -1 | sed "s/^FAIL $test //")"
        return
    fi
    echo "ERROR (exit $rc, no result line)"
}

selected=${ROWS:-$(seq 0 $((rows - 1)))}
JOBS=${JOBS:-$((($(nproc) + 1) / 2))}

# -----------------------------------------------------------------------------
# Baseline: every test of the selected rows must pass on the unmutated design
# -----------------------------------------------------------------------------
# Units build in their own folders, so they run JOBS at a time and the tests
# of one unit in turn.
declare -A BASELINE UNIT_TESTS
baseline_copy=$BUILD/baseline
make_copy "$baseline_copy"
for i in $selected; do
    IFS=';' read -ra tests <<< "$(field "$i" 4)"
    for test in "${tests[@]}"; do
        unit=${UNIT_OF[$test]:-none}
        [[ " ${UNIT_TESTS[$unit]:-} " == *" $test "* ]] || UNIT_TESTS[$unit]+=" $test"
    done
done
for unit in "${!UNIT_TESTS[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
    (
        for test in ${UNIT_TESTS[$unit]}; do
            echo "$test $(run_test "$baseline_copy" "$test")"
        done > "$BUILD/baseline.$unit"
    ) &
done
wait
for unit in "${!UNIT_TESTS[@]}"; do
    for test in ${UNIT_TESTS[$unit]}; do
        BASELINE[$test]=$(awk -v t="$test" '$1 == t { $1 = ""; sub(/^ /, ""); print }' "$BUILD/baseline.$unit" 2>/dev/null)
        [ -n "${BASELINE[$test]}" ] || BASELINE[$test]="ERROR (no baseline result)"
        echo "baseline $test: ${BASELINE[$test]}"
    done
done

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# One row in its own copy; the verdict goes to the row's result file.
run_row() {
    local i=$1 file line old new copy result test verdict alone
    file=$(field "$i" 0); line=$(field "$i" 1); old=$(field "$i" 2); new=$(field "$i" 3)
    copy=$BUILD/m$i
    make_copy "$copy"
    if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
        echo "mutant $i $file:$line STALE (line changed, the row leaves the table)" > "$BUILD/m$i.result"
        rm -rf "$copy"
        return
    fi
    NEW="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' "$ROOT/$file" > "$copy/$file"

    result="SURVIVED"
    IFS=';' read -ra tests <<< "$(field "$i" 4)"
    for test in "${tests[@]}"; do
        if [ "${BASELINE[$test]}" != "PASS" ]; then
            echo "mutant $i: $test skipped, it fails without the mutant"
            continue
        fi
        verdict=$(run_test "$copy" "$test")
        case "$verdict" in
            PASS) ;;
            FAIL*)
                result="KILLED by $test: ${verdict#FAIL }"
                # a kill by a bound assertion is checked again with the checkers off
                if grep -q "assertion" <<< "$verdict"; then
                    alone=$(run_test "$copy" "$test" +noassert)
                    result+="; bench alone: ${alone%% *}"
                fi
                break ;;
            BUILD) result="BUILD ERROR (no kill, the row leaves the table)"; break ;;
            TIMEOUT) result="TIME-OUT in $test (no kill)"; break ;;
            *) result="ERROR in $test: $verdict (no kill)"; break ;;
        esac
    done
    echo "mutant $i $file:$line $result" > "$BUILD/m$i.result"
    rm -rf "$copy"
}

# Rows run JOBS at a time, each unit build with two threads.
for i in $selected; do
    rm -f "$BUILD/m$i.result"
    while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
    run_row "$i" &
done
wait

killed=0; survived=0; broken=0; stale=0
for i in $selected; do
    result=$(cat "$BUILD/m$i.result" 2>/dev/null || echo "mutant $i ERROR (no result, no kill)")
    echo "$result"
    case "$result" in
        *" KILLED by "*) killed=$((killed + 1)) ;;
        *" SURVIVED") survived=$((survived + 1)); survivor_rows+=" $i" ;;
        *" STALE "*) stale=$((stale + 1)) ;;
        *) broken=$((broken + 1)) ;;
    esac
done

echo "$(wc -w <<< "$selected") mutants: $killed killed, $survived survived, $broken not run to a verdict, $stale stale"

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
# A survivor listed in dv/mutants/survivors.txt is printed with its reason and
# does not fail the run, and one listed as proved has its proof run here. At
# most two rows may be waived there. Open survivors are carried in the
# known-issues list of the README.
listed_fail=0
waived=$(grep -cE '^[0-9]+ waived ' "$SURVIVORS" 2>/dev/null || true)
if [ "${waived:-0}" -gt 2 ]; then
    echo "FAIL more than two waived survivors in $SURVIVORS"
    listed_fail=1
fi
for i in $survivor_rows; do
    entry=$(grep -E "^$i (waived|open|proved) " "$SURVIVORS" 2>/dev/null | head -1)
    if [[ "$entry" == "$i proved "* ]]; then
        # An equivalence proof is run again, so a listed proof that no longer
        # holds fails the run.
        proof=$(awk '{print $3}' <<< "$entry")
        if "$ROOT/$proof" "$i"; then
            echo "mutant $i survived, proved equivalent by $proof"
        else
            echo "FAIL mutant $i survived and its proof $proof did not hold"
            listed_fail=1
        fi
    elif [ -n "$entry" ]; then
        echo "mutant $i survived, listed: ${entry#* }"
    else
        echo "FAIL mutant $i survived and is not listed"
        listed_fail=1
    fi
done
# A stale row was not run, so the table must follow the design first.
if [ "$stale" -gt 0 ]; then
    echo "FAIL $stale stale rows, run scripts/mutants.sh --relocate and --prune for their units"
fi
[ "$broken" -eq 0 ] && [ "$stale" -eq 0 ] && [ "$listed_fail" -eq 0 ]
