#!/usr/bin/env bash
# =============================================================================
# coverage.sh : line, branch and cover point figures of both builds
# =============================================================================
# Usage: scripts/coverage.sh BUILD_DIR
# Reads the data that scripts/run_tests.sh leaves in BUILD_DIR/coverage.
set -u -o pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/.." && pwd)
data="$1/coverage"
out="$1/coverage_report"
exclusions="$root/dv/coverage_exclusions.txt"
target=90
rm -rf "$out"
mkdir -p "$out" || exit 2
cd "$root" || exit 2
status=0

fail() {
  echo "FAIL coverage: $*"
  status=1
}

# -----------------------------------------------------------------------------
# Data of every step
# -----------------------------------------------------------------------------
# Unit runs count toward the build whose parameters they use.
dual_units="compare gate log shadow collector config fanout rollback router_level1 router_upper selftest"
triple_units="gate shadow collector router_level1 router_upper selftest3 voter"
dual_files=()
triple_files=()
unit_tests=$(make -s --no-print-directory -C dv/unit --eval='list-tests: ; @echo $(ALL_TESTS)' list-tests)
[ -n "$unit_tests" ] || fail "unit test list not readable"
for entry in $unit_tests; do
  unit=${entry%%:*}
  test=${entry#*:}
  files=("$data/unit/$test"/*.dat)
  [ -f "${files[0]}" ] || { fail "no data from unit test $test"; continue; }
  placed=0
  case " $dual_units " in *" $unit "*) dual_files+=("${files[@]}"); placed=1 ;; esac
  case " $triple_units " in *" $unit "*) triple_files+=("${files[@]}"); placed=1 ;; esac
  [ $placed -eq 1 ] || fail "unit $unit belongs to no build"
done
for step in test-top top-random test-triple triple-random; do
  files=("$data/$step"/*.dat)
  [ -f "${files[0]}" ] || { fail "no data from $step, run make test first"; continue; }
  case $step in
    *triple*) triple_files+=("${files[@]}") ;;
    *) dual_files+=("${files[@]}") ;;
  esac
done
[ $status -eq 0 ] || exit 1

# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
# Each entry is a kind, a design file, a pattern and the reason. "lines" omits
# the lines of the file that match a Perl regular expression, and "function"
# omits a function from its header to its endfunction. A pattern must match
# in its own file and in no other design file.
design=(rtl/*.v rtl/include/*.vh)
omit=()
functions=()
[ -f "$exclusions" ] || { fail "$exclusions missing"; exit 1; }
while read -r kind file pattern reason; do
  case "$kind" in '' | '#'*) continue ;; esac
  [ -n "$reason" ] || { fail "exclusion without a file, pattern or reason: $kind $file $pattern"; continue; }
  case "$kind" in
    lines) regex=$pattern; omit+=(--omit-lines "$pattern") ;;
    function) regex="^\\s*function\\b.*\\b$pattern\\s*;"; functions+=("$pattern") ;;
    *) fail "unknown exclusion kind $kind"; continue ;;
  esac
  where=$(grep -lP -- "$regex" "${design[@]}" | tr '\n' ' ')
  [ "$where" = "$file " ] || fail "exclusion $kind $pattern matches in '${where}', not only in $file"
done < "$exclusions"
[ $status -eq 0 ] || exit 1

# lcov applies exclusion regions to C sources only, so the design files are
# read as such for the function regions.
region=()
if [ ${#functions[@]} -gt 0 ]; then
  names=$(IFS='|'; echo "${functions[*]}")
  region=(--filter region --rc c_file_extensions=v,vh --rc "lcov_excl_start=^\\s*function\\b.*\\b($names)\\s*;"
          --rc "lcov_excl_stop=^\\s*endfunction\\b")
fi

# -----------------------------------------------------------------------------
# Per build
# -----------------------------------------------------------------------------
# The top-level builds name files from the repository root and the unit builds
# by absolute path, so both are made relative before they are merged.
lcov_flags=(--quiet --branch-coverage --substitute "s#^$root/##")
for build in dual triple; do
  if [ $build = dual ]; then files=("${dual_files[@]}"); else files=("${triple_files[@]}"); fi
  verilator_coverage --write-info "$out/$build.raw.info" "${files[@]}" > "$out/$build.log" 2>&1 ||
    { fail "verilator_coverage could not merge the $build data (see $out/$build.log)"; continue; }
  lcov "${lcov_flags[@]}" -a "$out/$build.raw.info" -o "$out/$build.all.info" >> "$out/$build.log" 2>&1 ||
    { fail "lcov could not read the $build data (see $out/$build.log)"; continue; }
done
[ $status -eq 0 ] || exit 1

# Every lines exclusion must still match a line with data in one of the builds.
lcov "${lcov_flags[@]}" -a "$out/dual.all.info" -a "$out/triple.all.info" -o "$out/union.info" > "$out/union.log" 2>&1 ||
  fail "lcov could not merge the builds (see $out/union.log)"
if [ ${#omit[@]} -gt 0 ]; then
  lcov "${lcov_flags[@]}" "${omit[@]}" -a "$out/union.info" -o "$out/union.omitted.info" >> "$out/union.log" 2>&1 ||
    fail "a lines exclusion matches nothing (see $out/union.log)"
fi
[ $status -eq 0 ] || exit 1

for build in dual triple; do
  list=$(grep -E '^rtl/.*\.v$' "rtl/ksl_$build.f")
  [ -n "$list" ] || { fail "rtl/ksl_$build.f lists no design file"; continue; }
  lcov "${lcov_flags[@]}" --ignore-errors unused "${omit[@]}" "${region[@]}" -a "$out/$build.all.info" \
    -o "$out/$build.omitted.info" >> "$out/$build.log" 2>&1 || { fail "lcov could not apply the exclusions to $build"; continue; }
  # shellcheck disable=SC2086
  lcov "${lcov_flags[@]}" --ignore-errors unused --extract "$out/$build.omitted.info" $list 'rtl/include/*' \
    -o "$out/$build.info" >> "$out/$build.log" 2>&1 || { fail "lcov could not select the $build design files"; continue; }
  # A design file without any statement has no coverage point.
  for file in $list; do
    grep -qx "SF:$file" "$out/$build.info" || echo "NOTE coverage.$build: no line or branch to count in $file"
  done
  lcov --branch-coverage --summary "$out/$build.info" > "$out/$build.summary" 2>&1 ||
    { fail "lcov could not summarize $build"; continue; }

  # Only the summary lines below are expected, and both figures must be there.
  found=$(awk -v build="$build" -v target=$target '
    /^Reading tracefile / || /^Summary coverage rate:/ || /^  source files: [0-9]+$/ ||
    /^  functions\.+: no data found$/ || /^Message summary:/ || /^  no messages were reported$/ { next }
    /^  (lines|branches)\.+: [0-9.]+% \([0-9]+ of [0-9]+ (lines?|branch(es)?)\)$/ {
      kind = ($1 ~ /^lines/) ? "lines" : "branches"
      hit = $3; sub(/^\(/, "", hit); total = $5
      verdict = (total > 0 && hit * 100 >= target * total) ? "PASS" : "FAIL"
      printf "%s coverage.%s.%s %s %d of %d (target %d%%)\n", verdict, build, kind, $2, hit, total, target
      next
    }
    { printf "FAIL coverage.%s cannot parse summary line: %s\n", build, $0 }
  ' "$out/$build.summary")
  echo "$found"
  [ "$(grep -c '^PASS ' <<< "$found")" -eq 2 ] && ! grep -q '^FAIL ' <<< "$found" || status=1
done

# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
# Every cover property of the test plan's checker, summed over all runs. The
# data file holds a header and one "C '<keys>' <count>" line per point.
cover_file=rtl/sva/ksl_cover_sva.sv
verilator_coverage --write "$out/all.dat" "${dual_files[@]}" "${triple_files[@]}" > "$out/all.log" 2>&1 ||
  { fail "verilator_coverage could not merge all data (see $out/all.log)"; exit 1; }
awk '/^module / { module = $2 } /^ *c_[a-z0-9_]+ *:/ { sub(/:.*/, ""); print module "." $1 }' "$cover_file" |
  sed 's/ //g' | sort -u > "$out/cover.expected"
[ -s "$out/cover.expected" ] || fail "no cover point found in $cover_file"
tr '\001\002' '|=' < "$out/all.dat" | awk -v file="$cover_file" '
  NR == 1 && /^# SystemC::Coverage-3$/ { next }
  /^C '\''.*'\'' [0-9]+$/ {
    if (index($0, "|f=" file "|") == 0 && index($0, "/" file "|") == 0) next
    page = $0; sub(/.*\|page=v_user\//, "", page); sub(/\|.*/, "", page)
    name = $0; sub(/.*\|o=/, "", name); sub(/\|.*/, "", name)
    if (page == $0 || name == $0) { print "UNPARSED " $0; next }
    hits[page "." name] += $NF
    next
  }
  { print "UNPARSED " $0 }
  END { for (point in hits) print point, hits[point] }
' | sort > "$out/cover.seen"
if grep -q '^UNPARSED ' "$out/cover.seen"; then
  fail "cannot parse $(grep -c '^UNPARSED ' "$out/cover.seen") line(s) of the merged data"
fi
while read -r point; do
  count=$(awk -v point="$point" '$1 == point { print $2 }' "$out/cover.seen")
  if [ -n "$count" ] && [ "$count" -gt 0 ]; then
    echo "PASS cover.$point ($count)"
  else
    echo "FAIL cover.$point (${count:-not built})"
    status=1
  fi
done < "$out/cover.expected"

exit $status
