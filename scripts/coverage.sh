#!/usr/bin/env bash
# =============================================================================
# coverage.sh : line, branch and cover point figures of every build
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

# A figure or cover point listed in dv/known_failures.txt is printed with its
# reason and does not fail the target, as for the tests.
declare -A known
while read -r name text; do
  case "$name" in cover.* | coverage.*) known[$name]=$text ;; esac
done < <(grep -v '^#' dv/known_failures.txt 2>/dev/null)

verdict() {
  local pass=$1 name=$2 line=$3
  if [ "$pass" = 1 ]; then
    echo "PASS $name $line${known[$name]+ (listed as a known failure: ${known[$name]})}"
  elif [ -n "${known[$name]+x}" ]; then
    echo "FAIL $name $line (known: ${known[$name]})"
  else
    echo "FAIL $name $line"
    status=1
  fi
}

# -----------------------------------------------------------------------------
# Data of every step
# -----------------------------------------------------------------------------
# Unit runs count toward the build whose parameters they use.
dual_units="compare gate log shadow collector config fanout rollback router_level1 router_through router_buffered router_root tree selftest"
triple_units="gate shadow collector router_level1 router_through router_buffered router_root tree selftest3 voter skid restore"
split_units="config_split split_port"
dual_files=()
triple_files=()
split_files=()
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
  case " $split_units " in *" $unit "*) split_files+=("${files[@]}"); placed=1 ;; esac
  [ $placed -eq 1 ] || fail "unit $unit belongs to no build"
done
# The split-lock configuration counts its own directed runs and the unit runs with its parameters.
for step in test-top top-random test-triple triple-random test-split; do
  files=("$data/$step"/*.dat)
  [ -f "${files[0]}" ] || { fail "no data from $step, run make test first"; continue; }
  case $step in
    *triple*) triple_files+=("${files[@]}") ;;
    *split*) split_files+=("${files[@]}") ;;
    *) dual_files+=("${files[@]}") ;;
  esac
done
[ $status -eq 0 ] || exit 1

# Verilator keeps a point per instance and per parameter set of a module,
# which lcov cannot merge when two of them share a line. The hierarchy key and
# the parameter suffix of the module name are dropped from a copy of the data,
# so that verilator_coverage sums them into one point per line, column and kind.
points="$out/points"
for file in "${dual_files[@]}" "${triple_files[@]}" "${split_files[@]}"; do
  copy="$points/${file#"$data"/}"
  [ -f "$copy" ] && continue
  mkdir -p "$(dirname "$copy")"
  sed -E $'s/\x01h\x02[^\x01\']*//; s/(\x01page\x02v_[a-z]+\\/[a-z0-9_]+)__[A-Za-z0-9_]*/\\1/' "$file" > "$copy" ||
    { fail "cannot copy $file"; exit 1; }
done
dual_files=("${dual_files[@]/#"$data"/$points}")
triple_files=("${triple_files[@]/#"$data"/$points}")
split_files=("${split_files[@]/#"$data"/$points}")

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

# lcov applies exclusion regions, and line patterns in include files, only to
# sources that it reads as C, so the design files are declared as such. The
# end pattern also matches the end of every other function, which lcov
# reports as a mismatch that is ignored here.
language=(--rc c_file_extensions=v,vh --rc rtl_file_extensions=sv)
region=()
if [ ${#functions[@]} -gt 0 ]; then
  names=$(IFS='|'; echo "${functions[*]}")
  region=(--filter region --ignore-errors mismatch --rc "lcov_excl_start=^\\s*function\\b.*\\b($names)\\s*;"
          --rc "lcov_excl_stop=^\\s*endfunction\\b")
fi

# -----------------------------------------------------------------------------
# Per build
# -----------------------------------------------------------------------------
# The top-level builds name files from the repository root and the unit builds
# by absolute path, so both are made relative before they are merged.
lcov_flags=(--quiet --branch-coverage)
declare -A file_list=([dual]=rtl/ksl_dual.f [triple]=rtl/ksl_triple.f [split]=rtl/ksl_dual_split.f)
builds="dual triple split"
for build in $builds; do
  case $build in
    dual) files=("${dual_files[@]}") ;;
    triple) files=("${triple_files[@]}") ;;
    split) files=("${split_files[@]}") ;;
  esac
  verilator_coverage --write-info "$out/$build.raw.info" "${files[@]}" > "$out/$build.log" 2>&1 ||
    { fail "verilator_coverage could not merge the $build data (see $out/$build.log)"; continue; }
  lcov "${lcov_flags[@]}" --substitute "s#^$root/##" -a "$out/$build.raw.info" -o "$out/$build.all.info" >> "$out/$build.log" 2>&1 ||
    { fail "lcov could not read the $build data (see $out/$build.log)"; continue; }
done
[ $status -eq 0 ] || exit 1

# Every lines exclusion must still match a line with data in one of the builds.
lcov "${lcov_flags[@]}" -a "$out/dual.all.info" -a "$out/triple.all.info" -a "$out/split.all.info" -o "$out/union.info" \
  > "$out/union.log" 2>&1 ||
  fail "lcov could not merge the builds (see $out/union.log)"
if [ ${#omit[@]} -gt 0 ]; then
  lcov "${lcov_flags[@]}" "${language[@]}" "${omit[@]}" -a "$out/union.info" -o "$out/union.omitted.info" >> "$out/union.log" 2>&1 ||
    fail "a lines exclusion matches nothing (see $out/union.log)"
fi
[ $status -eq 0 ] || exit 1

# A file list may name another with -f.
design_files() {
  local line
  while read -r line; do
    case "$line" in
      -f\ *) design_files "${line#-f }" ;;
      rtl/*.v) echo "$line" ;;
    esac
  done < "$1"
}
for build in $builds; do
  list=$(design_files "${file_list[$build]}")
  [ -n "$list" ] || { fail "${file_list[$build]} lists no design file"; continue; }
  lcov "${lcov_flags[@]}" --ignore-errors unused "${language[@]}" "${omit[@]}" "${region[@]}" -a "$out/$build.all.info" \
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
  found=$(awk -v target=$target '
    /^Reading tracefile / || /^Summary coverage rate:/ || /^  source files: [0-9]+$/ ||
    /^  functions\.+: no data found$/ || /^Message summary:/ || /^  no messages were reported$/ { next }
    /^  (lines|branches)\.+: [0-9.]+% \([0-9]+ of [0-9]+ (lines?|branch(es)?)\)$/ {
      kind = ($1 ~ /^lines/) ? "lines" : "branches"
      hit = $3; sub(/^\(/, "", hit); total = $5
      printf "%s %s %d %d %s\n", kind, (total > 0 && hit * 100 >= target * total) ? 1 : 0, hit, total, $2
      next
    }
    { print "UNPARSED " $0 }
  ' "$out/$build.summary")
  if grep -q '^UNPARSED ' <<< "$found" || [ "$(grep -c '^lines \|^branches ' <<< "$found")" -ne 2 ]; then
    fail "cannot parse the $build summary (see $out/$build.summary)"
    continue
  fi
  while read -r kind pass hit total percent; do
    verdict "$pass" "coverage.$build.$kind" "$percent, $hit of $total (target $target%)"
  done <<< "$found"
done

# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
# Every cover property of the test plan's checker, summed over the unit runs
# and over the top-level runs. The data file holds a header and one
# "C '<keys>' <count>" line per point.
cover_files="rtl/sva/ksl_cover_sva.sv rtl/sva/ksl_split_cover_sva.sv"
: > "$out/cover.expected.all"
for cover_file in $cover_files; do
  awk '/^module / { module = $2 } /^ *c_[a-z0-9_]+ *:/ { sub(/:.*/, ""); print module "." $1 }' "$cover_file" |
    sed 's/ //g' > "$out/cover.expected.part"
  [ -s "$out/cover.expected.part" ] || fail "no cover point found in $cover_file"
  cat "$out/cover.expected.part" >> "$out/cover.expected.all"
done
sort -u "$out/cover.expected.all" > "$out/cover.expected"
unit_points=("$points"/unit/*/*.dat)
top_points=("$points"/test-top/*.dat "$points"/top-random/*.dat "$points"/test-triple/*.dat "$points"/triple-random/*.dat
            "$points"/test-split/*.dat)
for part in unit top; do
  if [ $part = unit ]; then files=("${unit_points[@]}"); else files=("${top_points[@]}"); fi
  verilator_coverage --write "$out/$part.dat" "${files[@]}" > "$out/$part.log" 2>&1 ||
    { fail "verilator_coverage could not merge the $part data (see $out/$part.log)"; exit 1; }
  tr '\001\002' '|=' < "$out/$part.dat" | awk -v files="$cover_files" '
    NR == 1 && /^# SystemC::Coverage-3$/ { next }
    /^C '\''.*'\'' [0-9]+$/ {
      n = split(files, list, " "); mine = 0
      for (i = 1; i <= n; i++)
        if (index($0, "|f=" list[i] "|") > 0 || index($0, "/" list[i] "|") > 0) mine = 1
      if (!mine) next
      if (index($0, "|t=user|") == 0) next
      page = $0; sub(/.*\|page=v_user\//, "", page); sub(/\|.*/, "", page)
      name = $0; sub(/.*\|o=/, "", name); sub(/\|.*/, "", name)
      if (page == $0 || name == $0) { print "UNPARSED " $0; next }
      hits[page "." name] += $NF
      next
    }
    { print "UNPARSED " $0 }
    END { for (point in hits) print point, hits[point] }
  ' | sort > "$out/cover.$part"
  if grep -q '^UNPARSED ' "$out/cover.$part"; then
    fail "cannot parse $(grep -c '^UNPARSED ' "$out/cover.$part") line(s) of the merged $part data"
  fi
done
while read -r point; do
  top=$(awk -v point="$point" '$1 == point { print $2 }' "$out/cover.top")
  unit=$(awk -v point="$point" '$1 == point { print $2 }' "$out/cover.unit")
  hit=0
  [ "${top:-0}" -gt 0 ] || [ "${unit:-0}" -gt 0 ] && hit=1
  verdict $hit "cover.$point" "(top level ${top:-not built}, unit tests ${unit:-not built})"
done < "$out/cover.expected"

exit $status
