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

This version is not released: release 1.0 waits for `make pnr` to close on
both builds (see Known Issues).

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
- registered port timing: no output depends combinationally on an input
  port, so each port keeps its whole share of the clock period.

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

The figures below were measured on the RTL as delivered, except where a row
says otherwise. Each names the make target that measured it.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Detection latency, dual build | 2 cycles after the trailing core presents the difference, worst over the directed tests, the random tests and the upset campaign | within 4 cycles | `make test` (top-level tests, `top_random`, `top_upset_campaign`) |
| Rollback time, dual build | 137 cycles worst over the directed tests (`top_r6_store_commit`, device writes answered after 32 cycles); 56 cycles over the random tests; 75 over the upset campaign | under 200 cycles | `make test` |
| Recovery rate, dual build | 10,000 single-bit upsets into core 0's stand-in on fixed seeds, self-test on for half of them: 9,295 changed a compared output and all 9,295 recovered by one rollback with memory image and device traffic equal to the fault-free run (100.00%) | at least 99% | `make test` (`top_upset_campaign`) |
| All alarms at once | 132 cycles from the pins changing to the collector accepting the last of 128, with heartbeats and a loopback in flight and the collector acknowledging every cycle; the design bound is 154 cycles plus one per stalled acknowledge | within 160 cycles | `make test` (`top_alarm_all_latency`) |
| Disagreement report, triple build | 2 cycles after the trailing core presents the difference, worst over the directed tests and the upset campaign | within 4 cycles | `make test` (`test-triple`, `triple_upset_campaign`) |
| Restore time, triple build | 155 cycles worst over the directed tests (`triple_core_reset_mid_traffic`, memory writes answered after 80 cycles), 142 over the upset campaign, from the disagreement to the resume | under 200 cycles | `make test` (`test-triple`, `triple_upset_campaign`) |
| Recovery rate, triple build | 10,000 single-bit upsets into core 0's stand-in on fixed seeds: 9,423 changed a voted output and all 9,423 were masked and restored with memory image and device traffic equal to the fault-free run (100.00%) | at least 99% | `make test` (`triple_upset_campaign`) |
| Occupancy reached | hold buffer 4 of 4, I/O log 5 of 8, four data requests and four fetch bursts outstanding in the stand-ins, 4 records after a fetch beat | | `make test` |
| Tests | 286 passed, 4 failed (`top_model_log_full`, `top_fb_throttle_bound`, `top_rst_apb_in_reset` and `triple_core_reset_mid_traffic`, listed below), from a clean clone by `.ci/run` | | `make test` |
| Coverage, dual build | 99.2% of lines (1,707 of 1,720), 97.8% of branches (672 of 687) | 90% of lines and of branches | `make coverage` |
| Coverage, triple build | 97.8% of lines (1,614 of 1,651), 97.1% of branches (658 of 678) | 90% of lines and of branches | `make coverage` |
| Cover points | 56 of 56 hit | every point of the test plan | `make coverage` |
| Mutants | 33 rows: 30 killed, 3 survived (rows 18 and 24 waived as equivalent by inspection, row 27 proved equivalent by `dv/mutants/proofs/voter_encoder.sh`, which each run repeats) | | `make mutants` |
| Formal | the gate's release rule and the log's single replay are proved unbounded by k-induction, each at reduced sizes and at full size (gate 16 s reduced and 54 s full, log 3 s reduced and 22 s full, each with a cover task) | | `make formal` |
| Area, dual build | 31,066 standard cells and 1 SRAM macro (`RM_IHPSG13_1P_64x64_c2_bm_bist`) | under 30,000 cells and one macro | `make synth` |
| Area, triple build | 34,510 standard cells and 1 SRAM macro | under 38,000 cells and one macro | `make synth TOP=ksl_triple_top` |
| Timing, synthesis | worst setup slack +1.31 ns (dual) and +1.46 ns (triple) at 10.417 ns, slow corner (1.08 V, 125 C), before placement, no wire load, ideal clock | 96 MHz | `make synth` |
| Input-to-output paths | none in either build: no output port depends combinationally on an input port | none | `make synth` (`syn/io_paths.tcl`) |
| Alarm network paths | leaf pending bit to a level-3 register 5.35 ns (slack +4.85 ns), leaf valid up and acknowledge down 3.59 ns (slack +6.62 ns), collector acknowledge to a leaf 2.42 ns (slack +7.80 ns), OpenSTA path queries on an earlier netlist of `make synth` at the slow corner; the alarm network has not changed since | 96 MHz | `make synth` |
| Layout | not closed. Detailed routing of both builds had not finished when these figures were taken (dual: 50,732 violations after the first pass; triple: in its first pass). After global routing, with no overflow, the dual build has a worst setup slack of -0.59 ns (slow corner) and a worst hold slack of -0.31 ns (fast corner), and the triple build -0.73 ns setup (slow) and +0.06 ns hold (fast). Layout cells 47,360 (dual) and 54,680 (triple), of which 8,177 and 8,739 are tie cells and 5,486 and 8,326 hold buffers. These runs used the RTL before the gate's sequence window and held-read drain, which add about 76 cells to the gate | every net routed, no DRC violation, no negative slack at either corner | `make pnr`, `make pnr-check` |
| Gate-level checks | the netlists after global routing pass `top_r10_rollback_time` (dual) and `triple_smoke` (triple), and leave reset from X with every control output known (1,312 and 1,792 checks); `make pnr-check` fails on both builds, because routing had not finished | | `make gls` |
| Protocol models | `ksl_messages` 2,542,969 states in 46 s and `ksl_pipeline` 521,615 states in 43 s, no error; the nine rule variants that must fail each stop on their counterexample | under 5 minutes each | `make model` |

The cell counts per unit with the hierarchy kept are listed below against
the binding budgets. They are upper bounds, because constants tied at the
top do not cross a unit boundary in that pass, and they add up to more than
the flat total.

| Unit | Cells, dual (`make synth`) | Cells, triple (`make synth TOP=ksl_triple_top`) | Budget |
|---|---|---|---|
| Alarm network | 4,447 | 4,474 | 4,500 |
| Configuration | 5,831 | 6,051 | 6,300 |
| Shadow state (with the SRAM macro as one cell) | 6,006 | 6,038 | 5,500 |
| Commit gate | 5,315 | 5,323 | 5,100 |
| Compare | 2,593 | | 2,650 |
| Fault collector | 2,288 | 2,426 | 2,400 |
| I/O log | 1,554 | | 1,300 |
| Input fan-out | 1,222 | 1,236 | 1,160 |
| Rollback sequencer | 910 | | 930 |
| Self-test | 621 | 622 | 700 |
| Voter | | 6,255 | 6,300 |
| Input queues | | 1,485 | |
| Restore controller | | 1,132 | |

`.ci/run` took 67 minutes from a clean clone with an empty HOME, pinned
to two cores while two layout runs used the other six: 46 minutes of test,
18 of mutants, 2 of formal, and under a minute each for the installs, lint,
elab and coverage. The upset campaigns, which run on the coverage models,
are most of the test step.

## Known Issues

Each line below is a missing feature, a missed or unshown target, a failing
test or a weakness, with its reason.

- The dual build misses its area target: 31,066 cells against 30,000
  (`make synth`). The lowest count measured was 30,818, before the gate's
  sequence window. The units over their budgets are the shadow state
  (6,006 against 5,500), the I/O log (1,554 against 1,300), the commit gate
  (5,315 against 5,100) and the input fan-out (1,222 against 1,160). The
  shadow state writes the SRAM from the head of its record queue, and what
  remains over budget is mostly that queue of 9 records of 109 bits with
  read ports for the seal point and the head. Splitting a record with a
  register and a CSR write into two entries would need twice the entries
  behind the watermark, so narrower entries do not pay. The log holds 8
  entries of 82 bits in flops, whose payload and replay read multiplexer
  alone come to about 900 cells, so its budget needs the payload in a RAM
  macro. The gate grew with the registered data-port readies, the sequence
  window and the drain of committed held reads, and the fan-out with the
  64-bit register on `irq_i` that keeps interrupts off any input-to-output
  path. Per-unit counts move by up to 148 cells with unrelated changes
  elsewhere (the fault collector measured 2,287 to 2,435 cells with its own
  RTL unchanged), so the compare and the collector are within their
  budgets by less than that movement. The triple build meets its target,
  but its gate, shadow state, fan-out and fault collector are above their
  budgets.
- `make pnr` does not close, after four attempts per build, so this
  version is not released. The best figures, after global routing, are
  given in Measured Results. Setup fails on inputs whose deep cones carry
  hold padding (the retire inputs into the compare and the voter, the halt
  acknowledge into the restore controller's timer), on the APB read path
  from the registered address to `s_apb_prdata`, and on the SRAM read into
  the ECC decode. Hold fails where one input feeds both short and long
  paths (`c1_retire_valid_i`). Registering the retire and halt inputs
  before the compare, the voter and the restore controller, registering
  PRDATA and registering the SRAM read before the decode would remove these
  paths. Detailed routing of both builds took longer than a run allows and
  did not finish, so no DRC or unrouted-net figure exists.
- Every input is padded for hold, because the SDC's minimum input delay of
  0 ns meets a clock insertion delay of 1.5 to 1.8 ns at the slow corner.
  The padding takes 5,486 hold buffers in the dual build and 8,326 in the
  triple build.
- The layout flow leaves out antenna repair, global routing's own
  pin-access pass and the timing repair after global routing, so that both
  builds route in the time of a run. Antenna violations are not counted.
- Each flop's asynchronous reset pin in the layout is tied off by a tie cell
  of its own, because SG13G2 has no flop without a reset pin. There are
  8,177 tie cells in the dual build and 8,739 in the triple build.
- The gate-level checks ran on the netlists after global routing, because
  routing did not finish, and run one test per build. Tests that read the collector
  probe or bind test-only faults cannot run on a netlist, which keeps the
  default NMI and reset vectors. The netlist model uses a behavioural model
  of `sg13g2_lgcp_1`, because Yosys does not read that cell's Liberty state
  table.
- `top_model_log_full` fails. The I/O log reaches 5 of its 8 entries at the
  top level, because the stand-ins retire a device load only after its
  answer, and a core that keeps the contract holds at most 6.
- `top_fb_throttle_bound` fails because its case is not reached. Since the
  shadow state writes its SRAM from the head of the record queue, no
  configuration tried brings both cores to the fetch-ahead bound with core
  0's fetch waiting while instruction beats are withheld.
- `top_rst_apb_in_reset` fails. An APB read of ID whose setup phase falls
  while `rst_n` is low completes with ID after reset, but the configuration
  checker's `a_access_once` fires in the cycle after `rst_n` rises. The
  reset section of the specification requires every manager to be reset by
  `rst_n`, so the stimulus may lie outside the specification. This has not
  been decided.
- `triple_core_reset_mid_traffic` fails because its case is not reached. A
  restore that resumes drains the system side before it resets the cores,
  so no test shows such a reset with a system transaction outstanding. The
  triple build's cover point for it is reached only by the escalations of
  `triple_drain_timeout` and `triple_three_restores`.
- No test presents a transfer while a rollback holds a core in reset, or a
  data request in the first cycle after a resume.
- The I/O log's 8 entries hold the derived bound of 6 with two to spare.
  Each trap entry beyond the second that core 0 retires back to back with
  logged accesses adds one entry, and past the depth a release waits and
  `a_depth_bound` fires.
- Core 0's data port accepts a load at the earliest one cycle after it is
  presented, and a store one cycle after both AW and W are presented, so
  back-to-back loads are taken at most every second cycle. This is the cost
  of readies that depend on no input of the same cycle. A handshake on the
  first clock edge that samples `rst_n` low is discarded by the reset, so
  every manager must share `rst_n`.
- A write that the system neither takes nor answers stalls core 0's data
  port after 126 younger requests, for as long as the system keeps it,
  because sequence numbers are ordered modulo 256. `a_seq_window` checks
  only the hold buffer's head. That uncommitted numbers and committed log
  entries stay within half the sequence range follows from the core
  contract's limit on requests in flight, the shadow state's nine records
  and the log freeing one committed entry per cycle, and is not asserted.
- The stand-ins retire a load only after its data, so a load committed
  while its read is still held is reached only in the gate unit test
  `gate_committed_held_read`.
- The gate unit bench expects a fetch to return every write accepted before
  it, which the fetch rule promises only for stores retired before the
  fetch's handshake. It passed at seeds 1 to 6.
- The gate checker's write-agreement assertions (`a_agree_write_aw`,
  `a_agree_write_w`) model the dual build's compare timing and are checked
  in the dual build only. In the triple build the testbench checks that
  every system AW and W carries the address, size, data and strobes of the
  oldest write taken from its own two-of-three vote of the stand-ins. No
  bound assertion states it.
- The contract check's port rules (shapes, strobes, four requests per port,
  response readies, halt record and halted behaviour) run in the triple
  harness only, and the dual harness keeps its own narrower checks. A copy
  is not checked after an upset reaches its outputs, even after its
  restore. A dropped halt acknowledge is not flagged, and the first cycle
  after a core reset is not checked for the readies.
- Eight cover points are reached only in unit tests: an illegal write,
  reaction code 0, log full, the drain and halt time-outs, escalation
  causes 2 and 3 and a failing ECC detection check.
- Coverage leaves out the upset campaigns. Reachable lines that no test hits
  remain in the gate's write-burst sink, the sequencer's restart while
  draining, the restore controller's escalation paths and the triple build's
  configuration registers.
- The formal proofs each follow one tracked request, with no fetches, one
  write and one read at the tracked address, no reset in mid-traffic, and
  the I/O log's replay rules assumed in the gate proof rather than the two
  units proved together. The gate proof also assumes that the system
  answers a held access before a quarter of the sequence range of younger
  requests is accepted, and that a load retires only with its data. The
  sequence window and the drain of a committed held read are therefore
  checked only by `a_seq_window` and `a_drain_reads_closed` in simulation
  and by the unit tests `gate_seq_window` and `gate_committed_held_read`.
- The protocol models of `make model` pass, but they were not updated for
  the seal point, the fetch rule that waits only for checked stores, or the
  sequence window.
- The mutant table holds 33 rows, because rows are only added and leave
  only when their line is gone: two rows of the shadow state's write queue
  and the row of the gate's old data-port read-ready line left it, and one
  shadow row was drawn. No row lies in `ksl_alarm_leaf.v`, the registered
  port paths or the gate's sequence window, and the newer gate,
  configuration and collector tests are in no row's test list. Rows 18 and
  24 are waived as equivalent by inspection (no proof of row 24 completed),
  and row 27 is proved equivalent.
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
- `top_model_store_after_load` and `triple_late_device_read` depend on the
  stand-ins' timing to the cycle to reach their case, and the `msip_read`
  case of `top_irq_at_mismatch` runs with the stand-ins' per-instruction
  delays off to reach it.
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
