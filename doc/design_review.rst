..
   ============================================================================
   design_review.rst : faults found in the plan and their cover
   ============================================================================

==========================
Kaslo-DCLS Design Review
==========================

.. sectnum::

Findings
========

The plan of record was reviewed before design work by reviewers who had only
the requirements and the plan, which gave the rows R1 to R11. The area
redesign was reviewed once more and gave R18 to R22, and the port-rate round
gave R26 to R29. The plan was read again later for the cases R12 to R17. The
rows M1 to M7 come from the protocol models of ``make model`` and from
working the errored-load case through the rules. The rows A1 to A3 come from
working the alarm network's cases through the plan, the rows S1 to S3 from
working the self-test's, and the rows T1 to T4 from the triple build's
directed tests, random tests and upset campaign. The row R23 comes from a
hang of the dual upset campaign. The row R24 comes from an induction
counterexample of the gate proof, and R25 from working the discard rule
through a load that retires before its data. The row L1 comes from a
top-level test of a load that faults without a request. The split-lock mode
of the plan was reviewed once in the same way, which gave R30 to R35. Each finding below was worked
through the plan with a concrete case, and the plan now carries the fix.

The last column names the test or run that exercises the failing case. Only
the rule variants of ``make model`` are run with a fix taken out, so for the
other rows a failure without the fix follows from the test's checks but is
not shown by a run. A test listed in ``dv/known_failures.txt`` is marked as
failing in its row, and the reason is given there and in the known issues
of the README.

The findings are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A normal store to slow memory, then a doorbell store to a device. The
       posted OKAY lets the core's fence finish, and the doorbell is released
       before the memory write completes, so the device reads stale data.
       Two writes to one address with different IDs can also pass each other.
     - high
     - Device reads and writes wait for the system write response of every
       older write. All system writes use AWID 0.
     - ``top_r1_doorbell``
   * - R2
     - Scrub reads x10, a commit writes a new x10, and scrub writes the old
       value back with valid ECC, so a later rollback restores a stale
       register. Scrub also finds the self-test's planted double error.
     - high
     - Write back only corrected words, cancel the write-back on a head
       write to the same word, and skip the self-test words.
     - ``shadow_r2_scrub_race``, ``shadow_r2_scrub_test_words``
   * - R3
     - A loopback is pending at leaf 37 when alarm 37 rises, so the alarm is
       dropped or merged, and a level alarm held high makes the loopback
       fail forever.
     - high
     - The loopback replaces one synchronizer sample with the inverse of the
       synchronized level, so a held pin still gives the test edge. The
       network follows the tested leaf and sends a pin edge during the test
       as an alarm of its own (R21).
     - ``top_selftest_alarm_and_loopback`` (pin held high through a round),
       ``top_alarm_lb_rise_each_cycle``
   * - R4
     - Store AW accepted at *t*, its W at *t+2*, and a younger load's AR at
       *t+1*. Forwarding finds no data and the load returns the old value
       in both cores.
     - high
     - A load is not taken while an older store half waits or a store's
       hold-buffer entry is incomplete, so the younger load always finds the
       store's bytes (the order rules of R27).
     - ``gate_r4_w_after_aw``, ``gate_r27_aw_full``
   * - R5
     - ``csrsi mstatus,8`` commits in the same cycle as a trap entry. MPIE is
       derived from the SRAM word before the write, so a later rollback
       restores MPIE at 0 and interrupts stay off after ``mret``.
     - high
     - mstatus machine-mode bits live in protected flops updated in commit
       order, and no commit reads the SRAM.
     - ``top_r5_mstatus_irq_rollback``
   * - R6
     - The hold buffer is full of slow device writes. Store S retires before
       its write is accepted, the next pc confirms, and S commits. A later
       mismatch resets both cores and S's write is lost.
     - high
     - A store commits only once its write is in the hold buffer, and
       committed entries survive a freeze and are released in order (R13).
     - ``top_r6_store_commit``
   * - R7
     - After a rollback a normal load goes out with ARID 0, then a replayed
       device load with ARID 0 is answered from the log before the normal
       load's data returns, so the two values swap in both cores.
     - high
     - Answers made inside the gate wait until every older same-ID read has
       been answered.
     - ``top_r7_replay_order``
   * - R8
     - One upset gives differences in several consecutive compare cycles.
       Each event restarts and counts the rollback, so the third reaches
       fail-safe.
     - high
     - Events until both cores are held belong to one rollback, and the
       compare is flushed at core reset. Only later mismatches restart and
       count. A collector rollback reaction never restarts one.
     - ``top_r8_multicycle``, and the dual upset campaign of ``make test``
       (``top_upset_campaign``)
   * - R9
     - Self-test injects into the idle AW field while a real retire
       difference occurs in the same cycle. The single event is tagged as a
       test and the real fault is never reported.
     - high
     - Injection is a field mask. The injected field is removed from the
       real result and reported on its own flag.
     - ``compare_r9_inject``
   * - R10
     - Four 16-beat fetches outstanding take 64 beats, so the drain is near
       96 cycles, not 32. An upset in ARLEN sends a long burst out unchecked
       and pushes resume past 200 cycles.
     - high
     - Reads released at once must have a contract shape. Other reads wait
       for the compare, and an agreed illegal shape gets SLVERR and the
       protocol source. The budget is about 100 cycles.
     - ``top_r10_rollback_time``
   * - R11
     - The area estimate left out the cost of loadable reset flops in
       SG13G2, leaving the dual build near 28,800 cells against 30,000.
     - medium
     - Budget from flop counts, per-word clock gating of wide banks, no reset
       on payload storage, and synthesis of the dual build once it exists.
     - ``make synth`` and ``make synth-units``. The run fails when the
       standard cells reach the target, and ``make area`` runs it for both
       builds in CI. The dual build measures 29,412 standard cells
       and the SRAM macro against under 30,000.
   * - R12
     - The hold buffer is full and a store to A waits with AW and W valid. A
       younger load from A is accepted because ARREADY only looked for a
       missing partner, and returns the old value. In reverse, a load that
       waits behind a same-ID read can be forwarded a younger store's data.
     - high
     - Loads and stores are accepted strictly in the order first presented.
       The contract forbids presenting both in one cycle.
     - ``top_ld_st_order``
   * - R13
     - Four device writes with 32-cycle responses are released over about
       96 cycles while the core retires them at once and loops in cached
       code. Checked records pile up behind the unreleased stores, with no
       room to hold them.
     - high
     - A store commits when checked, confirmed and accepted, without waiting
       for release. At a freeze committed entries are kept and released in
       order, and only uncommitted ones are discarded.
     - ``top_store_pileup``
   * - R14
     - An upset turns a fetch address into a device address (bit 30). The
       fetch is released at once as normal memory and pops a receive FIFO
       before the compare reports the difference.
     - high
     - Fetches are classified by the normal-memory windows. A fetch outside
       them waits for the compare.
     - ``top_fetch_device``
   * - R15
     - A boot loader copies code with stores that get posted OKAY, then
       fetches it. The fetch is released while the last store is still held,
       and memory returns the old code to both cores.
     - high
     - A fetch waits while its burst range overlaps a held write that has no
       system write response.
     - ``top_fetch_after_store``
   * - R16
     - The resume pc is a ``wfi`` with interrupts masked, followed by a logged
       device read. The replay mask keeps the wake-up interrupt away, the
       read never runs again, and both cores sleep.
     - high
     - A checked ``wfi`` commits at once with its pc plus 4 as next pc.
     - ``top_wfi_rollback``
   * - R17
     - A load answered with SLVERR traps, and its trap record is not counted
       as a memory instruction. The next device read's log entry is never
       freed, and after a rollback a later poll matches the stale entry and
       never reaches the device.
     - high
     - The gate flags loads it answered with an error, and their
       access-fault trap records count as committed memory instructions.
     - ``top_load_err_seq``
   * - R18
     - A core with a fetch buffer keeps retiring the instructions it has
       fetched after the throttle withholds its fetch data. A store at the
       head of the record queue waits for its replay take, or a run of
       two-write and trap records holds commit back on the write queue, and
       the core retires up to eight records past its last instruction beat
       while three more are already in the compare. The queue of six
       records, sized from test runs, overflows, and source 5 takes
       fail-safe for a core that keeps its contract.
     - high
     - The record queue is sized from the retire-after-fetch rule: the
       watermark of 2 records, the 3 records retired before the throttle
       reaches the core and RETIRE_AHEAD (4), 9 records in all. The core
       contract keeps the instruction port's RREADY high, so no beat shown
       before the throttle is taken after it. The checker asserts that a
       conforming core never overflows it. A record commits when it is
       sealed, without waiting for the SRAM port, and its SRAM words are
       written from the head of the queue, also after a difference, so no
       confirmed record is dropped for want of a port cycle.
     - ``shadow_r18_retire_ahead``, ``shadow_r18_overflow``,
       ``shadow_sealed_at_mismatch``
   * - R19
     - The alarm budget of 4,000 cells with one-entry router stages is not
       reachable. Removing one packet register per router saves about 1,100
       cells and leaves the unit near 6,300.
     - high
     - Levels 1 and 2 store no packet. The leaf's pending bit holds the
       packet until a level-3 register takes it, every acknowledge is
       combinational, and level 3 and the root keep one register each. The
       leaf link carries no payload, and each level appends its input
       number. The budget is 4,500 cells.
     - ``make synth-units`` (``u_alarm_tree``, 4,431 cells),
       ``top_alarm_all_latency``. The longest alarm paths with their slack
       come from path queries by hand on the netlist of ``make synth``, which
       no make target repeats.
   * - R20
     - Source 40 is disabled while its pin rises and stays high, then enabled
       again. The single packet was dropped without trace and no new edge
       follows, so the alarm is never acted on. A packet lost in flight, or a
       sticky bit cleared by software while the pin stays high, ends the same
       way.
     - high
     - Every packet sets its source's sticky bit whatever the reaction code.
       Code 0 disables a source (no reaction, no first-fault capture), and an
       external source acts only when its sticky bit rises. Each level-1
       heartbeat names one high leaf of its subtree in rotation, which raises
       a source again once its sticky bit is clear.
     - ``top_alarm_level_report``, ``top_alarm_level_report_drop``,
       ``top_alarm_level_report_rotation``, ``top_alarm_disabled``,
       ``collector_disabled_and_repeat``
   * - R21
     - The loopback enters the leaf behind the synchronizer and has a pending
       bit of its own. A synchronizer output, edge register or alarm pending
       bit stuck at 0 stops every alarm of the leaf, and the self-test still
       passes.
     - high
     - The loopback enters ahead of the synchronizer and sets the alarm
       pending bit through the edge register. The network labels the
       resulting packet and keeps pin edges during the test apart from it.
     - ``top_alarm_lb_sync_stuck``, ``top_alarm_lb_pend_stuck``,
       ``top_alarm_lb_rise_each_cycle``
   * - R22
     - A core that takes read answers out of order by ID keeps issuing device
       reads while older ones wait for their answers. More than four released
       device reads are then uncommitted at once, the log fills, and a release
       that finds it full must wait or overwrite an entry that a replay still
       needs.
     - medium
     - The core contract allows at most four data requests accepted and not
       retired, whatever the answer order. A retired record is sealed once
       its next pc is confirmed, whatever the shadow state's SRAM port is
       doing, and the log frees its entry at the seal. Device reads are
       taken at most one in five cycles under the port timing rules, so the
       resulting bound is five entries, the log holds five, and the checker
       asserts that a push request never meets a full log. The release still
       waits for a free entry, for a core outside the contract.
     - ``log_fifo`` (fills the log to its five entries and pushes one past
       them), ``log_replay_hold`` and ``a_depth_bound`` in ``ksl_io_log_sva``
       in every run, and ``top_model_log_full``, which reaches the bound of
       5 outside a replay and stays within the derived count of 3 after the
       last take of its replay cases.
   * - R23
     - A store is accepted ahead of its retirement, and the core then fetches
       the block that holds the stored word. The fetch waits for the write's
       system response, the write waits for its store record, and the core
       stops at its fetch-ahead bound before that record. Both cores hang
       with the gate idle, in 14 upsets of the dual campaign.
     - high
     - From the fifth cycle after its handshake a held fetch waits only for
       writes whose store record has been checked. Every store retired up to
       the handshake is checked by then, so a fetch still returns the data of
       the stores retired before it. The checker asserts both sides of the
       rule.
     - ``top_fetch_store_ahead``, and the dual upset campaign of ``make test``
       (``top_upset_campaign``)
   * - R24
     - A committed write waits in the hold buffer because the system holds
       an older write's AW or B, while 128 younger normal loads are accepted
       and commit. The modulo-256 compare then counts the write as
       uncommitted again, it loses its commit turn, and the next freeze
       discards it, so memory misses a committed store.
     - high
     - No data request is accepted while the hold buffer's head lies 127 or
       more numbers behind the next sequence number, so every number in use
       stays within half the range whatever the system's latency. The core
       sees a stalled data port until the system answers the write. The
       checker asserts the bound (``a_seq_window``).
     - ``gate_seq_window``
   * - R25
     - A core retires a load before its read data, and the held device read
       commits while it waits behind an older write's response. A freeze
       then marks its read slot answered, the read is released without a
       slot, its system response is dropped, and the drain ends with the
       read still open. After the resume a younger read with the same ID can
       take that response.
     - high
     - The hold buffer names the read slots of the entries it discards, and
       only those are dropped. A committed held read keeps its slot, is
       released during the freeze, and its response is drained. The checker
       asserts that no system read is open when a frozen gate reports its
       drain done (``a_drain_reads_closed``).
     - ``gate_committed_held_read``
   * - R26
     - A 16-beat fetch with ARID 0 is in flight when ``rst_n`` pulses. An
       interconnect that is not reset returns its beats to the reset-vector
       fetch, which also uses ARID 0, and both copies run the wrong code. A
       write whose AW is taken at the reset edge leaves the interconnect
       waiting for its W for ever.
     - high
     - The system-side AXI4 subordinates and the APB4 manager share
       ``rst_n`` with the block, as AMBA resets both ends of an interface,
       so every interface is cleared at once. A handshake at the first edge
       that samples ``rst_n`` low completes and is discarded, and the
       readies and PREADY stay low until the registered out-of-reset state
       is set. A transfer presented while ``rst_n`` is low lies outside the
       specification.
     - ``top_rst_mid_traffic``, ``top_rst_held_transfers``,
       ``top_rst_first_cycle_ports``, ``triple_rst_mid_traffic``,
       ``triple_rst_first_cycle_ports``. ``top_rst_apb_in_reset`` sets up an
       APB read during reset, outside the specification, and is listed as
       failing because the configuration checker's ``a_access_once`` fires
       in the cycle after ``rst_n`` rises.
   * - R27
     - A registered ready of the data port can only look at the valids of
       the cycle before. A store's W that waits for an older load's data
       while a younger load is presented behind the store's AW, or a load of
       the word that an older store's AW has announced, can then be taken in
       the wrong order or not at all.
     - high
     - The order of a load and a store comes from the cycle in which each
       valid first rose. A load is not taken while an older store half
       waits or a store's hold-buffer entry is incomplete, a store half is
       not taken while an older load waits, and the second half of a store
       that has been taken is always taken. A lw/sw pair stream therefore
       cannot deadlock, and a younger load finds the older store's bytes.
     - ``gate_r27_aw_full``, ``gate_r27_lw_sw``, ``top_order_lw_sw``,
       ``top_order_aw_first``, ``top_rate_data_port``
   * - R28
     - Port delays taken against one neighbour clock latency for every check
       are optimistic by twice the skew for input setup at the slow corner
       and for output hold at the fast corner. A registered output with
       0.1 ns clock-to-Q shows +0.25 ns of hold where silicon sees
       -0.05 ns. A single window covering both corners pads every port by
       about 1 ns for hold instead.
     - medium
     - Every port delay is taken from the propagated clock edge at a
       reference register of the block's own tree, near the mean insertion
       delay Lb at each corner, and widened by the skew allowance s on both
       sides, so each of the four port checks takes its worst edge at each
       corner.
     - ``make pnr`` at the slow and the fast corner, ``make pnr-check``,
       which passes on the routed layouts of both builds with every port
       delay taken from the reference register.
   * - R29
     - The triple build cannot take one data request per cycle. A load's
       round trip through the three-cycle voted path is about six cycles,
       and skid space matched to two cycles of registered readies gives
       about two requests in four cycles.
     - medium
     - Each input queue counts its entries and the readies of the last two
       cycles against four entries, so the queues never set the rate, and
       the specification states the rate reached.
     - ``skid_rate``, ``triple_rate_stores``, ``triple_rate_lw_sw``,
       ``triple_rate_loads`` and ``triple_rate_mixed``, whose model takes
       the first instruction beat after reset from the reset rule of the
       interface specification.
   * - R30
     - Split mode. Core 1 runs ``sw a0,8(sp)`` and then ``lw a1,8(sp)``.
       First-in, first-out slices send AW and W in cycle 1 and AR in cycle
       2, and a memory that holds AWREADY low for a cycle answers the load
       first with the old word. The same path lets a load see a younger
       store, two stores with different AWIDs land in either order, and a
       device status read overtake the device write before it.
     - high
     - The split port keeps the word address and bytes of every unanswered
       write and read, four of each. An overlapping read waits for the older
       write, an overlapping write for the older read, and a device access
       for every older access. Every write goes out with AWID 0, and core
       1's IDs come back from a queue in response order.
     - ``split_order_store_load``, ``split_order_load_store``,
       ``split_order_store_store`` and ``split_order_device``, against a
       system that answers out of order across channels, the split port's
       unit tests and its checker
   * - R31
     - Split mode, ``m1_data`` AWVALID waiting and a load of core 1
       outstanding, and one of two mode copies flips. "Both copies say
       split" goes false, AWVALID is withdrawn before its handshake, core 1
       takes core 0's delayed beat as its load data, and the sequencer rolls
       both cores back onto core 0's state.
     - high
     - Three mode registers act by majority and each is loaded with the
       majority in every cycle, so one upset changes the mode in neither
       direction. Any difference raises source 21 and is counted in
       MODE_STATUS.
     - ``split_mode_upset_lock`` and ``split_mode_upset_split`` (each
       register in each mode, traffic in flight on both manager pairs)
   * - R32
     - With a parameter, the tied-low ``m1`` outputs stay in the dual top's
       port list. Each constant output bit gets a port buffer under the
       fixed synthesis options, about 210 cells, which takes the dual build
       back toward its 30,000-cell target.
     - high
     - The mode is a define in its own file list. Without it the dual top
       has no strap or ``m1`` ports and builds no logic of the mode.
     - ``make synth`` of the dual build (against the target) and of the
       split-lock configuration (reported)
   * - R33
     - The instruction read data slice of core 1 has one stage on the
       strength of a contract rule that the plan's contract table lacks, so
       a core that drops RREADY in mid-burst would lose a beat.
     - checked
     - The core contract already holds instruction RREADY high outside the
       core's reset, and the plan now cites it.
     - ``split_contract_rready``: the harness's contract check flags
       RREADY low outside reset on core 1's instruction port in split mode
   * - R34
     - Split mode. Both cores reach the configuration through the system,
       and core 1 writes a register between core 0's two key writes and
       breaks its unlock.
     - low
     - The interface specification states that one core's software owns
       the configuration in split mode and that a broken unlock is refused
       as in lock mode.
     - Specification text, and the broken-unlock case of ``config_key``
   * - R35
     - A software injection into the compare in split mode gives no event,
       no reaction and no status, so a diagnostic times out or logs a false
       comparator failure.
     - low
     - INJ_CMP is refused with PSLVERR in split mode, as a software rollback
       request is.
     - ``split_rollback_refused``
   * - R36
     - Two logged device reads wait for replay when ``c0_resume_o`` pulses,
       with ``irq_i[0]`` and ``nmi_i`` high. The mask is armed by the resume
       pulse and starts a cycle later, so a core that samples its lines at
       the edge ending its resume cycle takes the interrupt before the logged
       read, departs from the log and escalates with cause 4.
     - high
     - Interrupts and NMI are masked from the cycle in which ``cN_resume_o``
       pulses whenever entries are left to replay.
     - ``top_resume_irq_mask``, ``split_lock_resume_irq_mask``,
       ``log_resume_mask``
   * - R37
     - CTRL bit 0 is clear and a retire field of core 0 differs. The gate
       freezes and commit stops on the event, and only a restore releases
       them, so the cores stop for good while the fail-safe pair keeps
       alternating and, with the default reactions, nothing outside the
       block is told.
     - high
     - A mismatch that finds the sequencer idle with rollback disabled
       escalates with cause 6. A rollback reaction or a software request is
       ignored.
     - ``top_rb_off_mismatch``, ``split_lock_rb_off_mismatch``,
       ``top_rb_off_requests_ignored``, ``rollback_disabled_mismatch``
   * - R38
     - R37 in the triple build. A retire field has no majority, so commit
       stops, and with CTRL bit 0 clear, or with source 17 at any code
       other than restore, nothing starts a restore. The cores stall
       behind an alternating fail-safe pair.
     - high
     - A field with no majority starts a restore as a disagreement does,
       and escalates with cause 6 while rollback is disabled.
     - ``triple_no_majority_restore``, ``triple_no_majority_rb_off``,
       ``triple_disagree_rb_off``, ``triple_no_majority``,
       ``restore_trigger_nomaj``, ``restore_nomaj_disabled``
   * - R39
     - Core 0 holds RREADY and BREADY low while a read beat and a write
       response are shown, and a mismatch freezes the gate one cycle before
       the core reset. Both responses are withdrawn, which breaks the AXI4
       handshake rule, and after an escalation, which never resets the
       core, they are lost.
     - high
     - A response already shown stays, with its payload, until its
       handshake or the core's reset, and no new response is shown during a
       freeze.
     - ``top_freeze_response_hold``, ``split_lock_freeze_response_hold``,
       ``gate_freeze_shown_response``, and the response monitor of every
       directed test
   * - L1
     - A device load answered with SLVERR traps, and 15 memory instructions
       later a load takes its access fault before any request. The shadow
       state reads the load-error flag of the fault's number, which still
       holds the error of the number 16 earlier, and counts the fault as a
       memory instruction. The committed count is one too high, and after
       the next rollback a logged store is released again.
     - high
     - A flag is set only by the error answer of a read that has not
       committed, and it is cleared when its number is given, in the cycle
       after its number commits, and at resume. A fault record counts
       exactly when its own request was answered with an error.
     - ``top_load_err_early_fault``, ``gate_load_err_early_fault``,
       ``gate_load_err_rollback``, ``gate_load_err_late``, and the checker
       assertion ``a_load_err_none_open``
   * - M1
     - An illegal-shape read with ARID 0 is answered locally while the core
       holds RREADY low, and a younger normal load with ARID 0 goes out and
       returns first, so both cores pair the answers wrongly.
     - high
     - No read is issued while an older same-ID read is held or has an
       undelivered answer made inside the gate. The data port answers in
       acceptance order.
     - ``make model`` (``answer_order`` and ``answer_order_cycle``
       variants), ``top_model_answer_order``
   * - M2
     - ``lw A`` then ``sw A``. The load's record differs, the store is
       released before the freeze, and the re-executed load reads the new
       value, because normal loads are not logged.
     - high
     - An uncommitted write is released only when every older memory
       instruction has committed.
     - ``make model`` (``write_commit`` variant),
       ``top_model_store_after_load``
   * - M3
     - During a replay a logged store commits before its match, the log frees
       its entry, and the held write is sent a second time.
     - high
     - A store at or after the replay entry commits only after its match.
     - ``make model`` (``commit_replay`` variant), ``top_model_replay_store``
   * - M4
     - During a replay an upset turns a logged device read of core 0 into a
       normal read, and the departure check on core 0's request alone sends a
       single upset to fail-safe.
     - medium
     - Every data read is held for the compare during a replay, and a
       departure is declared only for an access on which both copies agree.
     - ``make model`` (``normal_read_hold`` variant),
       ``top_model_replay_upset``
   * - M5
     - A committed store is still held at a freeze behind a slow older write.
       Discarding all unreleased entries loses it.
     - high
     - Committed entries are kept and released in order at a freeze.
     - ``make model`` (``committed_store`` and ``committed_store_cycle``
       variants), ``top_r6_store_commit``
   * - M6
     - A log of one entry deadlocks under backpressure on a store followed by
       a device read, and without backpressure the needed depth equals the
       number of uncommitted releases.
     - medium
     - Backpressure, and a depth of five, the bound derived from the core
       contract, the port timing, the seal timing and the record-queue
       throttle, by argument rather than proof.
     - ``make model`` (``log_depth`` variant), ``log_replay_hold``,
       ``top_model_log_full`` (R22).
   * - M7
     - A load is answered with an error while younger data requests are
       already accepted. Their instructions never retire, so the numbering
       shifts and a squashed device access can still be sent.
     - high
     - Contract rule: every accepted data request belongs to an instruction
       that retires, and at most four are accepted and not yet retired.
     - Contract rule kept by the stand-ins, no test (a conforming core cannot
       produce the case)
   * - A1
     - Leaf 37 offers a loopback on its link and alarm 37 rises before the
       acknowledge. Sending the alarm first would change the payload under a
       held valid and break the link handshake.
     - low
     - The leaf link carries no payload (R19), and the level-3 router labels
       the loopback packet, so nothing on the leaf link can change under
       valid.
     - ``top_alarm_lb_rise_each_cycle``. The leaf checker in
       ``ksl_alarm_sva`` checks that valid is held.
   * - A2
     - The plan's 4,500-cell budget for the alarm network. The 128 leaves
       needed six flops each and the 43 routers 22 to 30 each, about 1,850
       flops before any logic, and the mapped network was about twice the
       budget.
     - medium
     - The redesign of R19. The network holds 937 flops and measures 4,431
       cells in the per-unit pass.
     - ``make synth-units`` (``u_alarm_tree``)
   * - A3
     - Several subtrees go silent at once and all reach their second silent
       period at one shared boundary. Source 13 carries one information word
       per cycle, so all but one report would be lost.
     - medium
     - Each subtree is checked in its own heartbeat slot, eight cycles apart,
       so at most one subtree is reported per cycle.
     - ``top_alarm_dead_link`` covers one subtree. No test silences two.
   * - S1
     - R2 as it meets the self-test. The ECC check writes a planted double
       error into word 62 in a cycle that a restore or a queue write wants,
       so the restore waits. Scrub then reads the word and raises source 4,
       and the correction check counts in ECC_STATUS.
     - high
     - The shadow state serves the self-test access only in SRAM cycles
       that the head write, the restore and scrub leave free. Scrub skips
       words 62 and 63, and the answer goes to the self-test alone, never to
       ECC_STATUS or sources 3 and 4.
     - ``shadow_st_ecc``, ``shadow_r2_scrub_test_words``
   * - S2
     - R9 within the injected field. A comparator check flips the lowest bit
       of the retire pc in the cycle in which core 1's pc really differs in
       that bit. The flip cancels the real difference, so it is neither
       reported nor tested.
     - high
     - A real difference in any other bit of the injected field raises an
       ordinary event. One in the flipped bit cancels the hit, so the check
       fails and raises source 14.
     - ``compare_r9_inject``
   * - S3
     - The lowest-bit compare of a field is stuck at equal. The compare takes
       the test hit from the inverse of that compare's own result, so the
       hit still appears and the comparator check passes, while a real
       difference in that bit is never reported.
     - medium
     - The flip enters core 1's lowest bit ahead of the per-bit compare, and
       the hit is taken from that compare's output, so the check exercises
       the gate that real differences use.
     - ``top_selftest_cmp_stuck``
   * - T1
     - An upset in copy 0 changes its RREADY, BREADY or a request valid. The
       readies and responses toward all three cores follow copy 0, so the
       healthy copies see beats they did not ask for, stall short of the
       quiesce point and end in a drain time-out, or a wrong majority forms.
     - high
     - Cores keep RREADY and BREADY high by contract in the triple build. The
       readies toward the cores depend only on room in the input queues, and
       no handshake depends on an output of copy 0.
     - The triple upset campaign of ``make test``
       (``triple_upset_campaign``), ``triple_upset_copy0``
   * - T2
     - A difference that lasts two frames is reported twice, because the
       restore has not yet started when the second frame is encoded, so
       VOTE_STATUS counts two disagreements for one fault.
     - medium
     - A restore counts as running from the cycle in which its trigger is
       taken, and no report is made from the frame encoded in that cycle.
     - ``voter_once``, ``triple_upset_copy1``
   * - T3
     - A store waits in the input queue while the cores keep retiring from
       their fetch buffers. Its record cannot commit until the gate has
       counted the write, so the shadow state's record queue overflows and
       source 5 takes fail-safe in a fault-free run.
     - high
     - The shadow state's count of released writes includes the writes held
       in the input queue, which always reach the gate before a quiesce
       point.
     - The triple random test of ``make test`` on the program of seed 4
       (``triple_random.rand_4``)
   * - T4
     - A younger write is accepted into the input queue ahead of an older
       device read of the same ID and waits there for its response, while
       the older store cannot retire until that response arrives. The four
       waits close a loop and a fault-free run hangs.
     - high
     - The input queue gives the write response itself, one cycle after it
       takes both halves of the write.
     - The triple random test of ``make test`` on the program of seed 4
       (``triple_random.rand_4``)
