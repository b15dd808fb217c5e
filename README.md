# Kaslo-DCLS

Kaslo-DCLS is a lockstep and rollback safety subsystem for a pair of RV32IMC
microcontroller cores, written in Verilog-2005 for IHP SG13G2 at 96 MHz. The
trailing core runs two cycles behind the leading one, every core output is
compared, writes and device reads are held until both copies agree, and a
divergence rolls both cores back to the last committed instruction. A
128-input alarm network and every internal fault source feed a fault
collector, which takes a configured reaction per source and drives a
dual-rail fail-safe pin pair. A second build runs three cores with a
two-of-three voter in place of the compare and the rollback.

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
- an alarm network of 128 leaves with synchronizers and 43 four-input
  routers with valid/ack links and round-robin arbitration, in which levels 1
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
  and compared every cycle, and software error injection.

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
- input queues that give readies to core 0 ahead of the voted request, so
  that every request reaches the system from the voted stream;
- a restore controller that halts, resets and restores all three cores from
  the shadow state at the next quiesce point.

The specification is in `doc/interface.rst` (ports, core contract, codes,
register map, concurrent requests, reset), the microarchitecture, formal
proofs and test plan in `doc/architecture.rst`, and the design review in
`doc/design_review.rst`. Software sees the block through
`sw/include/ksl_regs.h`.

## Running

The test command, which CI runs from a clean clone, is:

```
make lint elab test coverage mutants formal
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, with and without the bound checkers. Waivers are in `rtl/lint/ksl_waivers.vlt`, each with its reason. |
| `make elab` | Yosys reads each build and fails on a latch, a combinational loop, or an undriven or multiply driven net. |
| `make test` | Unit tests (`dv/unit`), directed top-level tests of both builds (`dv/tb`), the reference model's self-check, random tests and the two upset campaigns (`dv/model`), through `scripts/run_tests.sh`, on models built with coverage. Tests in `dv/known_failures.txt` are reported and do not fail the run. |
| `make coverage` | Line and branch coverage of each build's design files from the unit, directed and random runs of `make test` (the upset campaigns are not counted), against 90% of each, and the cover points of the test plan. Exclusions are in `dv/coverage_exclusions.txt`, each with its reason. |
| `make mutants` | The deliberate one-line faults of `dv/mutants/table.csv`, each applied to a copy of `rtl/` and run against its unit tests. |
| `make formal` | SymbiYosys proofs of the gate's release rule and the log's single replay (`formal/`), by k-induction at reduced and at full sizes. |
| `make model` | The two Murphi models in `model/` with rumur, outside CI. |
| `make synth` | Yosys against the SG13G2 slow corner, then OpenSTA at 10.417 ns, for `TOP=ksl_dual_top` (default) or `TOP=ksl_triple_top`. Needs `PDK_ROOT`. |
| `make pnr` | The OpenROAD flow (`$FLOW_HOME`, platform `ihp-sg13g2`) on the whole build named by `TOP`, from `syn/config.mk` and `syn/ksl.sdc`, at the slow and fast corners, in `PNR_HOME` (a folder beside the clone by default), outside CI. `make pnr-check` then reads the flow's reports with `scripts/check_pnr.py` and fails on a missing or unparsed figure, an unrouted net, a router DRC violation or a negative slack. |
| `make gls` | The netlist of `make pnr` in one top-level test of the Verilator harness, and in Icarus from unknown values through reset, checking that every control output is known (`dv/gls/`). |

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

The figures below were measured on the RTL as delivered. Each names the make
target that measured it.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Detection latency, dual build | 2 cycles after the trailing core presents the difference, worst over the directed tests, the random tests and the upset campaign | within 4 cycles | `make test` (top-level tests, `top_random`, `top_upset_campaign`) |
| Rollback time, dual build | 138 cycles worst over the directed tests (`top_r6_store_commit`, device writes answered after 32 cycles); 56 cycles over the random tests; 81 over the upset campaign | under 200 cycles | `make test` |
| Recovery rate, dual build | 10,000 single-bit upsets into core 0's stand-in on fixed seeds, self-test on for half of them: 8,815 changed a compared output and 8,801 recovered by one rollback with memory image and device traffic equal to the fault-free run (99.84%). The other 14 hang (see Known Issues) | at least 99% | `make test` (`top_upset_campaign`) |
| All alarms at once | 132 cycles from the pins changing to the collector accepting the last of 128, with heartbeats and a loopback in flight and the collector acknowledging every cycle; the design bound is 154 cycles plus one per stalled acknowledge | within 160 cycles | `make test` (`top_alarm_all_latency`) |
| Disagreement report, triple build | 2 cycles after the trailing core presents the difference, worst over the directed tests and the upset campaign | within 4 cycles | `make test` (`test-triple`, `triple_upset_campaign`) |
| Restore time, triple build | 121 cycles worst over the directed tests, 129 over the upset campaign, from the disagreement to the resume | under 200 cycles | `make test` (`test-triple`, `triple_upset_campaign`) |
| Recovery rate, triple build | 10,000 single-bit upsets into core 0's stand-in on fixed seeds: 9,365 changed a voted output and all 9,365 were masked and restored with memory image and device traffic equal to the fault-free run (100.00%) | at least 99% | `make test` (`triple_upset_campaign`) |
| Occupancy reached | hold buffer 4 of 4, I/O log 5 of 10, four data requests and four fetch bursts outstanding in the stand-ins, 4 records after a fetch beat | | `make test` |
| Tests | 268 passed, 1 failed (`top_model_log_full`, listed below): the unit, dual-build and model steps from a clean clone, and the three triple-build steps rerun after the gate checker's write-agreement assertions were limited to the dual build | | `make test` |
| Coverage, dual build | 98.8% of lines (1,848 of 1,871), 97.6% of branches (743 of 761) | 90% of lines and of branches | `make coverage` |
| Coverage, triple build | 97.0% of lines (1,741 of 1,795), 96.5% of branches (725 of 751) | 90% of lines and of branches | `make coverage` |
| Cover points | 55 of 60 hit; the 5 missed are listed below | every point of the test plan | `make coverage` |
| Mutants | 35 rows: 32 killed, 3 survived (rows 20 and 27 waived as equivalent by inspection, row 30 proved equivalent by `dv/mutants/proofs/voter_encoder.sh`, which each run repeats) | | `make mutants` |
| Formal | the gate's release rule and the log's single replay are proved unbounded by k-induction, each at reduced sizes and at full size (gate 21 s reduced and 147 s full, log 4 s reduced and 105 s full, each with a cover task) | | `make formal` |
| Area, dual build | 32,446 standard cells and 1 SRAM macro (`RM_IHPSG13_1P_64x64_c2_bm_bist`) | under 30,000 cells and one macro | `make synth` |
| Area, triple build | 35,150 standard cells and 1 SRAM macro | under 38,000 cells and one macro | `make synth TOP=ksl_triple_top` |
| Timing, synthesis | worst setup slack +1.86 ns (dual) and +1.26 ns (triple) at 10.417 ns, slow corner (1.08 V, 125 C), before placement, no wire load, ideal clock | 96 MHz | `make synth` |
| Alarm network paths | leaf pending bit to a level-3 register 5.35 ns (slack +4.85 ns), leaf valid up and acknowledge down 3.59 ns (slack +6.62 ns), collector acknowledge to a leaf 2.42 ns (slack +7.80 ns), OpenSTA path queries on the netlist of `make synth` at the slow corner | 96 MHz | `make synth` |
| Layout | not closed: after global routing the dual build has a worst setup slack of -0.10 ns and a worst hold slack of -1.19 ns at the slow corner (hold -0.72 ns at the fast corner); on the RTL before the area work; detailed routing and the triple build's layout had not finished | every net routed, no DRC violation, no negative slack at either corner | `make pnr` |
| Gate-level checks | the dual netlist after clock-tree synthesis passes `top_r10_rollback_time` and leaves reset from X with every control output known (1,312 checks); the triple netlist passes `triple_smoke` and the reset check (1,792 checks) | | `make gls` |
| Protocol models | `ksl_messages` 2,542,969 states in 62 s and `ksl_pipeline` 521,615 states in 53 s, no error; the nine rule variants that must fail each stop on their counterexample (not rerun since the area work) | under 5 minutes each | `make model` |

The cell counts per unit with the hierarchy kept are listed below against
the binding budgets. They are upper bounds, because constants tied at the
top do not cross a unit boundary in that pass, and they add up to more than
the flat total.

| Unit | Cells, dual (`make synth`) | Cells, triple (`make synth TOP=ksl_triple_top`) | Budget |
|---|---|---|---|
| Alarm network | 4,451 | 4,474 | 4,500 |
| Configuration | 5,890 | 5,918 | 6,300 |
| Shadow state (with the SRAM macro as one cell) | 7,060 | 7,000 | 5,500 |
| Commit gate | 5,182 | 5,177 | 5,100 |
| Compare | 2,751 | | 2,650 |
| Fault collector | 2,423 | 2,505 | 2,400 |
| I/O log | 2,256 | | 1,300 |
| Input fan-out | 1,158 | 1,172 | 1,160 |
| Rollback sequencer | 924 | | 930 |
| Self-test | 621 | 628 | 700 |
| Voter | | 6,255 | 6,300 |
| Input queues | | 1,484 | |
| Restore controller | | 1,132 | |

`.ci/run` was not timed in one piece. From a clean clone, its lint, elab and
test steps took 38 minutes on eight cores while a layout run used four of
them, and `make mutants` (6 minutes), `make formal` (5 minutes) and
`make coverage` (1 minute) were run apart. Its time on two cores has not been
measured. The upset campaigns, which run on the coverage models at about 1.7
times the CPU time of plain models, are most of the test step.

## Known Issues

Each line below is a missing feature, a missed or unshown target, a failing
test or a weakness, with its reason.

- The dual build misses its area target: 32,446 cells against 30,000
  (`make synth`). The units over their budgets are the shadow state (7,060
  against 5,500), the I/O log (2,256 against 1,300), the commit gate (5,182
  against 5,100), the compare (2,751 against 2,650) and the fault collector
  (2,423 against 2,400). The shadow state's record queue holds 9 records
  from the fetch-ahead rule and has a second read port for the seal point.
  Its next lever is to write the SRAM straight from the head of the record
  queue and drop the four-entry write queue, with narrower entries. The
  log's 10 entries come from a count whose first two terms overlap. A
  tighter count of the entries that a conforming core can hold, about 8, is
  the log's next lever. The collector reads the alarm's sticky bit through
  a 128-way selection for the sticky-rise rule. Per-unit counts move by up
  to 65 cells with unrelated changes elsewhere. The triple build meets its
  target, but its fault collector (2,505) and fan-out (1,172 against 1,160)
  are also above their budgets.
- 14 of the 8,815 effective upsets of the dual campaign, all in program
  `camp_101`, end in a hang without fail-safe after one rollback. Both cores
  stand at the same record at their fetch-ahead bound, and core 0 presents
  an instruction read that the commit gate never accepts: ARREADY on the
  gate's instruction port stays low while the system side is idle, and the
  shadow state holds one record below its throttle mark. The gate's fetch
  accounting after the rollback is therefore the suspect. The cause has not
  been found. `ksl_top_upset_campaign --only=948` reproduces one. With
  `RETIRE_AHEAD` at 8 in the design and the stand-ins, three of these
  upsets recovered.
- `make pnr` has not closed timing or finished routing. Every failing path
  starts at an input that also drives an output combinationally
  (`s_cN_data_arready` from `s_cN_data_awvalid` and `s_cN_data_wvalid`,
  `s_apb_prdata` from `s_apb_paddr`, several readies from `rst_n`,
  `cN_irq_o` from `irq_i`), which the hold repair cannot pad. AXI forbids a
  combinational path between an interface's inputs and outputs, so the
  data-port ARREADY must be registered. Inputs have a minimum delay of 0 ns
  against a clock insertion delay of about 1.8 ns, so every input is padded
  with hold buffers (about 5,700 in the dual build). The triple build's
  second layout failed global routing on congestion, and a third at 40%
  utilisation had not finished. The dual layout's figures are those of the
  RTL before the area work of the alarm network, the configuration, the
  shadow state and the I/O log.
- Each flop's asynchronous reset pin in the layout is tied off by a tie cell
  of its own, which adds about 9,000 cells per build to the layout count.
- The gate-level test is one test per build, on the netlist after clock-tree
  synthesis. Tests that read the collector probe or bind test-only faults
  cannot run on a netlist, which keeps the default NMI and reset vectors.
  The netlist model uses a behavioural model of `sg13g2_lgcp_1`, because
  Yosys does not read that cell's Liberty state table.
- `top_model_log_full` fails. The I/O log reaches 5 of its 10 entries at the
  top level, because the stand-ins retire a device load only after its
  answer and the derived depth counts overlapping terms.
- The gate checker's write-agreement assertions (`a_agree_write_aw`,
  `a_agree_write_w`) model the dual build's compare timing and are checked
  in the dual build only. In the triple build the gate sees the voted
  stream with its compare inputs tied high, and no assertion of its own
  states that a released write was voted.
- Five cover points of the triple build are not reached: a core reset with a
  system transaction outstanding, the drain and halt time-outs, and
  escalation causes 2 and 3 of the restore controller. Eight further points
  are reached only in unit tests: an illegal write, reaction code 0, log
  full, the drain and halt time-outs, escalation causes 2 and 3 and a
  failing ECC detection check.
- Coverage leaves out the upset campaigns. Reachable lines that no test hits
  remain in the gate's write-burst sink, the sequencer's restart while
  draining, the restore controller's escalation paths and the triple build's
  configuration registers.
- The formal proofs each follow one tracked request, with no fetches, one
  write and one read at the tracked address, no reset in mid-traffic, and
  the I/O log's replay rules assumed in the gate proof rather than the two
  units proved together.
- The gate orders sequence numbers modulo 256, so a held access keeps its
  order only while fewer than 128 younger requests are accepted. A committed
  write that the system neither takes nor answers in that time would count
  as uncommitted again and could be discarded by the next freeze. This was
  found by reasoning from an induction counterexample and has not been
  reproduced in simulation.
- A held read that the commit count has already passed, which a core outside
  the contract can cause, is marked answered when it is released in the
  cycle that a settled freeze discards entries. Its system response is then
  dropped and the drain can finish with the read outstanding.
- The I/O log bound counts one trap entry's wait for its vector. Trap entries
  that core 0 retires back to back with logged accesses add one entry each.
- The mutant table holds 35 rows, because rows are only added and the shares
  moved when the alarm unit grew to three files. The shadow state, the log
  and the gate already held their shares, so their rewritten lines got no
  new rows, and no row lies in `ksl_alarm_leaf.v`. Rows 20 and 27 are waived
  as equivalent by inspection (no proof of row 27 completed), row 30 is
  proved equivalent, and rows 9, 14 and 21 are killed only by bound
  assertions. The new configuration and collector tests are in no row.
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
- The triple harness does not run the core contract check, which the dual
  harness runs on both stand-ins. The stand-ins keep the contract in both
  builds.
- A stand-in that has diverged after its upset drops responses to accesses
  it never made, so the campaigns do not check what a diverged core does
  with them. The restore replaces its state.
- `top_model_store_after_load` and `triple_late_device_read` depend on the
  stand-ins' timing to the cycle to reach their case.
- The held fetch's class flags and its answer beat counter in the commit gate
  carry no reset, because each is loaded before it is read.
- The stand-ins take an interrupt only where Spike takes one, so a pending
  line that is disabled cannot be shown to stay untaken, and vectored `mtvec`
  is not exercised.
- The upsets of the campaigns are flips of stand-in state (registers, pc,
  request and retire fields), not of the flops of a real core.
- The data port answers strictly in acceptance order, so a slow device read
  delays younger reads of other IDs. Stores wait until every older memory
  instruction has committed, which lengthens store latency. In the triple
  build the input queues accept about two data requests in four cycles.
- The protocol models of `make model` were not rerun after the commit point
  moved to the seal.
