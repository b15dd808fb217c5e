#!/usr/bin/env python3
# =============================================================================
# check_pnr.py : layout sign-off figures from the flow's reports
# =============================================================================
# Usage: scripts/check_pnr.py WORK_HOME TOP [NAME]
import json
import re
import struct
import sys
from pathlib import Path

CLOCK_PERIOD = 10.417
CORNERS = ("slow", "fast")
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay",
              "set_min_delay", "set_disable_timing", "set_clock_groups")

failures = []


def verdict(name, passed, figure):
    print(f"{'PASS' if passed else 'FAIL'}  {name:<28} {figure}")
    if not passed:
        failures.append(name)


def missing(name, reason):
    verdict(name, False, f"missing: {reason}")


def read(path):
    try:
        return Path(path).read_text()
    except OSError as error:
        return error


def port_bits(text, module):
    """Input and output bits of one module of a netlist."""
    bits = {"input": set(), "output": set()}
    body = re.search(r"^module " + re.escape(module) + r"\b(.*?)^endmodule", text, re.M | re.S)
    for kind, msb, lsb, name in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);",
                                           body[1] if body else "", re.M):
        if msb:
            bits[kind].update(f"{name}[{i}]" for i in range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1))
        else:
            bits[kind].add(name)
    return bits


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
# NAME is the flow's folder of the build, which is TOP but for the split-lock
# configuration (ksl_dual_split).
if len(sys.argv) not in (3, 4):
    sys.exit("usage: check_pnr.py WORK_HOME TOP [NAME]")
work, top = Path(sys.argv[1]), sys.argv[2]
name = sys.argv[3] if len(sys.argv) == 4 else top
stage = Path("ihp-sg13g2") / name / "base"
reports, logs, results = (work / kind / stage for kind in ("reports", "logs", "results"))
source_sdc = Path(__file__).resolve().parent.parent / "syn" / "ksl.sdc"
print(f"{name}: {work}")

source = read(source_sdc)
skew = re.search(r"^set skew_allowance (\S+)$", source, re.M) if isinstance(source, str) else None

# -----------------------------------------------------------------------------
# Summary lines of the sign-off report
# -----------------------------------------------------------------------------
# A line that starts with a summary keyword but does not parse, or repeats a
# figure, fails the check rather than being passed over.
NUMBER = r"(-?\d+\.\d+)"
SUMMARY = {
    "corner": re.compile(r"^corner (\S+)\s+setup_ws " + NUMBER + " setup_tns " + NUMBER
                         + " hold_ws " + NUMBER + " hold_tns " + NUMBER + "$"),
    "latency": re.compile(r"^latency (\S+) mean " + NUMBER + " min " + NUMBER + " max " + NUMBER + r" pins (\d+)$"),
    "reference": re.compile(r"^reference (\S+) latency " + NUMBER + " min " + NUMBER + " max " + NUMBER
                            + r" pin (\S+)$"),
    "nets": re.compile(r"^nets signal (\d+) routed (\d+)$"),
    "design_is_routed": re.compile(r"^design_is_routed ([01])$"),
    "cells": re.compile(r"^cells logic (\d+) tie (\d+) physical (\d+) macro (\d+)$"),
}
signoff = read(reports / "6_ksl_signoff.rpt")
summary, unparsed, repeated = {}, [], []
if isinstance(signoff, str):
    for number, line in enumerate(signoff.splitlines(), 1):
        keyword = line.split(" ", 1)[0]
        if keyword not in SUMMARY:
            continue
        match = SUMMARY[keyword].match(line)
        if not match:
            unparsed.append(number)
            continue
        key = (keyword, match[1]) if keyword in ("corner", "latency", "reference") else (keyword,)
        if key in summary:
            repeated.append(number)
        summary[key] = match.groups()
    verdict("report lines", bool(summary) and not unparsed and not repeated,
            f"{len(summary)} summary lines in 6_ksl_signoff.rpt, unparsed at lines {unparsed or 'none'}, "
            f"repeated at lines {repeated or 'none'}")
else:
    missing("report lines", f"6_ksl_signoff.rpt unreadable ({signoff})")

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------
metrics = read(logs / "6_report.json")
try:
    metrics = json.loads(metrics) if isinstance(metrics, str) else None
except ValueError:
    metrics = None
core_key, util_key = "finish__design__core__area", "finish__design__instance__utilization"
if ("cells",) in summary and isinstance(metrics, dict) and core_key in metrics and util_key in metrics:
    logic, tie, physical, macro = (int(value) for value in summary[("cells",)])
    verdict("size", macro == 1,
            f"{logic + tie} cells ({tie} tie cells), {physical} fill and decap, {macro} macro, "
            f"core {metrics[core_key]:.0f} um^2, utilisation {100 * metrics[util_key]:.1f}%")
else:
    missing("size", "cell line in 6_ksl_signoff.rpt or area in 6_report.json")

# -----------------------------------------------------------------------------
# Layout files
# -----------------------------------------------------------------------------
# The routed layout is the final GDS and database, written after the route.
# The GDS must hold a structure named after the top.
final_files = [results / f"6_final.{kind}" for kind in ("gds", "odb", "v")]
routed_db = results / "5_route.odb"
absent = [path.name for path in final_files if not path.is_file() or path.stat().st_size == 0]
if not absent and routed_db.is_file():
    stale = [path.name for path in final_files if path.stat().st_mtime < routed_db.stat().st_mtime]
    name_bytes = top.encode() + (b"\0" if len(top) % 2 else b"")
    structure = struct.pack(">HBB", 4 + len(name_bytes), 0x06, 0x06) + name_bytes
    with open(final_files[0], "rb") as gds:
        has_top = structure in gds.read()
    verdict("layout files", not stale and has_top,
            f"{final_files[0]}, structure {top} {'present' if has_top else 'absent'}, "
            f"older than 5_route.odb: {', '.join(stale) or 'none'}")
else:
    missing("layout files", f"absent or empty: {', '.join(absent) or 'none'}, 5_route.odb "
            f"{'present' if routed_db.is_file() else 'absent'}")

# The route's reports must come from the route that made 5_route.odb, and
# the sign-off figures from the final database.
grt_db, final_db = results / "5_1_grt.odb", results / "6_final.odb"
newer = {"5_route_drc.rpt": (reports, grt_db), "drt_antennas.log": (reports, grt_db),
         "5_2_route.log": (logs, grt_db),
         "6_ksl_signoff.rpt": (reports, final_db), "6_report.json": (logs, final_db)}
if grt_db.is_file() and final_db.is_file():
    old = [file for file, (folder, base) in newer.items()
           if not (folder / file).is_file() or (folder / file).stat().st_mtime < base.stat().st_mtime]
    verdict("report dates", not old, f"absent or older than their stage: {', '.join(old) or 'none'}")
else:
    missing("report dates", "5_1_grt.odb or 6_final.odb")

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
for corner in CORNERS:
    if ("corner", corner) not in summary:
        missing(f"timing {corner}", "no corner line in 6_ksl_signoff.rpt")
        continue
    # A minus sign fails even where the figure rounds to zero, and a slack of
    # a period or more means that the corner timed no path.
    texts = summary[("corner", corner)][1:]
    setup_ws, setup_tns, hold_ws, hold_tns = (float(value) for value in texts)
    signs_clear = {kind: not any(text.startswith("-") for text in pair)
                   for kind, pair in (("setup", texts[0:2]), ("hold", texts[2:4]))}
    verdict(f"setup {corner}", signs_clear["setup"] and setup_tns == 0 and setup_ws < CLOCK_PERIOD,
            f"worst {texts[0]} ns, TNS {texts[1]} ns")
    verdict(f"hold {corner}", signs_clear["hold"] and hold_tns == 0 and hold_ws < CLOCK_PERIOD,
            f"worst {texts[2]} ns, TNS {texts[3]} ns")

# -----------------------------------------------------------------------------
# Capacitance, slew and fanout limits
# -----------------------------------------------------------------------------
# The flow's final metrics give the violations and the worst slack against
# each limit as a fraction of it. Cell delays are characterized only within
# the capacitance and slew limits, so both must hold. The fanout figure is
# printed only: the library's default limit of 8 has no characterized
# delay behind it, and most of the nets over it are clock tree leaves.
if isinstance(metrics, dict):
    drv = {key: metrics.get(f"finish__timing__drv__{key}") for key in
           ("max_cap", "max_cap_limit", "max_slew", "max_slew_limit", "max_fanout")}
    for limit in ("cap", "slew"):
        count, slack = drv[f"max_{limit}"], drv[f"max_{limit}_limit"]
        if isinstance(count, (int, float)) and isinstance(slack, (int, float)):
            verdict(f"max {limit}", count == 0 and slack >= 0,
                    f"{count} violations, worst slack {100 * slack:+.2f}% of the limit")
        else:
            missing(f"max {limit}", "finish__timing__drv figures in 6_report.json")
    print(f"INFO  {'max fanout':<28} {drv['max_fanout']} pins over the library's default limit")
else:
    missing("max cap and slew", "6_report.json unreadable")

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------
if ("nets",) in summary and ("design_is_routed",) in summary:
    signal, wired = (int(value) for value in summary[("nets",)])
    routed = summary[("design_is_routed",)][0]
    verdict("routed nets", signal > 0 and wired == signal and routed == "1",
            f"{wired} of {signal} signal nets, design_is_routed {routed}")
else:
    missing("routed nets", "no net lines in 6_ksl_signoff.rpt")

# -----------------------------------------------------------------------------
# Router DRC
# -----------------------------------------------------------------------------
# The router's own count and its report must agree.
drc_report = read(reports / "5_route_drc.rpt")
route_log = read(logs / "5_2_route.log")
if isinstance(drc_report, str) and isinstance(route_log, str):
    listed = len(re.findall(r"^\s*violation type:", drc_report, re.M))
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if counts:
        final = int(counts[-1])
        verdict("router DRC", final == 0 and listed == 0,
                f"{final} violations after the last iteration, {listed} in 5_route_drc.rpt")
    else:
        missing("router DRC", "no violation count in 5_2_route.log")
else:
    missing("router DRC", "5_route_drc.rpt or 5_2_route.log unreadable")

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# The layout must keep every port bit of the synthesized netlist. A port that
# only a tie cell drives is lost if its net is removed, and no delay check
# would miss it.
netlist = read(results / "6_final.v")
synthesized = read(results / "1_2_yosys.v")
if isinstance(netlist, str) and isinstance(synthesized, str):
    final_ports, synthesis_ports = port_bits(netlist, top), port_bits(synthesized, top)
    lost = {kind: sorted(synthesis_ports[kind] - final_ports[kind]) for kind in final_ports}
    added = {kind: sorted(final_ports[kind] - synthesis_ports[kind]) for kind in final_ports}
    shown = [f"{kind} {', '.join(names[:8])}{' ...' if len(names) > 8 else ''}"
             for kind, names in lost.items() if names]
    verdict("ports", bool(synthesis_ports["input"]) and not any(lost.values()) and not any(added.values()),
            f"{sum(len(names) for names in final_ports.values())} port bits in 6_final.v, "
            f"{sum(len(names) for names in lost.values())} of 1_2_yosys.v lost, "
            f"{sum(len(names) for names in added.values())} added" + (f": {'; '.join(shown)}" if shown else ""))
else:
    missing("ports", "6_final.v or 1_2_yosys.v unreadable")

# The split-lock configuration is laid out only if the flow read its define,
# which shows in the mode strap and core 1's system ports.
if name == "ksl_dual_split":
    if isinstance(netlist, str):
        split_bits = [bit for bits in port_bits(netlist, top).values() for bit in bits
                      if bit == "split_lock_i" or bit.startswith(("m1_instr_", "m1_data_"))]
        has_strap = "split_lock_i" in split_bits
        has_instr = any(bit.startswith("m1_instr_") for bit in split_bits)
        has_data = any(bit.startswith("m1_data_") for bit in split_bits)
        verdict("split ports", has_strap and has_instr and has_data,
                f"split_lock_i {'present' if has_strap else 'absent'}, "
                f"{len(split_bits) - has_strap} bits of m1_instr_* and m1_data_*")
    else:
        missing("split ports", "6_final.v unreadable")

# -----------------------------------------------------------------------------
# Clock, port delays and exceptions
# -----------------------------------------------------------------------------
final_sdc = read(results / "6_final.sdc")
if isinstance(final_sdc, str) and isinstance(netlist, str) and isinstance(source, str):
    period = re.search(r"^create_clock -name clk -period (\S+) \[get_ports \{clk\}\]$", final_sdc, re.M)
    verdict("clock", bool(period) and abs(float(period[1]) - CLOCK_PERIOD) < 1e-6,
            f"period {period[1] if period else 'not found'} ns")

    bits = port_bits(netlist, top)
    bits["input"].discard("clk")
    # Every port has both delays against clk from the reference register's
    # clock pin, at exactly -s and a fifth of the period plus s.
    allowed = {"min": -float(skew[1]), "max": 0.2 * CLOCK_PERIOD + float(skew[1])} if skew else {}
    delays, references, off_values = {}, set(), set()
    for kind, value, corner, reference, ports in re.findall(
            r"^set_(input|output)_delay (\S+) -clock \[get_clocks \{clk\}\] -(min|max) -add_delay "
            r"-reference_pin \[get_pins \{([^}]*)\}\] \[get_ports \{([^}]*)\}\]$",
            final_sdc, re.M):
        references.add(reference)
        if not allowed or abs(float(value) - allowed[corner]) > 0.0005:
            off_values.add(f"{kind} -{corner} {value}")
        for port in ports.split():
            delays.setdefault((kind, corner), set()).add(port)
    for kind in ("input", "output"):
        lacking = {corner: bits[kind] - delays.get((kind, corner), set()) for corner in ("min", "max")}
        verdict(f"{kind} delays", bool(bits[kind]) and not lacking["min"] and not lacking["max"],
                f"{len(bits[kind])} port bits, {len(lacking['min'])} without -min, "
                f"{len(lacking['max'])} without -max")
    verdict("port delay values", bool(allowed) and len(references) == 1 and not off_values,
            f"s {skew[1] if skew else 'not found'} ns, {len(references)} reference pin(s)"
            + (f", other values: {', '.join(sorted(off_values))}" if off_values else ""))

    # The worst port paths of each corner must take the propagated clock at
    # the reference pin, which is the block's insertion delay at that corner.
    if len(references) == 1:
        reference = references.pop()
        port_paths = re.findall(r"^port path (\S+) (input|output) (min|max)\n(.*?)^end port path$",
                                signoff if isinstance(signoff, str) else "", re.M | re.S)
        latency = {}
        for corner, kind, delay, text in port_paths:
            edge, arrival = None, None
            for line in text.splitlines():
                clock = re.match(r"^\s*-?[\d.]+\s+(-?[\d.]+)\s+clock clk \((?:rise|fall) edge\)$", line)
                if clock:
                    edge = float(clock[1])
                pin = re.match(r"^\s*-?[\d.]+\s+(-?[\d.]+) [v^] " + re.escape(reference) + r" \(", line)
                if pin and edge is not None:
                    arrival = float(pin[1]) - edge
            latency.setdefault(corner, []).append(arrival)
        shown = {corner: values for corner, values in latency.items()
                 if len(values) == 4 and None not in values and max(values) - min(values) < 0.005}
        passed = all(corner in shown and shown[corner][0] > 0 for corner in CORNERS)
        verdict("reference pin latency", passed,
                ", ".join(f"{corner} {shown[corner][0]:.3f} ns" if corner in shown else f"{corner} not shown"
                          for corner in CORNERS) + f" at {reference} on the worst port paths")

        # The reference register stands for the block's insertion delay, so
        # its latency must lie within s/2 of the mean over all registers.
        means = {corner: summary[("latency", corner)][1] for corner in CORNERS if ("latency", corner) in summary}
        if passed and skew and all(corner in means for corner in CORNERS):
            offsets = {corner: shown[corner][0] - float(means[corner]) for corner in CORNERS}
            verdict("reference against mean", all(abs(value) <= float(skew[1]) / 2 for value in offsets.values()),
                    ", ".join(f"{corner} mean {float(means[corner]):.3f} ns, reference {offsets[corner]:+.3f} ns"
                              for corner in CORNERS) + f", limit s/2 = {float(skew[1]) / 2:.3f} ns")
        else:
            missing("reference against mean", "latency lines in 6_ksl_signoff.rpt or the reference latency")

        # The neighbours' edge is taken within s of the reference register,
        # so every register of the block must be clocked within s of it too.
        for corner in CORNERS:
            line = summary.get(("reference", corner))
            if not skew:
                missing(f"clock spread {corner}", "skew_allowance in ksl.sdc")
            elif not line:
                missing(f"clock spread {corner}", "no reference line in 6_ksl_signoff.rpt")
            else:
                # Compared in whole picoseconds, the report's resolution
                own, low, high = (round(1000 * float(value)) for value in line[1:4])
                early, late, allowance = own - low, high - own, round(1000 * float(skew[1]))
                verdict(f"clock spread {corner}", line[4] == reference and early <= allowance and late <= allowance,
                        f"reference {own / 1000:.3f} ns, registers {-early / 1000:+.3f} to {late / 1000:+.3f} ns "
                        f"around it, limit s = {allowance / 1000:.3f} ns"
                        + ("" if line[4] == reference else f", reported pin {line[4]} is not the SDC's"))
    else:
        missing("reference pin latency", "no single reference pin in 6_final.sdc")

    # Every exception in the source has a comment line of at least three
    # words directly above it, and none other reaches the final constraints.
    lines = source.splitlines()
    written = [i for i, line in enumerate(lines) if line.split()[:1] and line.split()[0] in EXCEPTIONS]
    unexplained = [i + 1 for i in written
                   if i == 0 or not lines[i - 1].lstrip().startswith("#")
                   or len(re.findall(r"[A-Za-z]{2,}", lines[i - 1])) < 3]
    final_count = sum(1 for line in final_sdc.splitlines() if line.split()[:1] and line.split()[0] in EXCEPTIONS)
    verdict("timing exceptions", not unexplained and final_count == len(written),
            f"{len(written)} in ksl.sdc ({len(unexplained)} without a reason), {final_count} in 6_final.sdc")

    # The final constraints hold only the clock, the port delays, drives and
    # loads, and exceptions, which the line above counts. Every input bit
    # has its drive and every output bit its load, and the sign-off timing,
    # which reads 6_1_fill.sdc, saw the same file.
    allowed = {"current_design", "create_clock", "set_propagated_clock", "set_input_delay",
               "set_output_delay", "set_driving_cell", "set_load"} | set(EXCEPTIONS)
    commands = [line.split()[0] for line in final_sdc.splitlines() if line.strip() and not line.lstrip().startswith("#")]
    foreign = sorted(set(commands) - allowed)
    standard = {
        "set_input_delay": r"set_input_delay \S+ -clock \[get_clocks \{clk\}\] -(min|max) -add_delay -reference_pin ",
        "set_output_delay": r"set_output_delay \S+ -clock \[get_clocks \{clk\}\] -(min|max) -add_delay -reference_pin ",
        "set_driving_cell": r"set_driving_cell -lib_cell sg13g2_buf_4 -pin \{X\} ",
        "set_load": r"set_load -pin_load 0\.0100 \[get_ports ",
    }
    other_form, ported = 0, {command: set() for command in standard}
    for line in final_sdc.splitlines():
        command = line.split()[0] if line.split() else ""
        if command not in standard:
            continue
        if not re.match(standard[command], line):
            other_form += 1
            continue
        for ports in re.findall(r"\[get_ports \{([^}]*)\}\]$", line):
            ported[command].update(ports.split())
    undriven = bits["input"] - ported["set_driving_cell"]
    unloaded = bits["output"] - ported["set_load"]
    fill_sdc = read(results / "6_1_fill.sdc")
    verdict("constraint commands", not foreign and not other_form and commands.count("create_clock") == 1 and not undriven
            and not unloaded and fill_sdc == final_sdc,
            f"other commands: {', '.join(foreign) or 'none'}, {other_form} port lines in another form, "
            f"{commands.count('create_clock')} clock(s), "
            f"{len(undriven)} inputs without sg13g2_buf_4 drive, {len(unloaded)} outputs without 10 fF load, "
            f"6_1_fill.sdc {'the same' if fill_sdc == final_sdc else 'differs'}")
else:
    missing("constraints", "6_final.sdc, 6_final.v or ksl.sdc unreadable")

# -----------------------------------------------------------------------------
# Registers in the clock figures
# -----------------------------------------------------------------------------
# The latency lines must cover every flop and macro of the routed netlist.
if isinstance(netlist, str) and all(("latency", corner) in summary for corner in CORNERS):
    registers = len(re.findall(r"^\s*(?:sg13g2_s?df\w*|RM_IHPSG13\w*)\s+\S+\s*\(", netlist, re.M))
    counted = {int(summary[("latency", corner)][4]) for corner in CORNERS}
    verdict("registers timed", counted == {registers} and registers > 0,
            f"{registers} flops and macros in 6_final.v, {', '.join(str(value) for value in sorted(counted))} "
            f"clock pins in the latency lines")
else:
    missing("registers timed", "6_final.v or the latency lines")

# -----------------------------------------------------------------------------
# Antenna
# -----------------------------------------------------------------------------
# The last check of the routing stage counts what the repair left.
antenna = read(reports / "drt_antennas.log")
antenna_log = route_log if isinstance(route_log, str) else ""
net_count = re.findall(r"ANT-0002\] Found (\d+) net violations", antenna_log)
pin_count = re.findall(r"ANT-0001\] Found (\d+) pin violations", antenna_log)
if isinstance(antenna, str) and net_count and pin_count:
    flagged = len(re.findall(r"VIOLATED", antenna))
    verdict("antenna", int(net_count[-1]) == 0 and int(pin_count[-1]) == 0 and flagged == 0,
            f"{net_count[-1]} nets, {pin_count[-1]} pins in violation after routing, "
            f"{flagged} entries marked VIOLATED in drt_antennas.log")
else:
    missing("antenna", "drt_antennas.log or the antenna count in 5_2_route.log")

# -----------------------------------------------------------------------------
# Run time
# -----------------------------------------------------------------------------
# A stage log without its elapsed time belongs to a stage that did not end.
# The log of make pnr-latency comes from the flow's run target, which does
# not time the script, so it is left out.
seconds, unfinished = 0.0, []
STAGES = ("1_1_yosys_canonicalize", "1_2_yosys", "1_synth", "2_1_floorplan", "2_2_floorplan_macro",
          "2_3_floorplan_tapcell", "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop",
          "3_3_place_gp", "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
          "5_3_fillcell", "6_1_fill", "6_1_merge", "6_report")
stage_logs = sorted(log for log in logs.glob("[1-6]_*.log")
                    if not log.name.endswith(".tmp.log") and log.stem != "4_clock_latency")
absent_stages = sorted(set(STAGES) - {log.stem for log in stage_logs})
erred = []
for log in stage_logs:
    text = log.read_text(errors="replace")
    if re.search(r"^\[ERROR |^Error:|^ERROR:|Command exited with non-zero status|^Command terminated by signal", text, re.M):
        erred.append(log.stem)
    match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec", text)
    if match:
        stage_seconds = int(match[1] or 0) * 3600 + int(match[2]) * 60 + float(match[3])
        seconds += stage_seconds
        print(f"INFO  {'stage ' + log.stem:<28} {stage_seconds / 60:.1f} minutes")
    else:
        unfinished.append(log.stem)
verdict("stage logs", bool(stage_logs) and not unfinished and not absent_stages and not erred,
        f"{len(stage_logs)} stage logs, without elapsed time: {', '.join(unfinished) or 'none'}, "
        f"absent: {', '.join(absent_stages) or 'none'}, with an error: {', '.join(erred) or 'none'}")
print(f"INFO  {'wall time':<28} {seconds / 60:.1f} minutes over {len(stage_logs)} stage logs")

if failures:
    print(f"{name}: {len(failures)} check(s) failed: {', '.join(failures)}")
    sys.exit(1)
print(f"{name}: all checks passed")
