#!/usr/bin/env bash
# ============================================================================
# ksl_triple_plants.sh : planted stand-in faults against the contract check
# ============================================================================
# Usage: ksl_triple_plants.sh BUILD, or make -C dv triple-plants
# BUILD is the folder of "make triple progs". Each plant edits a copy of the
# testbench sources, links it with the verilated model of BUILD/triple and runs
# one test, which must fail with the contract check's report.
set -euo pipefail

BUILD=$(cd "${1:?usage: ksl_triple_plants.sh BUILD}" && pwd)
TB=$(cd "$(dirname "$0")" && pwd)
MODEL=$BUILD/triple
WORK=$BUILD/plants
VINC=$(verilator --getenv VERILATOR_ROOT)/include
SOURCES="ksl_triple_tests.cc ksl_triple_tests_ports.cc ksl_triple_tests_errors.cc ksl_triple_tests_config.cc
         ksl_triple_harness.cc ksl_triple_probe.cc ksl_triple_traffic.cc ksl_traffic_core.cc ksl_core.cc ksl_trace.cc ksl_system.cc"
LINK="$MODEL/verilated.o $MODEL/verilated_dpi.o $MODEL/verilated_threads.o $MODEL/Vksl_triple_top__ALL.a"
failed=0

# ----------------------------------------------------------------------------
# One plant: name, file, text replaced, replacement, test, expected report
# ----------------------------------------------------------------------------
plant() {
  local name=$1 file=$2 old=$3 new=$4 test=$5 report=$6
  local dir=$WORK/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  cp "$TB"/*.cc "$TB"/*.h "$dir"/
  python3 - "$dir/$file" "$old" "$new" <<'EOF'
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
if text.count(old) != 1:
    sys.exit("plant text found %d times in %s" % (text.count(old), path))
open(path, "w").write(text.replace(old, new))
EOF
  (cd "$dir" && g++ -O1 -std=c++17 -w -I. -I"$MODEL" -I"$VINC" -I"$VINC/vltstd" $SOURCES $LINK -lpthread -latomic \
     -o Vplant)
  "$dir/Vplant" --progs="$BUILD/progs" "$test" +verilator+rand+reset+2 +verilator+seed+1 > "$dir/run.log" 2>&1 || true
  if grep -q "^FAIL $test" "$dir/run.log" && grep -q "$report" "$dir/run.log"; then
    echo "CAUGHT $name: $test fails with \"$report\""
  else
    echo "MISSED $name: $test did not fail with \"$report\" (see $dir/run.log)"
    failed=1
  fi
}

# ----------------------------------------------------------------------------
# Plants
# ----------------------------------------------------------------------------
# Every copy drops its halt acknowledge after twelve restore writes
plant halt_ack_drop ksl_core.h \
  "int drop_halt_ack_after = 0;" "int drop_halt_ack_after = 12;" \
  triple_upset_copy1 "dropped its halt acknowledge before resume"

# The copy that took an upset holds data RREADY low in its first cycle after the restore's resume
plant ready_after_restore ksl_core.cc \
  "  if (rready_low_ > 0) {" "  if (in.resume && upset_presented_) rready_low_ = 1;
  if (rready_low_ > 0) {" \
  triple_upset_copy1 "core contract: core 1 held a response ready low"

# The response readies of reset are low, as they were before the contract's first-cycle rule was kept
plant ready_first_cycle ksl_core.cc \
  "  out_.irready = true;
  out_.rready = out_.bready = config_.ready_percent >= 100;
" "" \
  triple_smoke "held a response ready low"

exit $failed
