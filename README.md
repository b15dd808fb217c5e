# Kaslo-DCLS

Kaslo-DCLS is a lockstep and rollback safety subsystem for a pair of RV32IMC
microcontroller cores, written in Verilog-2005 for IHP SG13G2 at 96 MHz. The
trailing core runs two cycles behind the leading one, every core output is
compared, writes and device reads are held until both copies agree, and a
divergence rolls both cores back to the last committed instruction. A
128-input alarm network and every internal fault source feed a fault
collector, which takes a configured reaction per source and drives a
dual-rail fail-safe pin pair. A second build runs three cores with a
two-of-three voter in place of the compare and the rollback, and a
split-lock configuration of the dual build can run the pair as two
independent cores, chosen by a strap at reset.

The ID register reads version 1.0. The RTL here adds to release 1.0 the
release fixes, the split-lock configuration and the repairs of this version.
`make pnr` lays out all three configurations whole, with antenna repair,
at the slow and the fast corner, and checks each layout and its netlist.
What remains is listed under Known Issues.

```
                    +----------------------- ksl_dual_top ------------------------+
 core 0 AXI, retire |  +----------+     +-------------+     +------------------+  |
 ------------------>|->| compare  |---->| commit gate |<--->| m_instr, m_data  |--|--> system
 core 1 AXI, retire |  | (2-cycle |     | hold buffer,|     +------------------+  |
 ------------------>|->| realign) |     | forwarding  |<--->+----------+          |
                    |  +----------+     +-------------+     | I/O log  |          |
                    |       | mismatch        ^             +----------+          |
                    |       v                 |                                   |
                    |  +-----------+   +--------------+  +--------------------+   |
                    |  | rollback  |<->| shadow state |  | fault collector    |---|--> fail_safe_o[1:0]
                    |  | sequencer |   | SRAM, SECDED |  | reactions, capture |---|--> irq_fault_o, reset_req_o
                    |  +-----------+   +--------------+  +--------------------+   |
                    |                         ^              ^       ^            |
                    |  +-----------+          |              | +-----------+      |
                    |  | self-test |----------+--------------+ | alarm     |<-----|--- alarm_i[127:0]
                    |  +-----------+                           | network   |      |
                    |                                          +-----------+      |
 cores' inputs      |  +----------------------------+     +--------------------+  |
 <------------------|--| fan-out, core 1 two cycles |     | configuration APB4 |<-|--- s_apb
                    |  | later, opposite polarity   |     | key, P2 copies     |  |
                    |  +----------------------------+     +--------------------+  |
                    +-------------------------------------------------------------+
```

## Features

Both builds contain:

- a commit gate with a four-entry hold buffer, release rules per request
  class, byte-accurate forwarding, posted write responses, same-ID ordering,
  freeze and drain;
- a shadow state in one SRAM macro with (39,32) SECDED, protected flops for
  the pc, count, mtvec and mstatus, background scrub, a restore read-out and
  a self-test port, which commits a record when it is checked and confirmed
  and writes the SRAM behind that point;
- an alarm network of 128 leaves with synchronizers and 43 routers of four
  inputs (two at the root) with valid/ack links and round-robin arbitration, in which levels 1
  and 2 hold no packet, with packet parity, heartbeats that carry a level
  report of a high pin, and dead-link detection per level-1 subtree;
- a fault collector with a reaction per source (code 0 disables a source),
  first-fault and multiple-fault capture, a windowed watchdog and the
  dual-rail output;
- a latent-fault self-test that, in idle cycles, injects a difference into
  every compared field, single and double errors into a spare SRAM word and
  a loopback through the synchronizer of every alarm leaf, raises a source
  when a check does not fire, and reports a check that could not run within
  1,024 cycles;
- an APB4 configuration unit with an unlock key, safety settings held twice
  and compared every cycle, and software error injection;
- registered port timing: no output depends combinationally on an input
  port, and core 0's data port still takes a load or a store (AW and W
  together) in every cycle except the refusals listed in the Port timing
  section of the interface specification.

The dual build (`ksl_dual_top`, file list `rtl/ksl_dual.f`) adds:

- input fan-out with a two-cycle skew stored in opposite polarity, interrupt
  masking during replay and an NMI latch;
- a compare of every bit of both AXI ports, the retire port and the halt
  acknowledge, with a mismatch code per port and field;
- an I/O log that records released uncommitted device accesses and writes,
  replays them after a rollback and reports a departure;
- a rollback sequencer with restart, escalation after three rollbacks within
  a programmable window, and drain, halt and restore time-outs.

The triple build (`ksl_triple_top`, file list `rtl/ksl_triple.f`) adds:

- input fan-out to three cores with skews of 0, 1 and 2 cycles;
- a voter that realigns the three copies, votes two of three on every output
  bit and reports the disagreeing copy and field;
- input queues of four entries that give readies to core 0 ahead of the
  voted request, so that every request reaches the system from the voted
  stream and the queues never set the data port's rate;
- a restore controller that halts, resets and restores all three cores from
  the shadow state at the next quiesce point.

The split-lock configuration (`ksl_dual_top` compiled with the define
`KSL_SPLIT_LOCK`, file list `rtl/ksl_dual_split.f`) adds to the dual build:

- the strap `split_lock_i`, sampled in reset and held in three registers
  that act by majority and are reloaded with it in every cycle, with a
  collector source and a count for any difference between them;
- a split port that takes core 1 to its own managers `m1_instr` and
  `m1_data` in split mode, with registered slices, one transfer per cycle
  per channel, and the memory order that the core contract lets a core rely
  on (overlapping reads and writes wait for each other, a device access
  waits for every older access, one AWID);
- in split mode, core 1's responses and readies from the split port, an NMI
  latch of its own, a compare that reports every field equal, a sequencer
  that never starts, a rollback reaction taken as a reset request, software
  rollback requests and compare injections refused, and a self-test that
  skips its comparator checks.

In lock mode the configuration behaves as the dual build and the `m1`
managers are idle. In split mode no checking property holds for either
core. Without the define the dual build has none of these ports or logic.

The specification is in `doc/interface.rst` (ports, core contract, codes,
register map, concurrent requests, reset), the microarchitecture, formal
proofs and test plan in `doc/architecture.rst`, and the design review in
`doc/design_review.rst`. Software sees the block through
`sw/include/ksl_regs.h`.

## Running

The test command, which CI runs from a clean clone, is:

```
make lint elab area test coverage mutants formal
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` on the dual build, the split-lock configuration and the triple build, with and without the bound checkers, and slang on each without them. Waivers are in `rtl/lint/ksl_waivers.vlt`, each with its reason. |
| `make elab` | Yosys reads each build and the split-lock configuration and fails on a latch, a combinational loop, or an undriven or multiply driven net. |
| `make test` | Unit tests (`dv/unit`), directed top-level tests of both builds (`dv/tb`), the reference model's self-check, random tests and the two upset campaigns (`dv/model`), and the split-lock configuration's directed tests, model self-check and lock-mode upset campaign (`dv/model/split.mk`), through `scripts/run_tests.sh`, on models built with coverage. Tests in `dv/known_failures.txt` are reported and do not fail the run. |
| `make coverage` | Line and branch coverage of each build's design files, and of the split-lock configuration's, from the unit, directed and random runs of `make test` (the upset campaigns are not counted), against 90% of each, and the cover points of the test plan. Exclusions are in `dv/coverage_exclusions.txt`, each with its reason. |
| `make mutants` | The deliberate one-line faults of `dv/mutants/table.csv`, each applied to a copy of `rtl/` and run against its unit tests. |
| `make formal` | SymbiYosys proofs of the gate's release rule and the log's single replay (`formal/`), by k-induction at reduced and at full sizes. |
| `make model` | The two Murphi models in `model/` with rumur, outside CI. |
| `make synth` | Yosys against the SG13G2 slow corner, then OpenSTA at 10.417 ns with the port delays of `syn/ksl.sdc`, for the dual build, the split-lock configuration and the triple build side by side, each in its own folder `syn/<build>` of the build folder with its log in `syn/<build>.out`. `TOP=ksl_dual_top`, `TOP=ksl_triple_top` or `CONFIG=split` takes one of them. A build fails when OpenSTA fails, when the setup slack is negative, when an output depends combinationally on an input, when the standard cells of the flat netlist (every cell but the SRAM macro) reach the build's target, when the netlist holds a cell that is not mapped to the library, or when it does not hold exactly one macro, and the target fails if any build fails. The count is read from `stat.txt` by `scripts/check_area.py`, and a missing or unparsed report fails. The split-lock configuration has no target, so its count is only printed. Needs `PDK_ROOT`. |
| `make area` | `make synth` of the dual build and of the triple build, the two with an area target, as CI runs it. |
| `make synth-units` | The cells of each unit of the last `make synth` of each build, from its hierarchy-kept netlist, sorted into flop banks and the logic that each bank and output reaches (`scripts/unit_cells.py`). |
| `make pnr` | The OpenROAD flow (`$FLOW_HOME`, platform `ihp-sg13g2`) on the dual build, the split-lock configuration and the triple build side by side, from `syn/config.mk` and `syn/ksl.sdc`, at the slow and fast corners, outside CI. Every build is laid out whole, from its full-size netlist, so every unit is in its layout. None is reduced or laid out unit by unit, although each layout holds over 40,000 cells once the flow has added its buffers and tie cells. The runs go to `pnr` in the build folder (`PNR_HOME` moves them), one flow folder per build (`ksl_dual_top`, `ksl_dual_split`, `ksl_triple_top`), with each build's output in `pnr/<build>.out`. Each build's flow runs `NUM_CORES` threads, by default the machine's cores divided among the builds and rounded up (three each on eight cores). When its flow ends, each build takes the check of `scripts/check_pnr.py` and then `make gls` on its routed netlist, and the target fails if any flow, check or gate-level run fails. It prints each failed check and the GDS of each passing build. `TOP` or `CONFIG=split` takes one build, and a run that stopped is taken up again by the same command. A build fails its check on a missing, unparsed or stale figure, a missing or stale final GDS, database or netlist, a stage log that is missing, unfinished or holds an error, an unrouted net, a router DRC violation, an antenna violation after routing, a negative slack, a capacitance or slew limit exceeded, a constraint other than the clock, port delays, drives, loads and exceptions with a reason, a port delay not taken from the reference register, or a register whose clock latency lies more than the skew allowance from the reference register's at either corner. A run that holds no record of its flow settings, or whose settings (`syn/`, the file lists and includes, the flow and PDK folders) have changed since it started, is cleared and starts again. `make pnr-clean` clears the runs, and `make clean` removes the build folder with every layout in it. The split-lock layout must also have the mode strap and core 1's system ports. `make pnr-check` runs the check alone on all three builds, each from its own `DUAL_PNR_HOME`, `SPLIT_PNR_HOME` or `TRIPLE_PNR_HOME` if given. `make pnr-latency` reports the clock latency per corner after the clock tree. |
| `make gls` | The routed netlist of each build in one top-level test of the Verilator harness (`top_r10_rollback_time`, `split_mode_after_reset` and `triple_smoke`), and in Icarus from unknown values through reset, checking that every control output is known (`dv/gls/`), side by side, or of one build named by `TOP` or `CONFIG=split`. The split-lock netlist takes the reset check with the mode strap high and again low, and its checks include core 1's system ports. `make pnr` runs it on each build it lays out. |

The testbench needs Verilator 5, the Debian packages `gcc-riscv64-unknown-elf`,
`picolibc-riscv64-unknown-elf`, `device-tree-compiler` and `lcov`, and Spike.
Spike is taken from the PyPI package `spike`, which ships the Spike binary and
is the nearest served package to Spike itself. `.ci/run` installs all of them.
Test programs are built with `-march=rv32imc_zicsr_zifencei`, because GCC 14
needs the extension names for CSR instructions. Spike runs them with
`--isa=rv32imc_xkslirqen --log-commits`, where `xkslirqen` is a Spike
extension of the testbench that adds the interrupt-enable CSRs `0x7C0` and
`0x7C1`.

## Measured Results

The figures below were measured on the RTL as delivered, except where a row
says otherwise. Each names the make target that measured it.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Detection latency, dual build | 2 cycles after the trailing core presents the difference, worst over the directed tests, the random tests and the upset campaign | within 4 cycles | `make test` (top-level tests, `top_random`, `top_upset_campaign`) |
| Rollback time, dual build | 137 cycles worst over the directed tests whose memory answers within 32 cycles (`top_r6_store_commit`, device writes answered after 32 cycles), and 193 in `top_fb_throttle_bound`, whose memory refuses fetch addresses for 100 cycles at a time; 56 cycles over the random tests; 84 over the upset campaign | under 200 cycles | `make test` |
| Recovery rate, dual build | 10,000 single-bit upsets into core 0's stand-in on fixed seeds, self-test on for half of them: 9,308 changed a compared output and all 9,308 recovered by one rollback with memory image and device traffic equal to the fault-free run (100.00%) | at least 99% | `make test` (`top_upset_campaign`) |
| All alarms at once | 132 cycles from the pins changing to the collector accepting the last of 128, with heartbeats and a loopback in flight and the collector acknowledging every cycle; the design bound is 154 cycles plus one per stalled acknowledge | within 160 cycles | `make test` (`top_alarm_all_latency`) |
| Disagreement report, triple build | 2 cycles after the trailing core presents the difference, worst over the directed tests and the upset campaign | within 4 cycles | `make test` (`test-triple`, `triple_upset_campaign`) |
| Restore time, triple build | 147 cycles worst over the passing directed tests (`triple_halt_timeout`), 153 in `triple_core_reset_mid_traffic` (listed as failing), 118 over the upset campaign, from the disagreement to the resume; the tests print it and check no bound | none in the requirements | `make test` (`test-triple`, `triple_upset_campaign`) |
| Recovery rate, triple build | 10,000 single-bit upsets into core 0's stand-in on fixed seeds: 9,400 changed a voted output and all 9,400 were masked and restored with memory image and device traffic equal to the fault-free run (100.00%) | at least 99% | `make test` (`triple_upset_campaign`) |
| Recovery rate, split-lock configuration in lock mode | 1,000 single-bit upsets into core 0's stand-in on the dual campaign's fixed seed: 941 changed a compared output and all 941 recovered by one rollback with memory image and device traffic equal to the fault-free run, detection in 2 cycles and rollback in 63 at worst | at least 99% | `make test` (`split_lock_upset_campaign`) |
| Data-port rate, dual build | with an always-ready system, loads are taken back to back, 4.0 per read round trip of 6 and 11 cycles (read latency 3 and 8) with no cycle lost to the ready registers; every store with AW and W together is taken in the cycle it is presented while the hold buffer has room (64 of 64, and bursts of four in four consecutive cycles), 0.35 stores per cycle in a long stream; every refusal is one that the Port timing section lists | loads back to back while fewer than four are in flight, a store in the cycle it is presented | `make test` (`top_rate_data_port`) |
| Data-port rate, triple build | with an always-ready system and one-cycle memory, 0.563 loads per cycle (3.38 per read round trip of 6 cycles), 0.558 stores, 0.249 in lw/sw pairs, 0.453 and 0.474 in two mixed streams, 0.493 device reads and 0.257 in a mixed stream with device reads, each stream taking exactly as many cycles as a model of the specification's latencies and reset rule, over 400 accesses; a fetch outside every window and a device read leave in *t+5*, and every store leaves in the cycle that the write rule gives (`triple_store_release`); the tests print the cycles in which an input queue refused a request (none) | queues that never set the rate | `make test` (`test-triple`, `triple_rate_*`, `triple_store_release`) |
| Core 1's ports, split mode | with an always-ready system, every path of the split port takes exactly 1 cycle (fetch to `m1_instr`, beat to core 1, load and store to `m1_data`, read beat and write response to core 1), each channel carries a transfer in every cycle (157 fetch beats, 32 loads and four stores in a row), and no ready toward core 1 is low while it shows a request | one transfer per cycle per channel | `make test` (`split_rate_core1`) |
| Occupancy reached | hold buffer 4 of 4, I/O log 5 of 5 (random tests and `top_model_log_full`), four data requests and four fetch bursts outstanding in the stand-ins, 4 records after a fetch beat | | `make test` |
| Tests | 509 passed, 4 failed (`top_rst_apb_in_reset`, `top_store_release`, `triple_core_reset_mid_traffic` and `split_lock_resume_alarm_escalate`, listed below), from a clean clone by `.ci/run`, with the split-lock configuration's tests and campaign in the run. The response monitor of every harness, the random tests and campaigns included, fails a run on a response valid shown to a core in a cycle in which its reset is low | | `make test` |
| Coverage, dual build | 99.7% of lines (1,828 of 1,833), 98.1% of branches (738 of 752) | 90% of lines and of branches | `make coverage` |
| Coverage, triple build | 98.9% of lines (1,744 of 1,763), 98.0% of branches (726 of 741) | 90% of lines and of branches | `make coverage` |
| Coverage, split-lock configuration | 96.8% of lines (1,872 of 1,933), 93.8% of branches (745 of 794), from the split-lock directed runs and the `config_split` and `split_port` unit runs | 90% of lines and of branches | `make coverage` |
| Cover points | 66 of 66 hit, 7 of them the split-lock configuration's | every point of the test plan | `make coverage` |
| Mutants | 67 rows: 58 killed, 9 survived (rows 18 and 24 waived as equivalent by inspection, rows 27, 39, 47, 49, 61, 62 and 63 proved equivalent by `dv/mutants/proofs/voter_encoder.sh`, `gate_order_regs.sh`, `reset_guard.sh` and `log_kind_reset.sh`, which each run repeats). Row 63 is equivalent at the outputs that the I/O log defines and differs in `rq_done_o` and `rq_match_o` while replay is inactive | | `make mutants` |
| Formal | the gate's release rule and the log's single replay are proved unbounded by k-induction, each at reduced and at full size, and the gate's load-error properties at reduced size (gate 19 s reduced and 38 s full at depth 8, log 3 s reduced and 10 s full, each with a cover task) | | `make formal` |
| Area, dual build | 29,412 standard cells and 1 SRAM macro (`RM_IHPSG13_1P_64x64_c2_bm_bist`) | under 30,000 cells and one macro | `make synth`, `make area` |
| Area, split-lock configuration | 32,394 standard cells and 1 SRAM macro, so the mode costs 2,982 cells (listed below) | reported beside the dual build; the plan's guide for the mode is 2,200 | `make synth CONFIG=split` |
| Area, triple build | 33,227 standard cells and 1 SRAM macro | under 38,000 cells and one macro | `make synth TOP=ksl_triple_top`, `make area` |
| Timing, synthesis | worst setup slack +1.404 ns (dual), +1.626 ns (split-lock) and +1.848 ns (triple) at 10.417 ns, slow corner (1.08 V, 125 C), with the port delays of `syn/ksl.sdc` (skew allowance 0.25 ns), before placement, no wire load, ideal clock | 96 MHz | `make synth` |
| Input-to-output paths | none in either build or in the split-lock configuration: no output port depends combinationally on an input port | none | `make synth` (`syn/io_paths.tcl`) |
| Alarm network paths | leaf pending bit to a level-3 register 4.99 ns (slack +5.22 ns), leaf valid up and acknowledge down 3.47 ns (slack +6.74 ns), collector acknowledge to a leaf 2.56 ns (slack +7.64 ns), from OpenSTA path queries by hand on the netlist of `make synth` of the RTL as delivered, at the slow corner, which no make target repeats | 96 MHz | OpenSTA by hand |
| Layout, dual build | 41,153 of 41,153 signal nets routed, 0 router DRC violations, 0 antenna violations (82 and then 2 diodes), worst setup slack +0.687 ns (slow) and +5.131 ns (fast), worst hold slack +0.370 ns and +0.101 ns, no capacitance or slew violation (worst +26.7% and +16.7% of the limit), registers from -0.172 to +0.172 ns (slow) and -0.079 to +0.064 ns (fast) around the reference register's clock latency, 40,327 cells, 73 minutes of flow, placed at density 0.56. From `make pnr TOP=ksl_dual_top` in a clean clone at commit 2f5aaf1 on three cores, 72 minutes for the target with the check and gate-level runs. The split-lock and triple layouts come from one plain `make pnr` in a clean clone at commit 3630538, on eight cores, three per build, 84 minutes for the whole target. In that run the dual build, then placed at 0.60, failed its global route (GRT-0232), and commit 2f5aaf1 gives it 0.56 while the other two builds keep 0.60. The commits after 2f5aaf1 change tests, checkers and their file lists, and documents, and no design file or flow setting. Because the record of flow settings covers every file list, a plain `make pnr` at a later commit starts the three runs again | every net routed, no DRC or antenna violation, no negative slack, no capacitance or slew violation, registers within *s* = 0.25 ns of the reference | `make pnr` |
| Layout, split-lock configuration | 45,490 of 45,490 nets, 0 DRC, 0 antenna (67 diodes), setup +0.647 and +5.093 ns, hold +0.211 and +0.106 ns, no capacitance or slew violation (+5.9% and +21.8%), registers from -0.109 to +0.162 ns and -0.042 to +0.080 ns around the reference, 44,658 cells, 65 minutes of flow | the same | `make pnr` |
| Layout, triple build | 46,359 of 46,359 nets, 0 DRC, 0 antenna (64 and then 1 diode), setup +1.045 and +5.261 ns, hold +0.206 and +0.090 ns, no capacitance or slew violation (+5.0% and +20.3%), registers from -0.134 to +0.079 ns and -0.067 to +0.025 ns around the reference, 45,193 cells, 80 minutes of flow | the same | `make pnr` |
| Gate-level checks | on the routed netlists (`6_final.v`) of the same runs, `top_r10_rollback_time` (dual), `split_mode_after_reset` (split-lock) and `triple_smoke` (triple) pass, and reset from X leaves every control output known (dual 1,312 checks, split-lock 1,536 with the strap high and 1,536 with it low, triple 1,792) | | `make pnr` (`make gls`) |
| Protocol models | `ksl_messages` 2,125,254 states in 76 s and `ksl_pipeline` 920,217 states in 168 s, no error; each of the 18 rule variants that must fail stops on its expected counterexample; the whole target took 24 minutes on a loaded machine | under 5 minutes each | `make model` |
| CI time | 64 minutes in one piece from a clean clone with an empty HOME on eight cores, passing, beside two layouts of the dual build that shared the same cores. An earlier run, on eight cores beside one layout, took 63 minutes, of which `make area` took about 2 minutes, `make test` about 49 and `make coverage`, `make mutants` and `make formal` about 12 together. A whole run on two cores was not timed on this version; the last one, of the release 1.0 code, took 92 minutes | half an hour | `.ci/run` |

The cell counts per unit with the hierarchy kept are listed below against
the guide per unit that the area target sets. They are upper bounds,
because constants tied at the top do not cross a unit boundary in that
pass, and they add up to more than the flat total.

| Unit | Cells, dual (`make synth-units`) | Cells, triple (`make synth-units TOP=ksl_triple_top`) | Guide |
|---|---|---|---|
| Alarm network | 4,431 | 4,464 | 4,450 |
| Configuration | 5,737 | 5,754 | 5,800 |
| Shadow state (with the SRAM macro as one cell) | 5,149 | 5,178 | 5,300 |
| Commit gate | 5,908 | 5,743 | 5,000 |
| Compare | 2,946 | | 2,550 |
| Fault collector | 2,273 | 2,388 | 2,250 |
| I/O log | 1,188 | | 1,150 |
| Input fan-out | 1,325 | 1,426 | 1,160 |
| Rollback sequencer | 887 | | 900 |
| Self-test | 631 | 652 | 620 |
| Voter | | 6,255 | 6,300 |
| Input queues | | 1,542 | |
| Restore controller | | 1,134 | |

## Known Issues

Each line below is a missing feature, a missed or unshown target, a failing
test or a weakness, with its reason.

- CI misses the half hour that the requirements aim at: `.ci/run` took 64
  minutes on eight cores shared with layouts and, for the release 1.0 code,
  92 minutes on two.
  Most of it is `make test`, which builds the three configurations with
  coverage, runs the directed lists one test after another and runs two
  campaigns of 10,000 upsets and one of 1,000.
- The split-lock mode costs 2,982 cells (32,394 for the split-lock
  configuration against 29,412 for the dual build, `make synth CONFIG=split`),
  above the plan's guide of 2,200. The difference of two flat runs moves by
  a few hundred cells with small changes in either. The split port alone maps to about 2,400
  cells: its slices and order tracking hold about 880 flops, and eight
  30-bit address compares and the slice multiplexers take most of the rest.
- In the split-lock configuration one majority gate drives the D inputs of
  all three mode registers, and one majority net carries the mode to every
  unit. An upset of one register changes nothing, but a transient on that
  gate at a clock edge would load all three registers. A separate majority
  per register needs a module that synthesis keeps apart, which the flat
  synthesis pass of this flow does not.
- The triple build's gate releases a write once the commit count has
  passed its number, which removed a cycle from the voted write release
  (`triple_store_release`, `triple_rate_stores`). The same rule in the dual
  build let a write leave ahead of an older device read whose error answer
  came late, in the device case of `top_load_err_late`, so the dual build
  keeps waiting for the entry's committed flag. No triple test shows such a
  case, but why the voted build is free of it has not been worked out.
- The split-lock tests' order monitor classifies core 1's addresses with
  the windows in force at the end of a run, which is right only because no
  split test changes a window while core 1 runs. The split port's unit tests
  change windows in mid-traffic.
- A load that takes its access fault without a request is counted by the
  load-error flag of its own number, which is clear because no request has
  that number. This holds only while no younger data request has taken the
  number before the fault, as in an in-order core; the interface
  specification does not state it as a rule of the core contract. That no
  younger request clears the flag of a load that can still trap rests on a
  bound of 12 younger numbers (architecture specification, commit gate),
  which is reasoned, not proved. The gate checker's `a_load_err_span`
  checks in simulation only its consequence, that no number is given on a
  flag that holds an uncommitted error.
- `top_store_release` fails. A store whose own record is followed at once
  by the next record reaches `m_data` with AW and W in *r+7* (core 0's
  store record *r*), one cycle after the write rule of the Latencies
  section of the microarchitecture, max(*t+5*, *c+3*, *m+1*), which gives
  *r+6* with *c* in *r+3* and *m* in *r+4*. This holds for 20 of the 24
  stores behind one to three loads and for the first of two stores whose
  records come back to back. Stores without a record right behind them
  leave in *r+6*. The count passes such a store's own number in *r+5*, the
  cycle of its release decision, and the cycle lost matches the wait for
  the entry's committed flag that the Latencies section removes for the
  voted build only.
- `top_rst_apb_in_reset` fails, and its stimulus is outside the
  specification. The system-side AXI4 subordinates and the APB4 manager
  share `rst_n` with the block, and a transfer presented while `rst_n` is
  low is outside it (design review R26). The test presents an APB setup
  phase during reset, and the configuration checker's `a_access_once` fires
  in the cycle after `rst_n` rises.
- `triple_core_reset_mid_traffic` fails because its case cannot occur for a
  restore that resumes. The restore controller resets the cores only after
  the drain, because the triple build has no I/O log to absorb a response
  that arrives after the reset. Only the escalations of
  `triple_drain_timeout`, `triple_drain_step_timeout`,
  `triple_three_restores`, the two posted-response tests and
  `triple_escalate_sweep` reset the cores with a system transaction owed.
- `split_lock_resume_alarm_escalate` fails before its stimulus starts. The
  split port checker's `a_write_half_once` fires at the model's first rising
  edge, with `rst_n` low from the first evaluation, at the run seed of the
  lists (1 and 2, not 3 or 4). Its disable condition holds `rst_n` low, and
  a run with a time step of its own before that edge fails the same way, so
  the likely cause is the sampled values that Verilator gives the first edge
  from the random start state, not the split port. Every check of the test
  passes, and the same case passes in the dual build
  (`top_resume_alarm_escalate`). The cause was not traced further.
- Core 0's data port refuses a request by a conservative ready where
  registered state cannot place it (interface specification, Port timing).
  Any held read refuses every load, because a load's ID is known only at its
  handshake, so reads during a replay are taken one at a time. A full hold
  buffer refuses loads as well as stores, and a load also needs room in the
  system read queue. A long stream of stores runs at about 0.35 per cycle,
  because each hold-buffer entry lives until its system write response.
- A write that the system neither takes nor answers stalls core 0's data
  port after 126 younger requests, for as long as the system keeps it,
  because sequence numbers are ordered modulo 256. `a_seq_window` checks
  only the hold buffer's head. That uncommitted numbers and committed log
  entries stay within half the sequence range follows from the core
  contract's limit on requests in flight, the shadow state's nine records
  and the log freeing one committed entry per cycle, and is not asserted.
- The gate unit bench expects a fetch to return every write accepted before
  it, which the fetch rule promises only for stores retired before the
  fetch's handshake. `make test` runs the bench at seed 1; it also passed at
  seeds 2 to 6 (`make -C dv/unit unit SEED=n`).
- The core contract check does not see the first cycle of a stand-in that
  is parked by a test, and a test that breaks the contract on purpose must
  name the break, which the run then requires to be flagged.
- Coverage leaves out the upset campaigns. Reachable lines that no test hits
  remain in the shadow state's scrub when it is turned off while a read is
  waiting (both builds), and in the triple build's write-burst sink, the
  restore controller's escalation during the core reset, its escalation or
  restart in the finish step, and an alarm loopback that waits for its
  leaf.
- The formal proofs each follow one tracked request, with no fetches, one
  write and one read at the tracked address, no reset in mid-traffic, and
  the I/O log's replay rules assumed in the gate proof rather than the two
  units proved together. The gate proof also assumes that the system
  answers a held access before a quarter of the sequence range of younger
  requests is accepted, that a load retires only with its data, that a load
  and a store are never first presented in the same cycle, that an
  incomplete store is never committed and that the committed count moves by
  at most one per cycle. The load-error properties are proved at the
  reduced size only, because the full-size harness allows more numbers in
  flight than the flags distinguish. The full-size gate task runs to depth
  8, which its induction needs. The sequence window and the drain of a
  committed held read are therefore checked only by `a_seq_window` and
  `a_drain_reads_closed` in simulation and by the unit tests
  `gate_seq_window` and `gate_committed_held_read`.
- The protocol models leave out the sequence window, because showing its
  wrap needs more than 127 younger requests. The pipeline model's progress
  property asks that every state can reach the end of its program or a rise
  of its progress measure, so it does not exclude a system or core that
  never answers. At three log entries no log index is reused, so the
  invariant that every answered log entry holds its own read's answer has
  no variant that breaks it. The message model presents no W before its AW
  and retires no load before its data, so the drain of a committed held
  read is modelled only in the pipeline model.
- Rows 18 and 24 of the mutant table are waived as equivalent by
  inspection (no proof of row 24 completed). Rows 27 and 39 are proved
  equivalent by Yosys `sat` miters, not by eqy or mcy. The draw over the
  lines changed in the earlier version placed no row in the triple build's
  input queues, and the I/O log was left out of it while its depth changed.
  Rows 47, 49, 61 and 62 are proved by Yosys `equiv_induct`, which shows
  that the two copies stay equal once they are equal. That they start equal
  rests on both copies having the same power-up state, which the script
  states but does not check. Row 63 (the reset value of a log entry's kind)
  is proved equal only at the outputs that the log defines: while no replay
  runs, its `rq_done_o` and `rq_match_o` differ, and no consumer reads them
  then. The split-mode registers carry no row, because only the top-level
  split-lock tests reach them and the mutant runs use unit tests.
- The self-test flips only bit 0 of each compared field, so a compare bit
  stuck at equal above bit 0 stays latent. Walking the bit through every
  field would cost about 1,000 cells, which the area target does not allow.
- The self-test's instruction-channel wait test forces the compare's (the
  voter's) idle flag, because the stand-ins cannot fetch without a gap.
- A loopback check can time out while INJ_ALARM is written in every second
  cycle for more than 320 cycles, because injections take the leaf's test
  line first. A new loopback request while an older test packet is still in
  its leaf, which follows only a timed-out check, delivers that packet as an
  alarm.
- The all-alarms latency is measured only with the collector acknowledging
  every cycle, which it does after reset.
- The triple build's restore controller repeats the rollback sequencer's
  restore port, window and step logic. As a shared module the restore port
  took the sequencer to 941 cells against its budget of 930, so each unit
  keeps its own.
- A stand-in that has diverged after its upset drops responses to accesses
  it never made, so the campaigns do not check what a diverged core does
  with them. The restore replaces its state.
- `triple_late_device_read` depends on the stand-ins' timing to the cycle
  to reach its case, and the `msip_read` case of `top_irq_at_mismatch` runs
  with the stand-ins' per-instruction delays off to reach it.
- The stand-ins take an interrupt only where Spike takes one, so a pending
  line that is disabled cannot be shown to stay untaken, and vectored `mtvec`
  is not exercised.
- The upsets of the campaigns are flips of stand-in state (registers, pc,
  request and retire fields), not of the flops of a real core.
- The data port answers strictly in acceptance order, so a slow device read
  delays younger reads of other IDs. Stores wait until every older memory
  instruction has committed, which lengthens store latency.
- The layout check compares the exceptions of `syn/ksl.sdc` and of the
  final constraints by count, not by their objects (both hold none today),
  and compares clock latencies at the report's 1 ps resolution.
  `make pnr-check` reads any run folder it is given and does not compare
  the record of flow settings that `make pnr` keeps, and that record names
  the flow and PDK folders without their contents. Clock-gate pins are
  outside the clock spread, which covers flops and the SRAM, as the port
  delays are defined. The skew allowance of 0.25 ns is the project's own
  figure, raised from 0.15 ns when routed trees spread to 0.22 ns.
- The gate-level checks of `make gls` run one test per build. Tests that
  read the collector probe or bind test-only faults cannot run on a
  netlist, which keeps the default reset and NMI vectors (the RTL tests set
  others), so a netlist test that takes an NMI or rolls back before the
  first commit would diverge. The Icarus run has no delays and clocks the
  registers behind the clock tree's buffers one level after another, so it
  checks only that reset leaves every control output known, and it skips
  the last, lock and `pslverr` outputs. The netlist model uses a
  behavioural model of `sg13g2_lgcp_1`, because Yosys does not read that
  cell's Liberty state table.
