..
   ============================================================================
   architecture.rst : microarchitecture of the dual build
   ============================================================================

=================================
Kaslo-DCLS Microarchitecture
=================================

.. sectnum::

Block Structure
===============

The dual build runs a leading core (core 0) and a trailing core (core 1) that
executes the same code two cycles later. Every input of core 0 reaches core 1
through the fan-out's delay lines, so both cores see identical handshakes.
Only core 0's requests reach the system, and core 1's outputs are used only by
the compare unit. The units and their modules are listed in the table below.

=========================  ===============================  =========================================
Unit                       Modules                          Role
=========================  ===============================  =========================================
Input fan-out and skew     ``ksl_fanout``                   Delay lines toward core 1, interrupt mask,
                                                            NMI latch
Compare                    ``ksl_compare``                  Realignment, per-field compare, mismatch
                                                            event and codes, injection
Commit gate                ``ksl_commit_gate``,             System AXI managers, hold buffer,
                           ``ksl_gate_hold``,               forwarding, release rules, freeze and
                           ``ksl_gate_reads``,              drain, replay answers
                           ``ksl_gate_fetch``,
                           ``ksl_gate_fifo``
I/O log                    ``ksl_io_log``                   Released uncommitted device accesses and
                                                            writes, replay matching
Shadow state               ``ksl_shadow``,                  Commit of the checked retire stream, SRAM
                           ``ksl_shadow_commit``,           with SECDED, scrub, restore read-out
                           ``ksl_shadow_store``,
                           ``ksl_secded_enc``,
                           ``ksl_secded_dec``
Rollback sequencer         ``ksl_rollback``                 Freeze, reset, restore, drain, resume,
                                                            escalation
Alarm network              ``ksl_alarm_tree``,              Leaf synchronizers, router tree,
                           ``ksl_alarm_router``,            heartbeat, level report, dead-link
                           ``ksl_alarm_leaf``               monitor, loopback sequencer, root
                                                            parity check
Fault collector            ``ksl_fault_collector``          Reactions, capture, watchdog, fail-safe
                                                            pair
Configuration              ``ksl_config``,                  APB4 registers, key, safety settings held
                           ``ksl_config_regs``              twice, injection
Latent-fault self-test     ``ksl_selftest``                 Idle-cycle checks of the compare, the
                                                            shadow ECC and every alarm leaf
Wrappers                   ``ksl_ram_sp``,                  SRAM macro, clock gate, synchronizer
                           ``ksl_clock_gate``,
                           ``ksl_sync``
=========================  ===============================  =========================================

The self-test drives the compare's injection port, the shadow state's
self-test ECC port and the alarm network's loopback line in both builds. The
triple build is described in its own section.

Reset
=====

Every flag, counter, state, valid and qualifier register is reset
synchronously by ``rst_n``, and no register depends on its power-up value.
Payload carries no reset. It is written before it is read, and it is read
only while a valid or state register that is reset qualifies it. The payload
groups of each unit are listed in the table below, except those of the I/O
log and the commit gate, which their own sections give.

======================  ==============================================  ===============================
Unit                    Registers without reset                         Qualified by
======================  ==============================================  ===============================
Input fan-out           Interrupt line register, payload bits of the    Core reset bit of each stage
                        delay-line stages
Compare                 Realignment stages, per-field result,           Suppression after reset and
                        mismatch code, retire record                    flush, mismatch and record
                                                                        valids
Voter                   Realignment stages, retire record               Frame valid, record valid
Shadow state            Record queue entries, trap vector, replay       Queue pointers, vector valid,
                        position, word number and codeword of an        replay active, decode valid,
                        SRAM read, injection word and flip mask,        injection state, source pulse
                        address of an unshadowed CSR write
Rollback sequencer,     Restore item address and data                   Write enables
restore controller
Alarm network           Router packets, leaf numbers of an injection,   Router valids, injection
                        a window and an owed alarm, root packet,        pending, window state, owe
                        heard and dead subtree numbers                  flag, heard flag, source pulses
Fault collector         Loopback source                                 Loopback valid
Configuration           Registered PADDR and its register and P2        Access phase, command and
                        indexes, command data, integrity index          integrity pulses
======================  ==============================================  ===============================

The alarm leaf's synchronizer (``ksl_sync`` with ``RESET`` at 0) and its edge
register have no reset of their own. The tree holds every test line at the
value 0 while ``rst_n`` is low, so the synchronizer output is 0 from the
second cycle of reset on. A rising edge needs a high level, so the pending
bit cannot be set from an undefined edge register after that, and the edge
register is 0 one cycle later. The minimum reset length of two cycles in the
interface specification (section Reset) comes from this. A reset on these
flops would cost about one cell for each of the 384 flops of the 128 leaves.

Data Path Timing
================

Let core 0 present an output in cycle *t*. Core 1 presents it in *t+2*. The
compare holds core 0's bundle for two stages and compares it with core 1's in
*t+2*. Per-field results are registered at the end of *t+2*, so the gate and
the shadow state see the channel status and the checked retire record in
*t+3*. The mismatch event is registered once more and seen by the
sequencer, the gate, the shadow state and the collector in *t+4*. The
sequencer raises the compare flush in the trigger cycle, which absorbs the
events that the same upset causes in the following cycles.

Checked, Committed and Released
===============================

A retire record is checked when all its fields compare equal. It is
committed when, in addition, its next pc is confirmed: by the next record's
pc field, by the computed vector of a trap entry, or, for ``wfi``, as its pc
plus 4. A halt record confirms the record before it. The shadow state stops
committing in the first cycle in which any field differs, one cycle before
the mismatch event, and resumes after the next restore. After an
escalation it stays stopped until reset.

A store commits once it is checked, confirmed and accepted into the hold
buffer. The core contract makes it retire only after acceptance, so the
acceptance condition is a guard. During a replay a store at or after the
replay entry commits only after its match. A write is released to the system
when its AW and W have compared equal, its record is checked, every older
entry has been released and every older memory instruction has committed.
The last rule keeps a released store out of reach of an older load that may
still be re-executed, because normal loads are not logged.

At a freeze the gate keeps committed entries and releases them in order.
Uncommitted entries that were not released are discarded, because they
belong to instructions that run again. Released uncommitted writes and
device reads are in the I/O log.

Rollback Timeline
=================

The steps of a rollback and the cycles that the sequencer spends on them
with memory answering within 32 cycles are listed below. The drain runs in
parallel with the reset and the restore.

========  ===================  =========================================================
Step      Cycles after event   Action
========  ===================  =========================================================
Freeze    0                    Gate frozen, compare flushed, commit stopped
Reset     1 to 4               Core 0 reset with halt request held, core 1 two cycles
                               later
Halt      5 to about 11        Both halt acknowledges taken
Restore   about 12 to 57       Shadow read-out of x1 to x31, nine CSRs and the pc
Drain     0 to about 97        Released transactions complete, committed writes released
Resume    about 99             ``resume`` to core 0, core 1 two cycles later
========  ===================  =========================================================

Input fan-out and skew
======================

Operation
---------

The fan-out unit (``ksl_fanout``) takes the core input bundle that the gate,
the sequencer and the top build for the leading core and hands one copy of it
to every core. Copy 0 is the bundle itself with the interrupt and NMI fields
filled in, without delay. Copy k is copy 0 delayed by k times ``STEP`` cycles
through a chain of flop stages. Stage s of the chain holds copy 0 from s cycles
earlier, stored inverted in odd stages and in true polarity in even stages, so
a common-mode upset or a stuck net cannot hit two copies in the same way. The
taps that feed an odd stage are inverted back before they leave the unit.

The two builds use the parameters below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Dual build
     - Triple build
     - Meaning
   * - ``COPIES``
     - 2
     - 3
     - Number of core copies
   * - ``STEP``
     - 2
     - 1
     - Delay between consecutive copies, in cycles
   * - Stages
     - 2
     - 2
     - ``(COPIES - 1) * STEP`` stages of ``KSL_CI_W`` (267) bits

Copy 0 carries the interrupt lines, registered once, as
``irq_reg & ~irq_mask_i`` and the NMI as
the pending NMI flag gated by ``~irq_mask_i``. The I/O log holds
``irq_mask_i`` high from the resume cycle to the end of the replay, so a
replayed stretch of code sees the same interrupts as the first execution. The
pending flag is kept while the mask is high. The interrupt and NMI fields of
``lead_i`` are ignored.

NMI latch
---------

The NMI request is held in one flag until the shadow state reports that the
NMI trap entry has committed. The flag follows the rules below, where a rising
edge is taken against the value of ``nmi_i`` in the previous cycle.

.. list-table::
   :header-rows: 1

   * - Condition in cycle n
     - ``nmi_pending_o`` in cycle n+1
   * - Rising edge of ``nmi_i``, or ``nmi_react_i``
     - 1, also when ``nmi_taken_i`` is high in the same cycle
   * - ``nmi_taken_i`` without a set condition
     - 0
   * - Neither
     - Unchanged
   * - ``rst_n`` low
     - 0

The edge detector is cleared by reset to 0, so an NMI pin that is high when
reset ends counts as a new request. A level held high after its trap entry
commits does not request again.

Reset
-----

Only the control bits of each stage are reset. They take their idle value,
which is 0 in true polarity and is stored as 1 in the inverted stages. The
payload bits (data, addresses, IDs, responses, interrupt lines) carry no
reset, because a core never samples them while its reset field is asserted.
The reset bits are listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Idle value
   * - Core reset (``RST_N``)
     - 0, core held in reset
   * - Instruction ``ARREADY``, ``RVALID``
     - 0
   * - Data ``AWREADY``, ``WREADY``, ``BVALID``, ``ARREADY``, ``RVALID``
     - 0
   * - ``HALT_REQ``, ``REG_WE``, ``CSR_WE``, ``PC_WE``, ``RESUME``
     - 0
   * - ``NMI``
     - 0

After ``rst_n`` rises in cycle r, copy k holds idle control bits up to cycle
r + k * ``STEP`` - 1 and copy 0 of cycle r from cycle r + k * ``STEP`` on.
Core k therefore leaves reset k * ``STEP`` cycles after core 0.

Compare
=======

Pipeline
--------

The compare unit (``ksl_compare``) compares every bit of the core output
bundle of core 0 with that of core 1 in every cycle, valid or not. Core 0's
bundle is realigned by two stages in opposite polarity. The first stage holds
the true bundle and the second its inverse, which the compare takes with an
XNOR, so only one inverter per bit is needed. The pipeline below is counted
from the cycle t in which core 0 presents an output, so core 1 presents the
same output in t+2.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - Core 0 output enters realignment stage 1 (true polarity)
   * - t+1
     - Stage 2 (inverted)
   * - t+2
     - Injection applied to core 1's bundle, per-field XOR and OR trees,
       channel groups, registered at the end of the cycle
   * - t+3
     - Status outputs and ``st_hit_o`` valid. Lowest-code encoder,
       registered at the end of the cycle
   * - t+4
     - ``mm_valid_o``, ``mm_code_o`` and ``mm_multi_o`` valid

A mismatch event is therefore seen by its consumers exactly two cycles after
the trailing core presents the differing output, against the specification's
limit of four cycles.

Fields and codes
----------------

The 45 compared fields are numbered 0 to 44 in the order of the core output
bundle, which is also the order of the mismatch codes. The code is
``{port, field within port}``, so the lowest differing field index always
gives the lowest code. The index ranges are given below.

.. list-table::
   :header-rows: 1

   * - Field index
     - Port code
     - Fields
   * - 0 to 9
     - 1
     - Instruction AR request fields, ``RREADY``
   * - 10 to 18
     - 2
     - Data AW request fields
   * - 19 to 23
     - 3
     - ``WVALID``, ``WDATA``, ``WSTRB``, ``WLAST``, ``BREADY``
   * - 24 to 33
     - 4
     - Data AR request fields, ``RREADY``
   * - 34 to 43
     - 5
     - Retire valid, pc, instruction, rd address and data, CSR write enable,
       address and data, trap, cause
   * - 44
     - 6
     - Halt acknowledge

A field differs when any of its bits differs. The encoder is a balanced tree
of six merge levels in which the lower index wins, and it also flags
``mm_multi_o`` when two or more fields differ in the same compare cycle.

Status outputs
--------------

The outputs below are registered at the end of the compare cycle t+2 and
valid in t+3. Every one of them is 0 while the unit is suppressed (see
Suppression below).

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - ``eq_instr_ar_o``
     - Fields 0 to 8 equal
   * - ``eq_data_aw_o``
     - Fields 10 to 18 equal
   * - ``eq_data_w_o``
     - Fields 19 to 22 equal
   * - ``eq_data_ar_o``
     - Fields 24 to 32 equal
   * - ``diff_any_o``
     - Any field differs. The self-test field counts only for a difference
       above its flipped bit
   * - ``rec_valid_o``
     - Core 1's retire valid
   * - ``rec_checked_o``
     - Retire valid in both cores and fields 34 to 43 equal
   * - ``rec_pc_eq_o``
     - Retire valid in both cores and field 35 equal
   * - ``rec_o``
     - Core 1's retire record, registered without suppression
   * - ``st_hit_o``
     - The self-test injection was seen (see Injection below)

The ``rec_o`` bus is a plain register of core 1's record, so its bit 0 is
not suppressed. Consumers qualify it with ``rec_valid_o``.

Injection
---------

Both injection inputs act on the compare of the cycle in which they are high
(the t+2 frame) and flip the lowest bit of the chosen field of core 1's
bundle. An index of 45 or more selects no field.

A software injection (``sw_inj_valid_i``) is a real difference. It reaches
every output and takes the real reactions.

A self-test injection (``st_inj_valid_i``) is removed from the event path
and from ``diff_any_o`` and is reported on ``st_hit_o`` instead. The flip is
applied ahead of the XNOR, so ``st_hit_o`` is the compare result of the flipped
bit and a compare bit stuck at equal is found by the self-test. Each field's
result is formed from its lowest bit, the one that is flipped, and the rest.
For the injected field the results are as follows.

.. list-table::
   :header-rows: 1

   * - Real difference in the injected field
     - Event
     - ``st_hit_o``
   * - None
     - None
     - 1
   * - In a bit other than the lowest
     - Ordinary event with the field's own code
     - 1
   * - In the lowest bit
     - None from this field
     - 0, so the self-test reports a failure

A real difference is therefore never hidden by an injection. It is either an
ordinary event or a self-test failure. A difference in any other field in
the same cycle raises an ordinary event with its own code. The status
outputs always count the injected field as differing, so no request is
released and no record is checked on an injected compare. When both
injections select the same field in one cycle, the bit is flipped once and
the software injection wins, so the event is ordinary and ``st_hit_o`` stays
0.
A single comparator of the two field indices settles this case ahead of
the field decoders, so no field needs a priority term of its own.

The self-test must inject only into a channel that is idle in both copies.
``st_idle_o`` gives this for the frame that an injection in the same cycle
acts on, combinationally from realignment stage 2 and ``trail_i``, so the
self-test may gate ``st_inj_valid_i`` with it in the same cycle. The
channels and their idle conditions are listed below.

.. list-table::
   :header-rows: 1

   * - Bit
     - Channel
     - Fields
     - Idle when
   * - 0
     - Instruction AR and R
     - 0 to 9
     - ``ARVALID`` low in both copies
   * - 1
     - Data AW
     - 10 to 18
     - ``AWVALID`` low in both copies
   * - 2
     - Data W and B
     - 19 to 23
     - ``WVALID`` low in both copies
   * - 3
     - Data AR and R
     - 24 to 33
     - ``ARVALID`` low in both copies
   * - 4
     - Retire
     - 34 to 43
     - Retire valid low in both copies
   * - 5
     - Restore
     - 44
     - Halt acknowledge low in both copies

An injection into an idle channel cannot hold back a real request or
record. The gate reads a status output only in the frame of a request that it
accepted, and that request's valid is high in core 0's copy. A record is
checked only with retire valid high in both copies. The ready fields (9, 23
and 33) are read by no status output, so their idle bit tests only the
valid of their channel.

Suppression
-----------

The sequencer raises ``flush_i`` in the cycle of the trigger and keeps it
high while the cores are held in reset. A compare
cycle c is suppressed when ``flush_i`` is high in c, c-1 or c-2, because the
realignment stages are not refilled with a matching frame until then. A
suppressed compare produces no status and no event. In addition,
``mm_valid_o`` and ``mm_multi_o`` are forced low in the cycle after
``flush_i`` is high. The resulting windows, for ``flush_i`` high from cycle
a to cycle b, are given below.

.. list-table::
   :header-rows: 1

   * - Outputs
     - Held at 0 in cycles
   * - Status outputs and ``st_hit_o``
     - a+1 to b+3
   * - ``mm_valid_o``, ``mm_multi_o``
     - a+1 to b+4

Reset acts as a flush that ended two cycles before ``rst_n`` rises, so the
first two compare cycles after reset are suppressed. The realignment stages
are payload flops and are not cleared, because no output reads them inside
the suppression window.
The per-field results registered for the encoder are payload as well. The
suppression is carried past them by one registered valid bit, which is reset
to 0 and gates ``mm_valid_o`` and ``mm_multi_o``.

Capture and count
-----------------

The unit keeps the first mismatch code and a count of events for the
MM_STATUS register, as listed below.

.. list-table::
   :header-rows: 1

   * - Output
     - Behaviour
   * - ``first_code_o``
     - Code of the first event after reset or ``clear_i``, 0 while none.
       Valid from the cycle after the event.
   * - ``event_count_o``
     - Events since reset or ``clear_i``, saturating at 65535

An event in the cycle of ``clear_i`` is kept. It becomes the new first code
and the count restarts at 1.

The first code and the count hold between events, so each loads through a
clock gate of its own (``ksl_clock_gate``) that is also open in reset.
``mm_code_o`` is payload and has no reset, because it is only read together
with ``mm_valid_o``.

Commit gate
===========

The commit gate (``ksl_commit_gate``) is the only path between the leading core
(core 0) and the system. It drives core 0's ready and response signals, which
reach core 1 two cycles later through the fan-out, and it is the AXI4 manager of
the system-side instruction and data ports. Reads that cannot change system
state leave at once. Writes, device reads and requests of an illegal shape wait
in a four-entry hold buffer until both copies have agreed on them. The gate
answers every write itself with a posted OKAY response, forwards held write data
byte by byte to younger loads, and keeps the AXI same-ID order toward the core,
including for answers it makes itself.

The unit is split into five modules, listed in the table below.

========================  =====================================================
Module                    Content
========================  =====================================================
``ksl_commit_gate``       Data-port acceptance and ordering, sequence numbers,
                          posted write responses, freeze state, drain status
``ksl_gate_hold``         Hold buffer, compare and store-check tracking,
                          release, forwarding lookup, write channels, log
                          record and replay request
``ksl_gate_reads``        Data read tracker, system read queue, byte merge,
                          response order toward the core, log responses
``ksl_gate_fetch``        Instruction port: classification, held fetch, local
                          answers, response throttle
``ksl_gate_fifo``         Register FIFO of 2 or 4 entries with one or two push
                          ports
========================  =====================================================

Request classes
---------------

Every request of core 0 is classified in the cycle it is accepted, from the
fields of that cycle. The readies do not depend on the class, so no ready
depends on a field of its own cycle. An address is normal memory when some
window ``n`` has its enable bit set and ``(addr & mask) == (base & mask)``
over bits [31:12]. Any other data address is device region. The instruction
port is classified by the same windows. On the data port one window check
serves both channels. It is made on AWADDR in a cycle that accepts an AW and
on ARADDR otherwise. A store whose W comes first is classified when its AW
is accepted.

A data read has a legal shape when ARLEN is 0 and ARSIZE is at most 2. A data
write has a legal shape when AWLEN is 0 and AWSIZE is at most 2. A fetch has a
legal shape when ARSIZE is 2 and it is either an INCR burst of 1 to 16 beats that
stays inside its 4 KB page, or a WRAP burst of 2, 4, 8 or 16 beats starting on a
4-byte boundary. FIXED bursts are illegal on the instruction port.

The release rule of each class is given in the following table. The compare
result for a request accepted in cycle t is the compare unit's channel status
of cycle t+3. A store taken in halves needs the AW status of its AW's cycle
and the W status of its W's cycle.

==========================  ===================================================
Request                     Sent to the system when
==========================  ===================================================
Normal data read, legal     At once outside replay. It is not accepted while
                            any read is held.
Any data read during        Its AR fields compared equal and the I/O log has
replay                      placed it (see I/O log record and replay). A normal read is then sent
                            without waiting for older write responses.
Fetch in a window, legal    At once, unless its burst range may overlap a
                            held write without its system write response
                            (see Instruction port).
Device read, legal          Its AR fields compared equal, every older hold
                            entry is released, every older write has its
                            system write response, and the gate is not frozen.
Normal write, legal         Its AW and W compared equal, its store record has
                            been checked, every older hold entry is released,
                            its sequence number equals ``commit_mem_count_i``
                            or is older, and the gate is not frozen.
Device write, legal         As a normal write, and every older write has its
                            system write response.
Fetch outside the windows   Its AR fields compared equal, no overlap
                            (see Instruction port), and the gate is not
                            frozen.
Any illegal shape           Never. Once compared equal, a read is answered
                            locally with SLVERR (see Read tracker and
                            Instruction port). A write is dropped once it
                            has compared equal and its store record has been
                            checked. The protocol source is raised when
                            the read is answered or the write dropped.
==========================  ===================================================

A committed hold entry (its sequence number older than ``commit_mem_count_i``)
is eligible for release without the compare and check conditions, because a
commit implies both. This matters only while frozen (see Freeze, drain
and resume).

A write is never sent before every older memory instruction has committed.
Normal loads are not logged, and a load that runs again after a rollback must
not see a store that is younger than it. The one uncommitted write that may be
in flight is therefore always the next memory instruction to commit.

Data-port acceptance
--------------------

ARREADY, AWREADY and WREADY are decided from registered state alone, and a
request presented while its ready is high is accepted in that cycle. Program
order comes from three registers: a load waited in the previous cycle, a
store half (an AW, or a W that is not a burst beat) waited in the previous
cycle, and which of the two is older. A valid that waits is older than one
that rises later, and the core contract guarantees that a load's AR and a
store's AW or W are never first presented in the same cycle.

The readies follow the rules below.

* ARREADY is high when no older store half waits, no hold entry is
  incomplete, no read is held, the hold buffer, the read tracker and the
  system read queue each have room, and the common conditions hold.
* AWREADY and WREADY are high for a new store when no older load waits, no
  hold entry is incomplete, the hold buffer and the posted-response queue
  each have room, and the common conditions hold.
* While an entry is incomplete, the ready of its missing half is high
  whenever the gate is out of reset, not frozen and not in a core flush.
* During the extra W beats of an illegal write burst only WREADY is high.

The common conditions are the registered enable, no freeze, no core flush,
no extra burst beats and an open sequence window. A load is never refused
for its class, because it needs room both in the hold buffer and in the
system read queue before its class is known. For the same reason a load is
refused while any read is held, whatever its ARID, which keeps the same-ID
order of held reads.

A store's first half allocates its hold entry and takes the sequence number.
The AW fields (address, size, burst, lock, cache, prot, ID, class) and the W
fields (data and strobes) are written by clock gates of their own, in the
cycle of each half. An entry that has one half only is incomplete, and the
gate keeps a register for it and one for the half it has. The incomplete
entry is always the youngest, because nothing else is accepted meanwhile,
so the second half fills the entry before the tail. The posted write
response is queued when the store is complete. For a burst the AW's length
and ID and the first W's WLAST are kept until then.

A load and a store that start in the same cycle break the contract. The load
is then ordered first, gets its sequence number and read tracker slot, and
is answered with SLVERR from the slot without entering the hold buffer or the
system read queue, so the hold buffer still takes one entry per cycle and
the window check serves the AW. The store takes the next number and is
handled as any other store. The clash is registered and reported on the
protocol source in the next cycle with the load's address, which a register
of its own keeps (see Collector sources). The order is kept through a freeze
and cleared by a core flush.

Every ready and valid of the gate, on both sides, is low from the first clock
edge that samples ``rst_n`` low up to the first edge that samples it high
again, so the readies rise one cycle after ``rst_n`` does. The readies come
from the registered enable alone and never from ``rst_n`` itself, so a
handshake on the first edge that samples ``rst_n`` low is discarded by the
reset.

Each accepted request gets the next 8-bit sequence number, which
``next_seq_o`` shows. Sequence numbers are
compared modulo 256, which keeps program order only while every number in use
lies less than 128 behind the next one. Acceptance therefore stops while the
hold buffer is not empty and ``next_seq - seq`` of its head entry, modulo 256,
is 127 or more. The head is the oldest entry, because the buffer is empty at
every resume and is filled in sequence order. A number outside the buffer
stays close to ``commit_mem_count_i``: an uncommitted one is bounded by the
contract's four requests in flight and the shadow state's nine records, and a
committed log entry is freed within the log depth in cycles. Without the stop,
a committed write that the system neither takes nor answers while 128 younger
loads are accepted would count as uncommitted again, lose its commit turn and
be discarded by the next freeze. The test reads registers only (the next
number and the head entry's payload), so the readies still depend on no
input of the same cycle.

The posted write response (OKAY, BID equal to the core's AWID) enters the
response queue in the cycle the store is complete and is shown one cycle
later.
For an illegal burst write the W beats after the first are accepted and
discarded until the beat with WLAST or the AWLEN+1th beat, and the response is
queued after that beat.

Hold buffer
-----------

The hold buffer has four entries in program order, each a single-beat write or
a held read. It is a circular buffer with three pointers: the tail allocates,
the release pointer marks the oldest unreleased entry, and the head frees the
oldest entry. Entries are released strictly in order, one per cycle. A read
leaves the buffer when it is released, because the read tracker follows its
response. A write stays until its system write response returns, because it
must keep forwarding its data until then.

The per-entry state is listed in the table below. Control bits are reset,
payload fields are not. The same holds for the fields of the compare delay
line, which are read only with their stage's valid bit, and for the
registered log answer, which is read only with its seen bit.

================  ============================================================
Field             Meaning
================  ============================================================
valid             Entry allocated
released          Sent, answered locally, taken by replay, or discarded
done              No system response outstanding
cmp_ok, cmp_bad   Compare result, set in t+4 after the acceptance cycle, or
                  after the second half's cycle for a store taken in halves,
                  and in t+1 in the voted build
cmp_half          One half of a store taken in halves compared equal
checked           Store record checked (writes only)
committed         Sequence number older than ``commit_mem_count_i``
write, device,    Request class
illegal
seq, order        Sequence number and write ordinal
address, size,    Request payload, ``data`` and ``strb`` for writes
burst, lock,
cache, prot, id,
data, strb, slot
================  ============================================================

Store records are matched to write entries by count. Each write entry takes the
running count of accepted writes as its ordinal. Each ``store_checked_i`` pulse
advances a second count, and a write entry is checked once that count has
passed its ordinal, whether the pulse came before or after the write was
accepted. Illegal writes take an ordinal too, because their store records are
checked like any other. At resume the check count is set level with the write
count, so pulses of stores that were never accepted are dropped with the
rollback.

The release decision is made from registered entry state, ``commit_mem_count_i``
and ``replay_seq_i``. A released write puts its entry index into two 2-entry
queues, one for AW and one for W, and ``m_data_aw*`` and ``m_data_w*`` are read
from the entry at the head index. This is safe because a released write stays
in the buffer until its write response, which the system gives only after both
handshakes. A released read is written into the 2-entry system read queue.
A held read needs the read queue empty and is not released in a cycle in which
a normal read is accepted, so the two share one push port. All system writes
use AWID 0 and single beats, so two writes can never pass each other. A device
access waits while any released write has not received its response.

The system write response belongs to the oldest released write without one. A
response other than OKAY pulses ``src_wr_buserr_o`` one cycle later, with the
write's address in ``src_wr_buserr_info_o``. That address, and the address of
``src_protocol_o`` for the data port, are read from the entry in the pulse
cycle through a registered index. The entry cannot have been popped and
allocated again by then, because its done flag was set only at the event. Both
words are valid only in the pulse cycle.

Forwarding
----------

A normal read is checked against every write entry that is valid, legal and
still without its system write response. All of them are older than the read
and complete, because writes are accepted in order and no read is accepted
while an entry is incomplete. The word address (bits [31:2]) must match. For each byte lane the
youngest matching write whose strobe covers the lane supplies the byte. The
lookup runs in the acceptance cycle, and the forwarded bytes and their mask are
stored in the read's tracker slot. When the read data returns, lanes in the mask
keep the forwarded byte and the others take the system byte. A fully covered
read is still sent to the system. A normal read held during replay keeps the
bytes forwarded at its acceptance, because the system can only have received
the same bytes since. Device reads are not forwarded to, because they are sent
only after every older write has completed.

Read tracker and response order
-------------------------------

The read tracker has four slots, allocated in acceptance order for every data
read, whether it is sent at once, held, answered locally or taken by replay.
A system read beat belongs to the oldest slot that was sent with the same ID and
has not received its data. Toward the core, slots are answered strictly in
acceptance order, one beat per cycle, from the head slot once its data is
present. This is stronger than AXI same-ID order, and it places answers made
inside the gate (local SLVERR and replay) after every older read without any
per-ID counting. ``m_data_rready`` is always high outside reset, because every
sent read has storage in its slot.

A read is never sent while an older read with the same ARID is still held.
No read is accepted while any read is held, and held reads are sent in
order. System beats are therefore matched to slots in issue
order. An answer made inside the gate can never be overtaken, because delivery
follows acceptance order.

An illegal read is answered with ARLEN+1 beats of SLVERR, data 0 and RLAST on
the last beat. A read is answered with a non-OKAY response when the system
returns one, when its logged response was an error, or when it was answered
locally. In each case bit ``seq mod 16`` of ``load_err_vec_o`` is set in the
cycle after the core accepts the first beat of the response, unless the read
has committed by then. The head slot drives the core response signals
directly, from registers that do not change while the beat waits.

Each bit serves every sixteenth number, and it is set exactly when an
uncommitted number with its index was answered with an error. The bit is
cleared when its number is given to a request, in the cycle after the number
commits, and at resume, when every uncommitted request has been discarded.
A load and a store that start in the same cycle clear the bits of both
numbers.
The committed count moves by at most one per cycle, so the gate finds the
number that committed from its registered copy of the count's low four bits.
At most 12 numbers younger than a load that can still trap are given before
that load commits, so no younger number shares its bit. Before the load
retires, only the other three requests in flight of the contract can be
younger, because records retire in program order. Once its trap record has
retired, no request after the load was accepted, and the younger numbers
belong to at most eight records behind it in the shadow state's nine records
and to four requests in flight. The checker keeps every uncommitted number
that was answered with an error until it commits, and checks that its bit
stays set (``a_load_err_kept``) and that no number is given on that bit
meanwhile (``a_load_err_span``). In the triple build the committed count can
run ahead of ``next_seq_o``, because the shadow state counts a request in the
data input queue as taken. A load that faults before any
request reads the bit of the committed count, a number no request holds, and
finds it clear (``a_load_err_none_open``). A committed read that is answered
late, such as a load that retired before its data, sets no bit. Unit tests
``gate_load_err_reuse``, ``gate_load_err_early_fault``,
``gate_load_err_rollback`` and ``gate_load_err_late`` drive these cases, and
the gate proof shows at reduced size that the bit of an uncommitted read is
kept until its number commits (``a_load_error_kept``) and that no other bit
is set (``a_load_error_only``, see Formal Proofs).

Instruction port
----------------

A fetch in a window with a legal shape and no overlap is written into a
2-entry system queue in the acceptance cycle and appears on ``m_instr_ar*`` in
the next cycle. Any other fetch is held in a single register. While it is held
no younger fetch is accepted. A held fetch that needs the compare waits for
``cmp_eq_instr_ar_i`` in t+3. It is then sent, or, for an illegal shape,
answered locally with ARLEN+1 beats of SLVERR once every older fetch has been
answered, and the protocol source is raised with its address. Because no
younger fetch is accepted until the last SLVERR beat has entered the response
queue, the local answer cannot be overtaken.

A fetch overlaps a write entry when the write has no system response yet and
lies in the fetch's 64-byte start block or the next block of the same page.
Because a legal burst covers at most 64 bytes, this test never misses an
overlap. It can hold a fetch that comes within one block of a pending store.
The test is repeated every cycle while the fetch is held. The held fetch and
an incoming fetch share one test, because no fetch is accepted while one is
held.

From cycle t+5 on, only write entries whose store record has been checked
can hold the fetch. A store that core 0 retires in cycle t or earlier is
checked in the entry by t+5 (``store_checked_i`` in t+3, the check credit in
t+4, the entry flag in t+5), so the fetch still waits for every store that
it must see. A write whose store has not retired by t may belong to a record
past the fetch-ahead bound, which the core retires only after a beat of this
fetch. Waiting for such a write would stop both cores with the gate idle.
The compare stages of a held fetch are cleared when it is released, so that
a fetch released early does not set the flags of the next held one. The
held fetch's state, class and compare flags and its local answer beat count
are reset. Its request fields are payload, loaded through a clock gate in
the acceptance cycle and read only while the held flag is set.

System read data passes through a 2-entry queue to the core. While
``wq_high_i`` is high, no new beat is shown to the core, and a beat already
shown stays valid until accepted. At most four fetches are outstanding.

Latencies
---------

The table below gives the latencies of the gate with every queue empty and
every ready high. Cycle t is the handshake with core 0 or, for responses, the
system handshake.

======================================  ========================================
Path                                    Latency
======================================  ========================================
Normal read or fetch to system AR       1 cycle
Device read to system AR                5 cycles (compare in t+3, registered
                                        in t+4, queued in t+4)
Any data read during replay, not        5 cycles, as a device read
logged
Write to system AW and W                max(t+5, c+3, m+1), where c is the
                                        cycle of its ``store_checked_i`` pulse
                                        and m the first cycle in which
                                        ``commit_mem_count_i`` has reached its
                                        sequence number
Held fetch to system AR                 5 cycles, or 6 when only writes
                                        without a checked store record
                                        overlap it
Posted write response                   1 cycle
System data read beat to core           1 cycle, once all older reads are
                                        answered
System fetch beat to core               1 cycle
Local SLVERR of a data read             1 cycle after its release decision
                                        (t+5 from acceptance)
Local SLVERR of a fetch                 2 cycles after the compare result is
                                        registered (t+6 from acceptance)
Replay answer to core                   2 cycles after the request is first
                                        shown on ``rq_*``
======================================  ========================================

Every channel accepts one request per cycle when nothing is held and the
queues are not full. No ready toward the core depends combinationally on a
system-side ready.

The check term of a write counts the pulse in c, the check credit in c+1,
the entry's check flag in c+2 and the release decision in the same cycle, so
the write is on the system channels in c+3. The check flag of an entry is set
no earlier than the cycle after its allocation.

In the voted build (parameter ``VOTED`` set, see Commit gate in triple use)
the compare result of a request is taken in its acceptance cycle, so every
latency above that waits for the compare is three cycles shorter, writes
included. A device read and a held fetch reach the system AR in 2 cycles,
and the local SLVERR of a data read and of a fetch starts in t+2 and t+3
from acceptance. The first term of a write is t+3, because the entry's
check flag, set at the earliest in the cycle after the
allocation, is then the later of the two flags. A held fetch that overlaps
only writes without a checked store record still leaves in 6 cycles,
because the store checks keep their timing.

The commit term of a voted write is also met once ``commit_mem_count_i``
has passed the write's sequence number. The shadow state can commit a voted
store in the cycle in which the entry's check flag is set, and waiting for
the entry's committed flag, which follows the count one cycle later, would
add that cycle to the release. In both builds the release pointer stays on
the tail while every entry of a full hold buffer is released, so it already
rests on the next write allocated there, which the voted build can release
two cycles after the take. Both points keep the write rule of Voted release
in Kaslo-DCLS Interface Specification exact behind older loads and with a
full hold buffer.

Freeze, drain and resume
------------------------

The gate is frozen from the cycle ``mm_valid_i`` is high, and while
``freeze_i`` is high, until the ``resume_i`` pulse. The pulse ends the freeze
whatever ``freeze_i`` shows in its own cycle. A ``freeze_i`` in the cycle after
the pulse freezes the gate again at once, so a rollback or escalation that
the sequencer or restore controller starts in a resume cycle lowers every
ready toward core 0 from the first cycle of its freeze, with or without a
core flush. Neither the sequencer nor the restore controller shows
``freeze_i`` in its resume cycle, so in the builds the pulse never meets a
freeze (``a_freeze_resume_apart``), and only the gate's unit bench reaches
that case.
While frozen:

* every ready toward core 0 is low and no new response is shown. A read beat,
  write response or fetch beat already shown stays, with its payload, until
  core 0 takes it or ``core_flush_i`` is high, and a beat taken then counts as
  one taken before the freeze. Every other response is dropped, an answer made
  inside the gate included;
* only committed hold entries are released, in order, under the normal rules,
  and device writes still wait for older write responses;
* requests already in a system queue are sent and complete;
* data of a logged device read that has not committed still goes to the I/O
  log by entry index, and any other read data is dropped;
* a held fetch is dropped.

From the second frozen cycle on, every unreleased hold entry that is not
committed is discarded, and the read tracker slot of every discarded read is
dropped. An incomplete store is never committed, so it is always discarded,
and the gate stops waiting for its missing half. The wait lets ``commit_mem_count_i`` settle, because the shadow state
may still commit in the first cycle of a freeze started by ``freeze_i``. The
hold buffer names the slots to drop, one bit per slot. A held read that has
committed keeps its slot, because it is still released and its system
response must be taken before the drain ends. A core can commit such a read
by retiring a load before its data, which the contract allows.

``drain_done_o`` is a register that is high when the hold buffer and the read
tracker are empty and no fetch is outstanding. ``core_flush_i`` clears the posted-response queue, the
fetch response queue, the acceptance-order state, the compare delay lines, the
held fetch and any illegal-burst write beats still expected. An incomplete
store is marked released and done, so it leaves the hold buffer. Read tracker slots
are not cleared, because they still wait for system data, and while frozen each
answered slot is dropped as it reaches the head, unless its beat is still
shown. After an escalation core 0 is halted and never reset, so a shown
response stays until the core takes it (unit test
``gate_freeze_shown_response``). ``resume_i`` sets
the next sequence number to ``commit_mem_count_i`` and leaves the freeze.

I/O log record and replay
-------------------------

A write or device read released while its sequence number is not committed is
logged. Normal reads are never logged, also when replay holds them. The commit
test compares the sequence number with ``commit_mem_count_i`` itself, so the
log receives its entries in sequence order and never an entry that is already
committed. ``log_push_o`` is a request, raised with the record fields taken
from the entry whenever a logged request meets every other release condition,
and the request is released in a cycle in which ``log_ready_i`` is also high. A read is recorded with strobes and data of zero, and the
read tracker keeps the index that ``log_push_idx_i`` gave in that cycle. For a
logged read, the returning beat is passed to ``log_resp_valid_o`` one cycle
after the system handshake, with that index, also while frozen.

The beat of a logged read whose sequence number has committed is not passed
to the log, because the log has freed the entry and a newer access may hold
its index. Its data still reaches the core when the core is owed it. A load
that retires before its data, as a load to x0 can, commits this way. Each
tracker slot keeps the full sequence number, and the commit test uses
``commit_mem_count_i`` in the handshake cycle. An entry that is current in
that cycle leaves the log no earlier than the edge at which the delayed write
lands, and no push can take its index in that cycle, because the log is not
ready while a response is written. A committed flag per slot, set from the
same test, keeps the slot committed once the count has moved half the
sequence range past a read that the system holds that long.

While ``replay_active_i`` is high, every data read is held like a device read,
and ``replay_seq_i`` carries the sequence number of the log's replay entry. The
entry at the release pointer is placed against it as listed in the table
below.

====================================  ==========================================
Sequence number of the request        Action of the gate
====================================  ==========================================
Older than ``replay_seq_i``           Never logged, released under the normal
                                      rules (a write still waits for its
                                      commit turn)
Equal to ``replay_seq_i``             Shown on ``rq_*``, answered or dropped on
                                      a hit, match and done, otherwise held
Newer than ``replay_seq_i``           Held, and the log raises the departure
                                      source when it is shown on ``rq_*``
====================================  ==========================================

A request is shown on ``rq_*`` once it is eligible (compared, and checked for a
write) and not of an illegal shape, so a departure is only raised for an access
on which both copies agree. A difference between the copies is an ordinary
mismatch. For a read ``rq_strb_o`` is zero, as in its log record. The log's
hit, match and done flags are registered, and they are used in the next cycle
if the request shown has not changed. When the registered flags are hit, match
and done, a read is answered with ``rq_rdata_i`` and ``rq_rresp_i`` of that
cycle through the tracker, a write is dropped as complete, and ``rq_take_o`` is
pulsed. The data can be taken live because the log's replay entry does not
change until the take. ``m_data_rready`` is low in the cycle of any answer made
inside the gate, because that answer and a system beat share the data input of
the tracker slots. A hit without a match, or an entry whose data has not returned, is
held.

The gate relies on the log keeping the entry at its replay pointer until the
gate has taken it. If the entry left the log earlier, replay would end and the
gate would send the request again.

Collector sources
-----------------

The gate raises the sources below, each as a one-cycle pulse with an address
in the information word.

===================  ==========================================================
Source               Raised when
===================  ==========================================================
Write bus error      A system write response is not OKAY
Protocol violation   An illegal request compared equal and was answered
                     locally (data port) or its local answer started
                     (instruction port), or a load and a store started in
                     the same cycle (data port, the cycle after)
===================  ==========================================================

Protocol reports that fall in the same cycle are made one per cycle, in the
order local answer of the hold buffer, clash, fetch. The hold buffer's
report goes first, because its address is read from the entry in the pulse
cycle. A waiting clash keeps the load's address in its register until the
next clash, and a waiting fetch keeps its address until its next local
answer starts. Two clashes in consecutive cycles that both wait behind local
answers of the hold buffer are reported once, with the second load's
address.

Verification
------------

The bound checker ``ksl_commit_gate_sva`` carries concurrent assertions on
every handshake on both sides (valid held until ready, payload stable), which
toward the core hold through a freeze until the core flush, on no response
first shown while frozen, on idle
ports after a sampled reset, on acceptance order and paired AW and W
acceptance, on a load taken with a starting store being answered locally
and reported on the protocol source (``a_s_clash_protocol``), on AWID 0 and
single beats toward the system, on at most four outstanding reads and writes
per port, on the hold-buffer and tracker counts,
on release only after the compare and the store check, on no uncommitted
release while frozen, on device releases behind older write responses, on a
write leaving only in its commit turn, on every read being held during replay,
on no request at or after the replay entry being sent during replay, on the
response order toward the core, on the hold buffer's head lying less than 128
numbers behind the next sequence number (``a_seq_window``), on no number
being given on the bit of an uncommitted number answered with an error, and
on that bit staying set until the number commits (``a_load_err_span``,
``a_load_err_kept``),
on a clear load error bit at the committed count while no later number is
given (``a_load_err_none_open``), on no system read being open once a frozen gate reports its drain done
(``a_drain_reads_closed``), and on the log response path. For the last, the
checker follows every system data read from the request queue to its
response, with the sequence number and index of a logged one. A log write
must belong to a logged read that had not committed at its system handshake
(``a_log_resp_uncommitted``) and name the entry that still holds that read
(``a_log_resp_entry``), and every such read's data must be written
(``a_log_resp_kept``). A reset check starts at the first edge
that samples ``rst_n`` low, never before it. The checker is bound with the
gate's ``VOTED`` parameter, so the compare timing of its own release checks
(``a_agree_*``) follows the build, and they are on in both builds.

I/O log
=======

Recording
---------

The log is a FIFO of ``KSL_LOG_DEPTH`` (5) entries in sequence-number order.
The gate raises ``push_i`` for a write or device read that is ready to leave
for the system with a sequence number that has not committed, and the entry is
written, and the access released, in a cycle in which ``ready_o`` is also high.
``ready_o`` is low when the log is full, in a cycle with
``resp_valid_i`` high, and in every cycle in which ``rst_n`` is low, and high in
the first cycle in which ``rst_n`` is high again. The response cycle is
excluded because the request and the response share one data input of the
entries. The entry index is ``push_idx_o`` in the same cycle. Indices run from 0
to 4 and wrap explicitly, because the depth is not a power of two. A logged
read's response is written by index from ``resp_valid_i``, also while the gate
is frozen, and marks the entry as arrived.

The head entry leaves the log while its sequence number is older than
``commit_mem_count_i``. Sequence numbers are compared modulo 256 within a
window of 128: ``a`` is older than ``b`` when ``(b - a) mod 256`` lies in 1 to
127. One entry leaves per cycle.

The fields kept in an entry are given below. Payloads carry no reset. The
kind bits, the arrival flags and the pointers are reset, because the kind
decides the done flag and the meaning of the data field.

========  ======  ==========================================================
Field     Bits    Content
========  ======  ==========================================================
seq       8       Sequence number of the access
kind      1       0 read, 1 write
addr      32      Address
size      3       AXI size
strb      4       Strobes, as given by the gate
data      32      Write data of a write, read data of a read's response
rresp     2       Response code of the logged response
========  ======  ==========================================================

The AXI ID is not stored, because a replayed read is answered with the ID of
its re-executed request. A write has no response data and a read has no write
data, so one data field serves both. ``resp_valid_i`` must therefore name a
read entry that is still in the log. A logged read whose load commits before
its response, as a load that retires before its data can, has left the log,
and the gate must drop its response, because a newer entry may already hold
the same index. Each entry loads through two clock gates, one for the request
fields other than the kind and one for the data field and response code. The
kind bit is a reset register with a load enable. A push loads an unused
response code, which a read's response replaces before the entry is marked
arrived, and a write never reads it.

Depth
-----

An entry takes a place in the log from its push to the cycle in which
``commit_mem_count_i`` passes its sequence number, one cycle after its record
is sealed. In that cycle a push can take its place, so the depth must cover
every entry that is pushed by cycle *c* and sealed in *c* or later. The
latencies that the count rests on are given below, for a data request
accepted, or a record retired, by core 0 in cycle *t*.

=========================================  ====================  ===================
Event                                      Cycle                 Source
=========================================  ====================  ===================
Earliest push of a write or device read    *t+4*                 Compare result
                                                                 registered in *t+4*
Next read accepted after a held read       The cycle after its   Port timing
                                           release, *t+5* at     (interface
                                           the earliest          specification)
Record seen by the shadow state            *t+3*                 Data Path Timing
Instruction, load or store sealed          Arrival of the next   Commit
                                           record
Trap entry or ``wfi`` sealed, halt passed  One cycle after its   Commit
                                           arrival
Replayed store sealed, at the earliest     Two cycles after the  Commit
                                           replay entry passes
                                           it
Count passes the sequence number           Seal plus 1           Registered count
=========================================  ====================  ===================

A record is sealed by its own rule as long as no replayed store holds the
seal point. Each rule gives a later record a later cycle, and the seal point
takes one record per cycle, so it never falls behind the arriving records.
A trap entry is sealed in the cycle after it arrives, which is no later than
an instruction whose successor arrives in the next cycle, so trap entries
retired among logged accesses hold no record open.

Two release rules of the gate shape the log's contents. A write is released
only as the next memory instruction to commit, so the log holds at most one
uncommitted write, and it is the oldest entry. Every device read is held
until its compare result, and no read is accepted while a read is held, so
device reads are pushed at least five cycles apart. During a replay every
read is held, and the reads that the log answers are taken at the same
spacing.

Without a replay hold, the entries in the log in cycle *c* fall into the two
disjoint groups below.

* Group A holds the accesses accepted by cycle *c-4* whose records retire
  after *c-4*. The core contract allows four data requests accepted and not
  retired at the end of a cycle, so A is at most 4.
* Group B holds the accesses whose records retired by *c-4*, and so arrived
  by *c-1*, and are not sealed before *c*. Every record retired by *c-4*
  except the last has its successor arrived by *c-1* and is sealed by then.
  The last one is open in *c* if its successor retires after *c-4*, or if it
  is a trap entry retired in *c-4*, which is a logged access only as the load
  access fault of a logged read. B is therefore at most 1.

Outside a replay the log holds at most 5 entries. A conforming core reaches
that count as follows. A device read D0 is pushed in cycle *p*, is answered
and retires, and the next record is that of a device load D1 whose data the
device holds back. D1 to D4 are accepted in *p+1*, *p+6*, *p+11* and *p+16*,
each in the cycle after the release of the one before, and none of them
retires while D1 waits. In *p+20* the log holds D0, which its unretired
successor keeps open, and the four reads that the contract allows in flight.

During a replay the shadow state holds a re-executed store at the seal point
until two cycles after the replay entry passes it, and the records behind it
wait, so group B can hold more than one entry. Let the take that ends the
hold be in cycle *T*. The store is sealed in *T+2* at the earliest and the
record *p* places behind it in *T+2+p*. The store and at most 8 records
behind it reach the record queue before the lag ends (Queue depths), so from
*T+11* on both groups are bounded as outside a replay. Up to *T+10* the
count stays lower, for the reasons below.

* No entry is pushed before the last take of the replay, because the gate
  holds every access younger than the replay entry and a taken entry is not
  logged again. Until then the log holds no more than at the rollback, which
  is at most 5.
* After the last take the log holds the replay reads that are still open and
  new device reads, with the store until its seal. A new read is pushed in
  the cycle after the last take only if it waited behind the store as the
  last replay entry, and otherwise five cycles after the last take. Because
  of the five-cycle spacing, the log holds at most 3 entries in the cycles
  after the last take up to *T+10*.

The bound is therefore 5 entries, reached outside a replay, and
``KSL_LOG_DEPTH`` is 5, with no spare entry. The count must be made again
when the contract's requests in flight, the spacing of held reads, the
record queue's bound or the two cycles from the take to the seal change.

A store that waits for acceptance adds no entry, because the contract places
its retire after both of its handshakes. A freeze adds none either, because
no uncommitted access is released while the gate is frozen.

The unit bench fills the log to the depth and pushes one entry past it
(``log_fifo``). ``log_replay_hold`` drives the sequences above at the log's
ports, with reads five cycles apart: an open store and four reads fill the
log, a rollback replays all five entries, and two new reads follow the last
take. It checks that the log takes every push. The top-level test
``top_model_log_full`` counts the entries outside a replay, and in a
replayed device store followed by device loads to x0, with the stand-ins
holding the first record after the resume (``resume_hold``) so that fetch
and data requests run ahead of it.

The bound holds when the cores keep the core contract. The checker asserts
it (``a_depth_bound``): a push request never meets a full log unless the
head leaves in the same cycle. ``ready_o`` follows the count alone, so such
a push waits one cycle for the place that the head frees. A core outside the
contract can fill the log, and the release then waits for ``ready_o``. That
wait cannot deadlock, because every entry older than the waiting access
commits without it, except the youngest, whose record may need the waiting
access as its next pc.

Replay
------

``replay_arm_i`` (the resume pulse) starts a replay when the log holds
entries. The replay entry is the head, and replay ends when every entry held
at arm time has been taken or has left the log. ``replay_active_o`` is
registered. It rises the cycle after ``replay_arm_i`` and falls the cycle after
the last take. The interrupt and NMI mask ``irq_mask_o`` follows
``replay_active_o`` and is also high in the cycle of ``replay_arm_i`` when an
entry is left to replay, because a core can sample its lines at the edge that
ends its resume cycle. A resume that leaves no entry to replay masks no cycle.
A second rollback re-arms the replay at the head, so entries still
uncommitted are replayed again.

While replay is active the gate presents its oldest held and compared request
on ``rq_*``, and the log answers in the same cycle as listed below.

=================  ===========================================================
Output             Value
=================  ===========================================================
``rq_hit_o``       Replay active, ``rq_valid_i``, and ``rq_seq_i`` equals the
                   replay entry's sequence number
``rq_match_o``     Kind, address, size and strobes equal, and for a write the
                   data equal
``rq_done_o``      1 for a write, the arrival flag for a read
``rq_rdata_o``     Logged read data of the replay entry
``rq_rresp_o``     Logged response code of the replay entry
=================  ===========================================================

``replay_seq_o`` carries the replay entry's sequence number, so that the gate
can send a request older than it without waiting for the log's answer.
``rq_take_i`` moves the replay pointer to the next entry. A request older
than the replay entry is not logged and gets no answer from the log.

The replay entry never leaves the log before it is taken. A load commits only
after its answer, and the shadow state holds a store at or after the replay
entry until the replay pointer has passed it (see Commit). If the replay entry
leaves anyway, its turn ends and the next entry becomes the replay entry. The
checker flags that case.

Departure
---------

A departure is raised on ``departure_o`` as a single registered pulse, once
per replay, for any of the cases below. It is not raised again until the next
``replay_arm_i``.

======  =======================================================================
Reason  Case
======  =======================================================================
1       ``rq_*`` has the replay entry's sequence number and a field differs
2       ``rq_seq_i`` is newer than the replay entry's sequence number
======  =======================================================================

Every read is held during a replay, so a re-executed read reaches the log
only on ``rq_*``. A normal read at a logged sequence number is compared there
like any other access and departs with reason 1 when it differs from the
entry.

The information word ``departure_info_o`` holds ``rq_seq_i`` in bits [7:0],
the replay entry's sequence number in bits [15:8] and the reason in bits
[19:16]. Other bits are 0.

Shadow state
============

Commit
------

The unit takes the compare unit's retire stream of cycle t+3. A checked record
enters a record queue of 9 entries. A record commits when it is sealed, in
program order, at most one record per cycle, by the rules below. Sealing waits
neither for the SRAM port nor for the head of the queue. ``commit_mem_count_o``
and ``nmi_taken_o`` follow the sealed records at once. The SRAM words, the
protected pc, count, mtvec and mstatus flops and the unshadowed-CSR source
follow when a sealed record leaves the head of the queue, in the same order.

==============================  ===============================================
Record                          Sealed when
==============================  ===============================================
Instruction                     The next record (of any kind) arrives with
                                ``rec_pc_eq_i``. The committed pc is that
                                record's pc.
Store (non-trapping)            As an instruction, and its sequence number,
                                the committed memory count before it, is older
                                than ``next_seq_i``. While
                                ``replay_active_i`` is high it must also be
                                older than ``replay_seq_i``.
WFI (``0x10500073``)            At once, with pc + 4
Trap entry (cause not HALT)     At once
Halt record (cause ``0x3F``)    Never. It confirms the record before it and
                                passes the seal point without an update.
==============================  ===============================================

Sealing stops in the first cycle of ``diff_any_i``, ``mm_valid_i`` or
``freeze_i``, and at a valid record that is not checked. Nothing after that
point is sealed until ``commit_enable_i`` has been low, which drops the open
(unsealed) records, and rises again. While ``commit_enable_i`` is low every
record is ignored.

A sealed record stays in the queue until the head of the record queue has
written its SRAM words, one word per port cycle, and leaves the head with its
last word. These writes go on whatever the stop terms and ``commit_enable_i``
are, so a sealed record is never dropped. The protected flops are updated
when the record leaves the head. A trap entry at the head therefore takes its
vector from the mtvec flops after every older record has updated them, and
the restore, which waits for the head to empty, reads the pc and flops of the
last sealed record. The seal point reads only the kind and the next-equal bit
of a record.

A sealed record makes the updates listed in the following table, the
committed memory count and ``nmi_taken_o`` at the seal, every other update at
the head. A record writes at most one GPR and one CSR, and a trap entry writes
three CSR words.

=====================  ========================================================
Record                 Updates
=====================  ========================================================
Any                    pc, committed instruction count + 1
rd not x0, no trap     GPR word rd = rd value
Table CSR write        CSR word = new value. mstatus also loads MIE, MPIE and
                       MPP into the flops, mtvec also loads the mtvec flops.
Other CSR write        Unshadowed-CSR source, CSR address as information
Load or store          Committed memory count + 1
Trap entry             mepc = record pc, mcause = {cause[7], 24'b0,
                       cause[6:0]}, mtval = record CSR value, MPIE = MIE,
                       MIE = 0, MPP = 3
Trap, cause 5          Committed memory count + 1 when ``load_err_vec_i`` bit
                       (count mod 16) is set
NMI entry (``0xFF``)   As a trap entry, next pc ``NMI_VECTOR``,
                       ``nmi_taken_o`` pulse
mret (``0x30200073``)  MIE = MPIE, MPIE = 1, MPP = 3, unless the record writes
                       mstatus itself
=====================  ========================================================

The trap vector is ``{mtvec[31:2], 2'b00}``, plus ``4 * cause[6:0]`` when
mtvec[1:0] is 1 and the cause is an interrupt. Loads and stores are decoded
from the instruction field (RV32I LOAD and STORE opcodes, c.lw, c.sw, c.lwsp,
c.swsp). The pc resets to ``RESET_VECTOR`` and every SRAM word to the zero
codeword, so a rollback before the first commit restores the state at reset.

The store rule for replay keeps a re-executed store from committing while its
write is still to be matched. Otherwise the committed count could pass the
store's sequence number, the log would free the entry, and the gate would send
the write a second time.

``store_checked_o`` is high, combinationally, in the cycle a checked,
non-trapping store record arrives, whether or not it later commits.

The unit has two parameters, ``NMI_VECTOR`` and ``RESET_VECTOR``, both set
from the top level. ``replay_active_i`` and ``replay_seq_i`` come from the
I/O log's ``replay_active_o`` and ``replay_seq_o``.

The commit latencies are given below. A commit is visible when
``commit_mem_count_o`` and ``nmi_taken_o`` show it.

=============================  ==============================================
Record                         Commit visible at the outputs
=============================  ==============================================
Instruction or store           1 cycle after its confirming record is seen
WFI                            2 cycles after the record is seen
Trap entry                     2 cycles after the record is seen
=============================  ==============================================

These figures hold when no older record waits in the queue. A committed
record's SRAM words are written from the head of the record queue, from the
cycle after the commit on, one word in each cycle that the port grants.
``commit_pc_o`` and ``commit_count_o`` show the record in the cycle after it
leaves the head.

Storage map
-----------

Every SRAM word holds one 39-bit codeword in bits [38:0]. Bits [63:39] are
written as 0 and are not read. The word map is given below.

==========  ============================================================
Word        Content
==========  ============================================================
0           Unused (written with the zero codeword, scrubbed)
1 to 31     GPR x1 to x31
32 to 40    CSR table: mstatus, mie, mtvec, mscratch, mepc, mcause,
            mtval, mirqen0, mirqen1
41 to 61    Unused (written with the zero codeword, scrubbed)
62, 63      Self-test words, never scrubbed
==========  ============================================================

After reset the unit writes the zero codeword to all 64 words, one per cycle,
so that scrub and restore never read the power-up contents of the macro.
``wq_high_o`` is held high during this fill and in the cycle after it.

The protected flops are listed in the following table. Each holds its value
with seven check bits of the same code, mstatus with its four bits padded to
32 with zeros.

=========  =====  ================  ==========================================
Flop word  Index  Reset             Updated by a record leaving the head
=========  =====  ================  ==========================================
pc         0      ``RESET_VECTOR``  Every record except a halt
count      1      0                 Every record except a halt
mtvec      2      0                 CSR write to mtvec
mstatus    3      MPP = 3           Trap entry, mret, CSR write to mstatus
=========  =====  ================  ==========================================

The flop words are decoded where they are read, as listed below. A
correctable error in the count, mtvec or mstatus word is written back
corrected in the next cycle in which that word is decoded, unless the word is
being updated, and it is reported once. An uncorrectable error in one of them
is reported once until the word is checked clean. An error in the pc word is
reported by each restore that reads it and stays until the next record that
leaves the head rewrites the word.

=========  ====================================================================
Flop word  Decoded
=========  ====================================================================
pc         Only in the pc slot of the restore read-out, by the SRAM decoder.
           The pc is rewritten by every record that leaves the head, and the
           value read by the restore is corrected on the fly like an SRAM
           word.
count      By the decoder shared with mtvec, in every cycle in which that
           decoder does not take mtvec, ahead of the increment
mtvec      By the shared decoder, while a trap entry at the head waits for
           its vector, and in every second cycle without a sealed record
mstatus    Every cycle, by its own decoder for a 4-bit word
=========  ====================================================================

No record leaves the head in a cycle in which the shared decoder takes mtvec,
so the count is always decoded when it is incremented. The shared decoder's
select is a register, set from the next queue state, so it takes mtvec in the
first cycle in which a trap entry is at the head. The vector is registered in
that cycle, and the trap entry, which needs three port cycles, leaves the
head no later than without the wait. An error in mtvec is found at the latest
when the next trap entry reaches the head or no sealed record is left.
The mstatus decoder treats its 28 unstored data bits as zero and never
corrects them, so a syndrome that names one of them is reported as
uncorrectable. Single and double errors are handled as in a full word.

The pc encoder also encodes ``RESET_VECTOR`` while reset is held, and the
head-write encoder also encodes the self-test pattern while the head has no
word to write.

``commit_pc_o`` and ``commit_count_o`` show the stored data bits of the pc and
count words without correction. They are status outputs that nothing inside
Kaslo-DCLS reads.

No update reads the SRAM, so a value still waiting at the head of the record
queue is never missed.

SRAM port
---------

The head of the record queue writes the sealed record's SRAM words straight
to the macro, one word per cycle in which the port grants it, through one
encoder. The words are written in the order listed below, and a sealed record
without a word leaves the head in one cycle without a port access. The head
word and its data are held until the port takes them.

==================  ==================================  =====================
Record              Words in order                      Port cycles
==================  ==================================  =====================
rd write only       GPR word                            1
Table CSR only      CSR word                            1
rd and table CSR    GPR word, then CSR word             2
Trap entry          mepc, mcause, mtval                 3
Any other           None                                0
==================  ==================================  =====================

``wq_high_o`` is registered and is high in the cycle after the record queue's
next fill reaches 2 records, and in every cycle after a cycle of the reset
fill. The gate withholds
instruction read data toward core 0 in every cycle in which ``wq_high_o`` is
high, except a beat that it has already shown.

A store never waits for its write to be accepted, because a conforming core
retires it no earlier than the cycle after acceptance. A record therefore
waits for its seal only for its confirming record, for a trap entry's vector
(one cycle) and, during replay, for the log to take a re-executed store. A
sealed record waits at the head only for the SRAM port.

The SRAM port serves one user per cycle in the order of the following table.

========  ==================================  ================================
Priority  User                                Access
========  ==================================  ================================
1         Reset fill                          Write
2         Error injection, write and check    Write, then read
3         Self-test check read                Read
4         Restore read-out                    Read
5         Head write of the record queue      Write
6         Scrub write-back                    Write, only with no head word
7         Error injection, first read         Read, only with no head word
8         Scrub read                          Read, only with no head word
9         Self-test write                     Write, only with no head word
                                              and no scrub in flight
========  ==================================  ================================

Read data is registered in the cycle after the read, before the decoder, and
decoded and corrected in the next cycle, so a read issued in cycle k is
available in cycle k+2. The register is placed ahead of the decoder because
the macro's clock-to-output delay (about 5.3 ns at the slow corner) leaves
too little of the cycle for the syndrome and the correction.

Queue depths
------------

The record queue counts a sealed record until its last word is written. The
throttle therefore counts records that wait for the port as well as open
ones, and the bound below does not depend on how fast the head writes. It
is sized for sealing that is held for as long as records arrive, as during
replay when a store waits for the log. Records then arrive until the
retire-after-fetch rule of the core contract stops the cores. The terms of
the bound are listed in the table below, counted from the first cycle
*s* in which ``wq_high_o`` is high because the record queue holds 2 records.

==========================================  =======  =======
Term                                        Cycles   Records
==========================================  =======  =======
Watermark, records queued in cycle *s*               2
Compare, records of core 0's cycles *s-3*   3        3
to *s-1*, seen in *s* to *s+2*
Throttle to core 0: the gate withholds      0        0
fetch data in *s*, so core 0 takes its
last beat in *s-1* at the latest
Throttle to core 1: core 1 takes the same   2        0
beats two cycles later and retires the
same records two cycles later
``RETIRE_AHEAD``, records after the last             4
beat
Sum                                                  9
==========================================  =======  =======

A record retired in the cycle of a beat is counted against the beat before
it, which is the reading that allows the most records. The record queue
therefore has 9 entries, and the 10th record of a held commit overflows it.

A beat shown in *s-1* stays shown while ``wq_high_o`` is high. It needs no
term of its own, because the core contract keeps the instruction port's RREADY
high, so the core takes the beat in *s-1*.

A queued record keeps the fields listed below, 110 bits in all. A record with
a register and a CSR write keeps both values in its one entry, because split
records would need twice the entries behind the watermark. The seal point
reads the kind and next-equal fields. The head reads every field except the
next-equal bit. A trap entry keeps its own pc (for mepc) in fields that it
does not otherwise use.

============  ====  ========================================================
Field         Bits  Content
============  ====  ========================================================
pc            32    The record's own pc for ``wfi``, otherwise the pc of the
                    next record. Not used for a trap entry.
Next equal    1     The next record's pc field compared equal in both copies
rd            5     Destination register, x0 when none and for a halt, pc
                    bits 7 to 3 of a trap entry
rd data       32    Register value, or the cause in bits 7 to 0 and pc bits
                    31 to 8 of a trap entry
CSR code      4     Table index 0 to 8, 14 for an unshadowed CSR, 15 for none,
                    8 plus pc bits 2 to 0 for a trap entry
CSR data      32    New CSR value, the address of an unshadowed CSR, or the
                    mtval of a trap entry
Kind          4     Instruction, load, store, ``wfi``, ``mret``, halt, or a
                    trap entry (NMI, load access fault or other), with bit 3
                    set for a trap entry
============  ====  ========================================================

The pc field and the next-equal bit of a record that does not confirm itself
are written when the next record arrives, so the record at the seal point
holds its own confirmation and the head finds the committed pc in the
record's own entry.

A checked record that arrives while the record queue holds 9 records raises
the write-queue overflow source (5) with information word 0. The record is
dropped, and sealing stops as for an unchecked record. Neither the open
records nor later ones are sealed, the sealed records are still written, and
the shadow state ends at the last sealed record. The open records are dropped
when ``commit_enable_i`` goes low, and sealing resumes after it rises again,
so a rollback or restore restarts the cores from the last sealed record.

Log entries held by a conforming core
-------------------------------------

The I/O log frees an entry when ``commit_mem_count_o`` passes its sequence
number, in the cycle after the seal. The entries that a conforming core can
hold at once are counted in the I/O log's Depth section, from the seal timing
given here. A store that waits for acceptance adds no entry, because a device
read is released only after every older hold-buffer entry is released, so no
logged access is younger than an unaccepted store. The replay wait of a store
is counted there, because the records held behind it stay open after the
wait while new entries are pushed. A trap entry is sealed in the first cycle in which it is
at the seal point, so it keeps no younger record waiting.

Scrub
-----

When ``scrub_en_i`` is high, a scrub read is requested ``scrub_rate_i``
cycles after the previous request and issued in the next cycle the port is
free. A scrub takes four cycles from request to result when the port is free,
so rates below 4 give a read every four cycles. A request waits for the
previous scrub to finish. Words 0 to 61 are read in turn. A correctable
error is reported and the corrected codeword is written back. An
uncorrectable error is reported and the word is left as it is. The write-back
is cancelled when any other write reaches the same word, or any other read is
issued, between the scrub read and the write-back. The next pass then reads
the word again.

Error injection
---------------

``inj_valid_i`` flips the bits set in ``inj_flip_i`` in the stored codeword of
word ``inj_word_i``. The unit reads the word, writes it back with the bits
flipped in the next cycle, and reads it once more in the cycle after. That
check read reports its result like a scrub read, so a single flip gives a
correctable report and a double flip an uncorrectable one. A request that
arrives while an injection is in progress is ignored.

Self-test check
---------------

The self-test checks the shadow decoder through the port listed below. The
request follows a valid/ready handshake. ``st_ecc_valid_i`` and
``st_ecc_flip_i`` must be held until ``st_ecc_ready_o``, and ``st_ecc_ready_o``
does not depend on ``st_ecc_valid_i``.

====================  =====  ====  =========================================
Port                  Dir    Bits  Function
====================  =====  ====  =========================================
``st_ecc_valid_i``    in     1     Request
``st_ecc_ready_o``    out    1     Request accepted in this cycle when valid
``st_ecc_flip_i``     in     39    Codeword bits to flip
``st_ecc_done_o``     out    1     One-cycle answer pulse
``st_ecc_data_o``     out    32    Corrected data
``st_ecc_ce_o``       out    1     Correctable error, valid with the answer
``st_ecc_ue_o``       out    1     Uncorrectable error, valid with the answer
====================  =====  ====  =========================================

In the handshake cycle the unit writes the codeword of ``KSL_ST_ECC_PATTERN``
(``0xA5C3_0F96``), with the bits of ``st_ecc_flip_i`` flipped, into word 62.
It reads the word in the next cycle and gives the decoded result with
``st_ecc_done_o`` three cycles after the handshake. The write shares the
head-write encoder, and the read the one SRAM decoder.

``st_ecc_ready_o`` is high only in a cycle that no other user wants: the
head has no word to write, no restore or injection is running, no scrub is
between its read and its write-back, and no scrub read waits. The read takes
the next cycle ahead of the restore read-out, so nothing can reach word 62
between the write and the read. A restore that starts during a check is
therefore delayed by at most one cycle. The answer never counts in
``ce_count_o`` or ``ue_count_o`` and never raises ``src_ce_o`` or
``src_ue_o``. A reset drops a check in flight, and no answer follows it.

Restore read-out
----------------

``rs_start_i`` starts the read-out, or restarts it if one is running. The unit
first waits until no sealed record is left in the record queue, the write
queue is empty and no injection is between its read and its write, then streams 41 items on consecutive cycles with
``rs_valid_o``, in the order below. Data is corrected on the fly. An item with
an uncorrectable error is still sent, with ``rs_ue_o`` high in the same cycle.

=========  ========================  ================================  ========
Items      ``rs_kind_o``             ``rs_addr_o``                     Data
=========  ========================  ================================  ========
1 to 31    ``KSL_RS_GPR``            Register number 1 to 31           Word
32 to 40   ``KSL_RS_CSR``            CSR address, in table order       Word
41         ``KSL_RS_PC``             0, with ``rs_last_o``             pc flop
=========  ========================  ================================  ========

The mstatus item carries the SRAM word with bits 3 (MIE), 7 (MPIE) and 12:11
(MPP) taken from the flops. With no sealed record in the queue the first item
appears 4 cycles after ``rs_start_i`` and the last 44 cycles after it. Each
sealed record still in the queue adds one cycle per SRAM word, and one cycle
if it writes none.

Error reports
-------------

``src_ce_o`` and ``src_ue_o`` are registered one-cycle pulses, at most one
report per cycle. A word read from the SRAM, or the pc in its restore slot, is
reported first, and errors found by the flop decoders wait until a cycle
without one. The check read of an injection is reported like any other read,
so an injection into word 62 or 63 is reported once with origin 2 although
scrub never reads those words. ``ce_count_o`` and ``ue_count_o`` count the
reports and saturate at 65535. The information word ``src_ecc_info_o`` is
encoded as shown below. Other bits are 0.

=======  ======================================================================
Bits     Content
=======  ======================================================================
[5:0]    SRAM word, or for origin 3 the flop index (0 pc,
         1 count, 2 mtvec, 3 mstatus)
[7:6]    Origin: 0 scrub, 1 restore read-out, 2 injection check read,
         3 protected flop
=======  ======================================================================

SECDED code
===========

The code is a (39,32) Hsiao code. Codeword bits [31:0] hold the data and bits
[38:32] the check bits. Check bit ``r`` is the XOR of the data bits selected
by row ``r`` of the following table. Every data column has weight three, the
check columns have weight one, and the all-zero word is a valid codeword.

=====  =================  =====
Row    Data mask          Bits
=====  =================  =====
0      ``0x0000_1FFF``    13
1      ``0x007F_E00F``    14
2      ``0x1F81_E0F0``    14
3      ``0x638E_2311``    13
4      ``0xACB2_4D22``    14
5      ``0xD554_9644``    14
6      ``0xFA69_1888``    14
=====  =================  =====

A zero syndrome is a clean word. A syndrome equal to a column is a single
error in that bit and is corrected. Any other syndrome is uncorrectable.

SRAM wrapper
============

``ksl_ram_sp`` instantiates ``RM_IHPSG13_1P_64x64_c2_bm_bist`` with
``A_MEN = en_i``, ``A_WEN = we_i``, ``A_REN = en_i & ~we_i``, ``A_DLY = 1`` and
the BIST port tied off. Read data is valid in the cycle after a read and holds
until the next read. A write does not change ``rdata_o``. The simulation
model in ``rtl/sim`` has the macro's ports and behaviour, including the BIST
multiplexer and write-through when both ``A_WEN`` and ``A_REN`` are high.

Log and shadow checkers
=======================

The bound checkers assert the properties listed below. They run in simulation
with assertions on.

==============================  ==============================================
Checker                         Properties
==============================  ==============================================
``ksl_io_log_sva``              A push request on a full log only in a cycle
                                in which the head leaves, ``ready_o`` high
                                whenever the log is not full, occupancy
                                bound, pushes in sequence order, pop only of
                                a committed head and always of one, never a
                                pop of the replay entry, responses only to
                                held entries, replay pointer between head and
                                tail, take only on hit, match and done, one
                                departure per replay, replay ends only on a
                                take or a pop
``ksl_shadow_sva``              No commit while held, commit count stable in
                                a freeze, count steps of at most one, store
                                commit only after acceptance and, during
                                replay, only before the replay entry, trap
                                entry sealed at once and leaving the head only
                                with its vector, record-queue
                                bound, no record-queue overflow while at most
                                ``RETIRE_AHEAD`` plus 3 records arrive in one
                                stretch of ``wq_high_o``, head word
                                held until the port takes it and written
                                with its codeword, watermark timing, one
                                SRAM user per cycle, fill before any queue or
                                restore access, atomic injection, scrub never
                                reads words 62 and 63, self-test request held
                                until ready, self-test write of the encoded
                                pattern to word 62 only on the handshake and
                                its read in the next cycle, answer three
                                cycles after the handshake and never
                                reported, restore delayed by at most one
                                cycle, shared flop-decoder select equal to
                                its definition and never high when a record
                                leaves the head, scrub writes back only
                                a corrected word, to its own word, with the
                                corrected data and only if no other write
                                reached the word, contiguous restore stream
                                ending with the pc
==============================  ==============================================

Rollback sequencer
==================

Operation
---------

The rollback sequencer (``ksl_rollback``) is a six-state machine. It starts
from idle on a mismatch event, on a collector rollback reaction or on a
software request, when ``rb_enable_i`` is high. With ``rb_enable_i`` low,
none of the three starts a rollback. A mismatch event in idle then escalates
with cause 6 instead, because the gate freezes and commit stops on the event
and only a restore would release them. The collector still records the
mismatch and takes its configured reaction. The states are listed below.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Outputs
     - Leaves when
   * - Idle
     - 0
     - None
     - A trigger with ``rb_enable_i`` (to reset) or an escalation (to
       escalated)
   * - Reset
     - 1
     - Freeze, halt request, ``core_rst_o``, ``core_flush_o``,
       ``cmp_flush_o`` (also in the trigger cycle)
     - After exactly four cycles
   * - Halt wait
     - 2
     - Freeze, halt request
     - Both halt acknowledges high, at least two cycles in the state, and no
       restore stream still running
   * - Restore
     - 3
     - Freeze, halt request, restore writes
     - The stream item with ``rs_last_i`` arrives
   * - Drain wait
     - 4
     - Freeze, halt request
     - ``drain_done_i`` high, the pc written and both halt acknowledges
       still high (to idle, with ``resume_o``)
   * - Escalated
     - 5
     - Freeze, halt request
     - Only by ``rst_n``

``freeze_o``, ``halt_req_o`` and ``busy_o`` are one register and are high in
every state but idle. ``commit_enable_o`` is its inverse. ``core_rst_o``,
``core_flush_o`` are one register and are high exactly in the reset state.
``cmp_flush_o`` is that register or the trigger itself, so the compare drops
the event of the cycle after the trigger, which comes from the same upset. The drain of released transactions starts with the
freeze and runs in parallel with the reset and the restore. The sequencer
only waits for it in the drain state.

The halt wait ignores the acknowledges in its first two cycles, because
core 1 leaves reset two cycles after core 0 and an acknowledge from before
its reset must not be taken.

The restore step covers the restore and drain wait states. Its timer starts
at 0 in the cycle of ``rs_start_o`` and is not cleared when the drain wait is
entered. When it reaches ``restore_tmo_i`` the sequencer escalates with cause
5 and pulses ``src_restore_tmo_o``, unless the resume was decided in an
earlier cycle. A stream that never delivers its last item, a pc item that
never arrives and a core that drops its halt acknowledge during the restore
therefore all end in the escalated state.

In the restore state ``rs_start_o`` is pulsed in the first cycle. Each stream
item is forwarded to core 0's restore port one cycle after it arrives, with
``reg_we_o``, ``csr_we_o`` or ``pc_we_o`` set by its kind. One address and
one data register serve all three write ports. Items of a stream that a
restart has orphaned are dropped, and the next ``rs_start_o`` waits until
that stream has delivered its last item.

Timing
------

Cycle 0 is the cycle in which the trigger is high (``mm_valid_i`` in t+4 for
a mismatch). The sequence below assumes that each core raises halt
acknowledge three cycles after leaving reset, that the shadow state's sealed
records are written in two cycles, and that four 16-beat fetches are outstanding on a
memory that answers within 32 cycles.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles after the trigger
   * - Freeze, halt request, core 0 reset asserted
     - 1
   * - Core 0 reset released, halt wait entered
     - 5
   * - Core 1 reset released
     - 7
   * - ``rs_start_o``
     - 12
   * - Last restore write (pc) to core 0
     - 57
   * - Drain complete at the gate
     - about 97
   * - ``resume_o`` to core 0
     - 99

Resume comes one cycle after the pc write or one to two cycles after
``drain_done_i`` rises, whichever is later. With a short drain, resume comes
at cycle 58. The specification's limit from detection to resume is 200
cycles.

From the cycle after ``resume_o``, ``rb_last_dur_o`` holds the number of
cycles from the trigger to ``resume_o`` of that rollback, restarts included. In the sequence above it
reads 99.

Absorption and restarts
-----------------------

Events that arrive in the reset state belong to the rollback that is running
and are neither counted nor acted upon. Together with the compare
suppression, every event from compare cycles up to cycle 6
after the trigger is absorbed. A mismatch event in the halt wait, restore or
drain wait state, or a halt time-out, restarts the sequence at the reset
state and counts as another rollback. A halt time-out is taken when the halt
wait has lasted ``halt_tmo_i`` cycles without both acknowledges, and it also
pulses ``src_halt_tmo_o``. A collector rollback reaction or a software
request never restarts a running rollback.

Escalation
----------

The sequencer escalates on the causes below. It pulses ``src_escalate_o``
once and enters the escalated state, in which the cores stay halted and the
gate stays frozen until ``rst_n``. The cause is reported in bits [3:0] of
``src_escalate_info_o`` and the rollback count in bits [31:16].

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
   * - 1
     - A rollback starts or restarts fewer than ``rb_window_i`` cycles after
       the start of the rollback two before it
   * - 2
     - ``rs_ue_i``, an uncorrectable word in the restore stream
   * - 3
     - Drain time-out. ``drain_done_i`` is low in a cycle more than
       ``drain_tmo_i`` cycles (and at least two cycles) after the trigger,
       restarts included. It also pulses ``src_drain_tmo_o`` in the same
       cycle as ``src_escalate_o``.
   * - 4
     - ``departure_i`` from the I/O log, in any state
   * - 5
     - Restore time-out. The restore step has lasted ``restore_tmo_i``
       cycles without a resume. It also pulses ``src_restore_tmo_o`` in the
       same cycle as ``src_escalate_o``.
   * - 6
     - A mismatch event in idle while ``rb_enable_i`` is low

When several causes are present in one cycle, the lowest cause number is
reported. The rollback that hits the window is counted before the
escalation.

The window is kept by two down-counters that stop at zero. The recent
counter is loaded with ``rb_window_i`` at each start, and the older counter
takes the recent counter's value at the next start. The older counter
therefore runs one above the cycles left in the window of the rollback two
back, and a start hits the window while it is above two. Each counter is
clocked through its own gate, which is open only while the counter is
non-zero, at a start and in reset, so the decrement needs no saturation. No
subtraction of cycle stamps takes place. A window of 0 or 1 never escalates.

Status
------

The sequencer feeds the RB_STATUS register and the busy bit of OCC_STATUS
with the outputs below.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``rb_count_o``
     - Rollbacks started since reset, restarts included, saturating at 65535
   * - ``rb_last_dur_o``
     - Trigger to resume of the last completed rollback, in cycles
   * - ``busy_o``
     - Sequencer not idle, from the cycle after the trigger to the cycle
       before ``resume_o``, and while escalated

Triple Build
============

Structure
---------

The triple build (``ksl_triple_top``, file list ``rtl/ksl_triple.f``) shares
every unit file with the dual build except four of its own. The compare
unit, the I/O log and the rollback sequencer are left out. The units that
differ are listed in the table below.

=========================  ===============================  =========================================
Unit                       Module                           Role in the triple build
=========================  ===============================  =========================================
Input fan-out and skew     ``ksl_fanout``                   ``COPIES`` 3, ``STEP`` 1, replay mask
                                                            tied low
Voter                      ``ksl_voter``                    Realignment, bitwise two-of-three vote,
                                                            pair compares, reports, self-test flag
Input queues               ``ksl_gate_skid``                Readies toward core 0, voted requests
                                                            queued in front of the gate
Commit gate                ``ksl_commit_gate``              Fed from the input queues, compare
                                                            inputs tied high, log port idle
Restore controller         ``ksl_voter_restore``            Quiesce, freeze, reset, restore, resume,
                                                            escalation
Shadow state               ``ksl_shadow``                   Voted retire stream, no replay
=========================  ===============================  =========================================

Voter pipeline
--------------

Cycle *T* is the frame of core 2. Copy 0 passes a true stage and an
inverted stage and copy 1 one true stage, so in *T* the voter holds copy 0
inverted, copy 1 in true polarity and copy 2 straight from its port. The
pipeline is given below.

=====  ======================================================================
Cycle  Work
=====  ======================================================================
*T*    Bitwise majority of the three copies (``vote_o``, not registered).
       Pair differences 0-1, 1-2 and 0-2 per bit, ORed per field. Per-field
       no-majority flags for the request channels. Idle flags for the
       self-test. Registered at the end of the cycle: the three pair
       difference vectors (45 bits each), the voted retire record with its
       checked and pc flags, the voted halt acknowledge and the self-test
       flag.
*T+1*  A copy stands alone on a field when its two pairs differ and the
       third agrees, and a field has no majority when all three pairs
       differ. Two six-level trees pick the lowest lone field (with its
       copy) and the lowest three-way field. Registered at the end of the
       cycle.
*T+2*  Sources 16, 17 and 20 with their information words
=====  ======================================================================

The vote itself is never registered. The input queues and the no-majority
flags take it in *T*, and the longest path of *T* is a 32-bit field's
compare tree into the pair registers. A no-majority flag of a request
channel blocks the push of that request in the same cycle, so a request
that the vote cannot decide never reaches the gate. Frames in which core 0
was in reset two cycles earlier are masked out of the pair registers and
the retire record.

A software injection (INJ_CMP) flips the field's lowest bit of copy 1 ahead
of the vote and of the pair compares. A self-test injection flips it only at
the input of the pair compares, and the reported pair differences are taken
from the true compare, so the vote and the reports never see it. The
self-test flag is set when the injected copy stands alone on the lowest bit
of the field in the injected compare.

Input queues
------------

``ksl_gate_skid`` gives the readies to core 0 and puts the voted requests
into ``ksl_gate_fifo`` queues. The instruction port has one queue of four
entries. The data port has one queue of four entries each for AR requests,
AW requests and W beats, so that the two halves of a write can arrive in
different frames, and an order queue of eight entries with one bit per
request (read or write). The order queue has room for a full AR queue and a
full write queue together, so it needs no ready of its own. A request is
placed in the order queue in the frame in which its first half is taken,
and when a read and a write that both waited are taken in one frame, the
one that the voted stream presented first goes first (the order queue's
second push port takes the younger one). A write is shown to the gate once
its AW and its W are both queued, and it leaves all three queues together.

A ready given in cycle *t* is resolved by the vote of *t+2*, so each
channel counts its readies of the last two cycles against its queue together
with the queue's entries. The readies depend on the queue state alone, never
on core 0's valids, so a fault in core 0 cannot change what the other two
copies are handed. The rules are listed in the table below, where a
channel's claim is its queue's entries plus the cycles among the last two in
which its ready was high.

==========================  ====================================================
Ready toward core 0         High while
==========================  ====================================================
Instruction ARREADY         The instruction claim is below four
Data ARREADY                The AR, AW and W claims are each below four
Data AWREADY                Data ARREADY, or more W beats wait for their AW
                            than AWREADY was given in the last two cycles
Data WREADY                 Data ARREADY, or more AW requests wait for their W
                            than WREADY was given in the last two cycles
==========================  ====================================================

A new data request is offered on all three channels together, so a store
half is never taken while an older load waits and a load is never taken
while an older store waits. The second half of a write that has started is
accepted on its own ready, because that write can be at the head of the
order queue and nothing behind it can leave first. Its queue always has
room, because it holds fewer entries than the partner queue. The write
balance (AW requests taken minus W beats taken) tells which half starts a
write and which one ends it. The AW IDs of writes that wait for their W sit
in a further queue of four entries.

A request taken in frame *T* is in its queue in *T+1* and leaves it in that
cycle when the gate takes it, so a claim with a ready in each of the last
two cycles is at most three. Four entries per channel therefore let a ready
be high in every cycle while the gate takes one request per cycle, and the
queues never set the rate of core 0's ports. The unit test ``skid_rate``
(``make test-unit``) shows one data request per cycle for streams of loads,
of stores and of both (2,000 requests in 2,003 cycles), where the earlier
rule, which claimed two entries of one shared four-entry count for every
cycle with room, gave one request every two cycles for loads or stores
alone.

During a restore every data ready is low after a frame whose voted halt
acknowledge is high, and every ready is low in the freeze, so the readies
of the last two cycles run out and the quiesce point can be reached. The
halted cores present no request. The voted acknowledge holds no ready once
the restore has ended. It stays high for a few cycles after core 0 resumes,
because core 2 resumes two cycles later and the vote is registered, and
holding the readies on it kept core 0 from taking a request in the first
cycles after its resume.

The write response toward the cores is posted by the queue, in the frame
after both halves of the write are taken, with OKAY and the write's AWID,
and the gate's own write response is dropped. Posting at the gate instead
deadlocked a fault-free random run. A stand-in that retires a store only
after every accepted write is answered had a younger write in the queue
behind a normal read, the read waited for an older device read with its
ID, the device read waited for the store's write, and the write waited for
the store to commit. A queued write always reaches the gate before the
quiesce point, so the early response is never taken back.

Commit gate in triple use
-------------------------

The gate sees every request after the vote, so its compare inputs are tied
high and each request is compared in the cycle it is accepted. The top sets
the gate's parameter ``VOTED``, which takes the compare result of the hold
buffer and of the held fetch in the acceptance cycle instead of three cycles
later (see Latencies). Every held request skips the compare stages, writes
included. Normal reads and fetches in a window leave at once, in the cycle
after the gate takes them. A fetch outside every window and a device read
leave two cycles after the take, and a write, whose store check is then the
later condition, three cycles after the take at the earliest. The
store-check timing of a held fetch is kept. With the gate's take in *G* and
core 0's store record in *r*, the voted record reaches the shadow state in
*r+3*, which is the cycle of ``store_checked_o``, and the write reaches the
system AW and W channels in max(*G+3*, *r+6*) at the earliest. The rule for
the cores is given in the Voted release section of Kaslo-DCLS Interface
Specification.

The store-checked count is kept unchanged: the shadow state's
``store_checked_o`` comes from the voted, checked retire stream, so every accepted write meets its own store record as in the dual
build. The I/O log port is tied ready with no replay, and its record outputs
are left unread. ``mm_valid_i`` is tied low, and the restore controller
drives ``freeze_i``, ``core_flush_i`` and ``resume_i``. The cores keep RREADY
and BREADY high from reset, so the gate's ``s_instr_rready``,
``s_data_rready`` and ``s_data_bready`` are tied high. The voter still votes
and reports those fields, so a copy-0 fault on a response ready raises
source 16 and a restore, but it never changes a handshake.

The shadow state's ``next_seq_i`` is the gate's next sequence number plus
the entries of the data input queue, so a store commits once its write is
queued. Core 0's handshake only puts the write into the queue, and a stand-in
that retires from its fetch buffer keeps retiring while the gate is busy. With
the gate's own number, the records behind a queued store filled the record
queue and raised the write-queue overflow source in a fault-free random run.
The fetch throttle on ``wq_high_o`` cannot prevent that, because it only
withholds new instruction data.

Restore controller
------------------

``ksl_voter_restore`` is an eight-state machine, listed in the table below.

==========  ================================================================
State       Action and exit
==========  ================================================================
Idle        Leaves on a disagreement event, a no-majority event, a collector
            restore reaction or a software request while CTRL bit 0 is set
Quiesce     Halt request high, gate and commit running. Leaves at the
            quiesce point: voted halt acknowledge high, data queue and its
            pending readies empty, committed memory count equal to the
            gate's next sequence number
Drain       Gate frozen, commit stopped. Leaves once ``drain_done_o`` is
            high, read from the third frozen cycle on
Reset       Core reset for four cycles, gate and queues flushed
Halt        Leaves when all three halt acknowledges are high, from the third
            cycle on, and the previous restore stream has ended
Restore     Restore stream forwarded one cycle after arrival
Finish      Resume once the pc is written, the gate has drained and all three
            acknowledges are high
Fail        Cores held in reset and halted until ``rst_n``
==========  ================================================================

The no-majority event is source 17, taken in *T+2* like the disagreement
event, so either starts a restore in the same cycle after its frame. With
CTRL bit 0 clear a no-majority event in Idle escalates with cause 6 and is
not counted, because the commit that it has stopped and the request that it
has held back are released only by a restore.

A disagreement reported during Restore or Finish, or a halt time-out,
restarts from Reset and counts. ``start_o`` is high in the cycle in which a
restore starts or restarts, and the voter reports no disagreement from the
frame encoded in that cycle. The window, restore time-out, quiesce
time-out and restore uncorrectable-word escalations follow the rollback
sequencer's scheme, with the same window counters and escalation
information.

A restore that resumes resets the cores only after the drain step, once
``drain_done_o`` shows that every released transaction has completed, so
no system transaction is ever outstanding at the core reset of such a
restore. Draining first is required, because the triple build has no I/O
log: a response that arrived after the reset would reach the restored cores
as the answer to their next request with the same ID. A core reset with a
transaction outstanding therefore only happens when a restore escalates
from Idle or from the quiesce or drain step and holds the cores in reset.
While the cores are in reset, and until they resume, every ready toward
them is low because the freeze holds the input queues, so a request that a
core presents in reset is never taken. The response valids toward the cores
(instruction RVALID, data RVALID and BVALID) are masked with the core reset
in the leading copy, ahead of the fan-out, and the delayed copies carry the
mask. The mask is needed because an escalation from Idle or from the
quiesce step raises the freeze and the core reset in the same cycle, and a
read beat or posted write response loaded at the edge before would
otherwise reach core 0 in the first cycle of its reset.

The quiesce point depends on the voted halt acknowledge and on the voted
request stream only, never on one core's own view of its requests, so a
core that disagrees cannot hold it off. A core that has finished its
program still takes a halt request in its final loop, and a quiesce that
starts there is reached like any other.

Checkers
--------

``rtl/sva/ksl_voter_sva.sv`` binds three checkers and
``rtl/sva/ksl_triple_release_sva.sv`` one more, listed in the table below.

=============================  ===============================================
Checker                        Properties
=============================  ===============================================
``ksl_voter_sva``              Vote equal to the majority of the checker's own
                               delayed copies, vote equal to copies 0 and 2
                               wherever they agree (also under a software
                               injection), source 16 or 20 in *T+2* for every
                               lone copy with the lowest field and its copy,
                               source 17 in *T+2* for every three-way field,
                               no report without a cause, no retire record
                               from a frame in reset, self-test flag in *T+1*
                               and never without an injection
``ksl_gate_skid_sva``          No queue overflow, every ready backed by queue
                               space, every data ready high while all three
                               channels have room and the instruction ready
                               while its queue has room, every take backed by
                               its ready two cycles before and every new
                               request by a cycle with room, channel queues
                               within the order queue, write balance within
                               four and equal to the waiting AW IDs, one write
                               completed per frame with exactly one posted
                               response, no ready while held or in reset,
                               requests held stable and AW and W together
                               toward the gate
``ksl_voter_restore_sva``      Freeze only at the quiesce point, halt request
                               through the whole restore, reset only while
                               frozen, stream start after all acknowledges,
                               restore writes only in the restore step and
                               one at a time, resume only when complete and
                               as a one-cycle pulse, cores held after an
                               escalation, every trigger starting a restore
                               from Idle and none while one runs, and a
                               no-majority event with CTRL bit 0 clear
                               escalating from Idle with cause 6 and the count
``ksl_triple_release_sva``     Every AW and every W released to the system
                               carries the fields of the oldest voted write
                               not yet released (address, size, burst, lock,
                               cache, protection, data and strobes), no
                               release without a voted write, no ready toward
                               core 0 while it is in reset, and every ready
                               toward core 0 high in its resume cycle and,
                               unless a restore or an escalation has begun
                               in it, in the one after
=============================  ===============================================

``ksl_triple_release_sva`` is bound into ``ksl_triple_top`` and builds its
own model from the vote and the readies given to core 0: a voted half is
taken in the frame that meets the ready of two cycles before, unless the
vote found no majority on the write. Halves pair in order into writes, and
a write of an illegal shape is left out, because the gate answers it
itself. The AWID and WLAST are not compared, because the gate sets them.
The gate discards unreleased writes only at a freeze, they are then the
youngest, and nothing is released after them before the core reset, so the
model is emptied when the cores are reset with the gate drained. The
property is checked in every triple-build simulation run.

Split-Lock Mode
===============

Structure
---------

The split-lock configuration adds two modules to the dual build and changes
six units through the mode input ``split_i``. The define ``KSL_SPLIT_LOCK``
sets the localparam ``SPLIT_LOCK`` of ``ksl_dual_top`` to 1 and adds the
optional port group (``split_lock_i`` and the ``m1_*`` managers). Without
the define ``SPLIT_LOCK`` is 0, and the names of the optional ports are
declared inside ``ksl_dual_top`` as nets tied to 0, because Verilator
resolves the names in the generate branch that is not built as well. Every
piece of the mode's logic sits in a generate block on that localparam, so
lint and elaboration read both forms and the dual build synthesizes none of
it.

=======================  ==============================  =========================================
Module                   Instance in ``ksl_dual_top``    Role
=======================  ==============================  =========================================
``ksl_split_mode``       ``g_split.u_split_mode``        Three mode registers, majority, difference
                                                         source and its information word
``ksl_split_port``       ``g_split.u_split_port``        Core 1's managers ``m1_instr`` and
                                                         ``m1_data``, register slices, order
                                                         tracking, write ID queue
=======================  ==============================  =========================================

The three mode registers are ``copy_reg[2:0]`` of ``ksl_split_mode``, one bit
per copy, and carry a keep attribute so that synthesis does not merge them.
Tests that flip one of them address it by that name. The unit's output
``split_o`` is the combinational majority of the three registers, and every
unit that depends on the mode reads it, so no unit reads a single copy. A
fourth flop holding the majority would itself be a single point whose upset
flips the mode. The difference source (``src_mode_o``, collector source 21)
and its information word are registered, so a difference in cycle *c* is
reported in *c+1* with the three register values of *c*.

The units that change take a ``split_i`` input, tied to 0 in the dual build
and in the triple build. The configuration unit also takes the difference
pulse on ``mode_diff_i`` and the parameter ``SPLIT_LOCK``, and the fan-out
takes core 1's responses and readies from the split port on
``split_resp_i`` and core 1's retire valid, trap and cause for its second
NMI latch.

=====================  ==========================================================
Unit                   Change in split mode
=====================  ==========================================================
Input fan-out          Core 1's response and ready inputs are taken from the split
                       port through one multiplexer per input after the last
                       register. A second NMI latch serves core 1.
Compare                The per-field differences are forced equal before the
                       result registers, so the status outputs keep their lock-
                       mode timing and no event is raised. Both injection inputs
                       are ignored, and core 0's realigned retire record stands
                       in for core 1's.
Rollback sequencer     The start, restart and escalation terms are masked, so it
                       stays idle and the halt requests stay low.
Fault collector        A rollback reaction is taken as a reset request.
Configuration          SW_CMD bit 0 and INJ_CMP are refused, MODE_STATUS counts
                       differences and reads the mode, and ST_STATUS bit 29
                       reads the mode. BUILD bit 12 and source 21's reaction
                       nibble are built with ``SPLIT_LOCK``.
Self-test              Comparator checks are skipped, so a round starts at the
                       ECC checks.
=====================  ==========================================================

Split port
----------

Each request channel from core 1 enters a register slice of two entries, and
each response channel from the system enters one of two entries, so every
ready comes from a fill count. The instruction read data channel has one
stage, because the core contract holds instruction RREADY high outside reset.
The data requests pass one program-order point, where the head is checked
against the order rules of the Split port section of Kaslo-DCLS Interface
Specification and leaves when none holds. The order tracking keeps, for each
unanswered write and read, the word address and the byte mask (four entries
each), and one flag that says whether any unanswered access exists. The
write ID queue holds the AWID of every write without a response, four
entries, and is read in response order because the system sees one AWID.

A request shown on ``m1_data`` sets a held register (one for reads, one for
stores) that keeps its valid high until the handshake, so a window written
while the request is shown cannot withdraw it. The port opens through a
shift register of ``KSL_SKEW + 1`` stages cleared by reset, so its readies
rise in the cycle in which core 1 leaves reset.

Budget
------

The guide for the mode is 2,200 cells in the split-lock configuration and
none without it. The split port holds about 600 bits of slices and about 300
bits of order tracking. Every new path is one slice, one comparison or one
multiplexer stage, so the configuration must meet 96 MHz with the slack of
the dual build.

Alarm Network
=============

The alarm network (``ksl_alarm_tree``) carries the 128 alarm pins, the
self-test loopbacks and a heartbeat per subtree to the collector's alarm
port. Each pin has a leaf (``ksl_alarm_leaf``), and the leaves feed a tree of
43 routers (``ksl_alarm_router``) with fixed routing toward the root. The
router follows the low-cost router of *Redes-em-Chip de Baixo Custo* (R. da
Silva Cardozo, UFRGS, 2005), chapter 3, in four points: handshake flow
control on every link (sections 3.3 and 3.4), distributed round-robin
arbitration that cannot starve an input (section 3.1.4), deterministic
routing (section 3.1.2), and one internal channel shared by all inputs
(section 3.1.1). It departs from it in its buffering: levels 1 and 2 store
no packet, and a leaf's pending bit is held until the packet is written into
a level-3 register. Every packet moves toward the root and never waits for a
packet further from it, so the tree can neither deadlock nor livelock.

The modules are listed in the table below.

======================  =================================================
Module                  Content
======================  =================================================
``ksl_alarm_tree``      Leaves, routers, heartbeat counter and slot
                        decode, level report, dead-link monitor, parity
                        check at the root, loopback sequencer, injection
                        windows and test line decode
``ksl_alarm_router``    Two or four input links, round-robin arbiter,
                        output passed through or held in one register,
                        heartbeat at level 1, loopback label and parity at
                        level 3
``ksl_alarm_leaf``      Synchronizer with its test input, edge register,
                        pending bit
======================  =================================================

Tree
----

The tree has four levels, given in the table below. Leaf ``k`` drives input
``k mod 4`` of level-1 router ``k/4``, and router ``j`` of one level drives
input ``j mod 4`` of router ``j/4`` of the next. The root has two inputs.

=======  =======  ==============================  ===========  ==========
Level    Routers  Inputs                          Output       Output bits
=======  =======  ==============================  ===========  ==========
1        32       Leaves ``4r`` to ``4r+3``        Passed       3
2        8        Level-1 routers ``4q`` to       Passed       5
                  ``4q+3``
3        2        Level-2 routers ``4p`` to       Register     9
                  ``4p+3``
Root     1        Level-3 routers 0 and 1         Register     10
=======  =======  ==============================  ===========  ==========

A leaf link carries valid and acknowledge only. Each level appends its
granted input number to the packet, so the root's register holds the whole
packet ``{parity, kind, source}``. A level-1 router sends
``{heartbeat, k mod 4}``, with input 0 for its heartbeat. On each level-2
output the tree turns the flag into the kind, 0 for a leaf packet and 2 or
3 for a heartbeat, and names the leaf of a level report (section Level
report). The level-3 router sets the kind to 1 for the labelled loopback
packet and adds the parity bit, so the parity covers the two registers and
the links between them and the collector.

Links
-----

Every link has a valid from the sender and an acknowledge from the receiver.
A transfer happens in a cycle in which both are high. A leaf and a
registered router output hold valid and the payload until the transfer. The
output of a passing router is valid while any of its inputs is valid, and
its payload is that of the input granted in the cycle, so it may change
without a transfer when another input wins. Nothing is lost by that,
because every input still holds its own packet.

An input is acknowledged in the cycle in which its arbiter grants it and
the register that takes the packet is empty or is being emptied. For a
level-1 or level-2 input that register is the level-3 register above it, so
the acknowledge is the AND of the grants on the way up and of the level-3
take, and it reaches the leaf in the same cycle. Each link can carry one
packet per cycle.

Router ports
------------

The router takes the parameters below.

=============  =======  ======================================================
Parameter      Default  Meaning
=============  =======  ======================================================
``INPUTS``     4        Number of inputs, 2 or 4
``IN_W``       4        Input payload width (unread at level 1)
``SRC_IN``     2        Source bits already in the input payload
``LEVEL1``     0        1 for a level-1 router: heartbeat and level report
``BUFFERED``   0        1 for a one-entry output register
``SEAL``       0        1 for the first registered level: loopback label and
                        parity
``ROUTER_ID``  0        Router number, which gives source bit 6 at level 3
=============  =======  ======================================================

The router has the ports below.

==================  =========  ==============  ============================================
Port                Direction  Width           Description
==================  =========  ==============  ============================================
``clk``             in         1               Clock
``clear_i``         in         1               Synchronous reset, high while the
                                               tree's ``rst_n`` is low
``in_valid_i``      in         INPUTS          Valid of each input
``in_ack_o``        out        INPUTS          Acknowledge of each input, combinational
``in_pkt_i``        in         INPUTS x IN_W   Payload of input ``k`` at
                                               ``[IN_W*k +: IN_W]``
``out_valid_o``     out        1               Output valid
``out_ack_i``       in         1               Acknowledge from the next level
``out_pkt_o``       out        OUT_W           Output packet
``hb_slot_i``       in         1               Level 1 only, one-cycle pulse in this
                                               router's heartbeat slot
``hb_hold_i``       in         1               Level 1 only, holds the heartbeat back
``mark_i``          in         1               Level 3 only, label the followed leaf's packet
``mark_leaf_i``     in         7               Level 3 only, followed leaf
``leaf_taken_o``    out        1               Level 3 only, a packet of the followed leaf
                                               is taken in this cycle
==================  =========  ==============  ============================================

Router rules
------------

The router keeps the rules below, which its testbench and ``ksl_alarm_sva``
check.

1. ``in_ack_o[k]`` is high only while ``in_valid_i[k]`` is high, at most one
   input is acknowledged per cycle, and an input is acknowledged in every
   cycle in which some input is valid and the output takes a packet.
2. A passing router's output transfer is exactly one input transfer in the
   same cycle, or a level-1 heartbeat. A registered router presents a packet
   accepted in cycle *t* from cycle *t+1* until its transfer. No packet is
   lost, duplicated or changed, apart from the appended input number, the
   loopback label and the parity.
3. While input ``k`` holds valid, at most three transfers of other inputs
   happen before its own.
4. At level 1, ``hb_slot_i`` sets a pending heartbeat only if no leaf packet
   was transferred since the previous pulse, counting the cycle of the pulse
   itself. The heartbeat is offered, flagged and with input number 0, only
   in a cycle in which no leaf is valid and ``hb_hold_i`` is low.
5. A registered output is empty after reset. Reset is synchronous.

Router design
-------------

The arbiter is a tree of three two-way round-robin nodes, each with one
flop that records the side it served last. The root node chooses between
inputs 0 and 1 and inputs 2 and 3, and each pair node within its pair. A
node turns to its other side after it has served one, so a waiting input
sees at most three transfers of others: one from the other pair, its
sibling, and the other pair again. The grants select the payload in one
AND-OR channel, and they give the appended input number. The root router
uses one node.

A registered router loads its register whenever it is empty or being
emptied and some input is valid. Only the valid bit is reset, because the
payload is read only with it.

Leaf
----

The leaf has the ports below.

================  =========  =====  ===============================================
Port              Direction  Width  Description
================  =========  =====  ===============================================
``clk``           in         1      Clock
``clear_i``       in         1      Synchronous clear of the pending bit, high
                                    while the tree's ``rst_n`` is low
``pin_i``         in         1      Asynchronous alarm pin
``test_i``        in         1      Test line: the synchronizer samples
                                    ``test_value_i`` in place of the pin
``test_value_i``  in         1      Shared test value
``level_o``       out        1      Synchronized level
``out_valid_o``   out        1      Leaf link valid, the pending bit
``out_ack_i``     in         1      Leaf link acknowledge
================  =========  =====  ===============================================

A multiplexer ahead of ``ksl_sync`` (``KSL_ALM_SYNC_STAGES``, 2 stages)
selects the pin or the test value. A flop behind the synchronizer keeps the
previous synchronized value, and a rising edge between the two sets the
pending bit. The acknowledge clears it unless an edge sets it again in the
same cycle. Loopbacks, injections and reset all reach the leaf through its
test line. The synchronizer and the edge register
carry no reset: the tree raises every test line with the value 0 while
``rst_n`` is low, so the chain is cleared through its input, and the edge
register follows it. The tree inverts ``rst_n`` once and drives the
inverse to every leaf and router, so that no leaf or router carries an
inverter of its own for the reset.

Loopback sequencer
------------------

The tree tests one leaf at a time and follows that leaf's level through a
128-way selection, built as 32 four-way selections and one 32-way. A
request loads the leaf number and waits until the leaf's subtree offers no
packet, the leaf shows no rising edge, no injection is on the lines and no
owed alarm waits. The sequencer then runs the states below, one cycle each
apart from the last.

=======  ==========  =====================================================
State    Cycle       Action
=======  ==========  =====================================================
FORCE    *w*         Test line of the leaf high, value the inverse of the
                     selected level, kept as *v*
SAMPLE   *w+1*       Level kept as the level before the test
EDGE     *w+2*       Heartbeats held. With *v* 1, a rising edge here is
                     the test edge
AFTER    *w+3*       With *v* 0, a rising edge here is the test edge. A
                     level 0 before and 1 now owes the leaf an alarm
PEND     to take     The leaf's packet is labelled at level 3 until it is
                     taken
=======  ==========  =====================================================

A rising edge in FORCE or SAMPLE sets a waiting flag, which a level-3 take
of the leaf's packet clears. The test edge counts only while that flag is
clear or the packet goes up in the same cycle, so the pending bit takes the
test edge alone. Without a counted test edge the sequencer returns to the
wait. A rising edge in PEND, other than in the cycle of the take, merges
into the test packet and is owed. An INJ_ALARM write to the followed leaf
from FORCE to PEND is owed as well. The owed leaf is kept in a register of
its own, and its alarm is raised by an injection window once the sequencer
no longer follows the leaf. A new request ends the labelling of an older
test packet that has not gone up, which can only happen after its check has
timed out, and that packet then reaches the collector as an alarm.

Injection windows
-----------------

An injection, from INJ_ALARM or owed by the sequencer, drives the leaf's
test line for two cycles, with the value 0 and then 1. The leaf's edge
register sees a rising edge two cycles later whatever the pin does, and a
pin edge in those two cycles merges with the injection. The test lines have
one owner per cycle, in the order reset, a running window, a software
injection, an owed alarm, and the sequencer's force cycle. A software
injection therefore waits at most one cycle in its holding register, which
is free again before the next APB write can complete. While software writes
INJ_ALARM in every second cycle, owed alarms and force cycles wait.

Level report
------------

On each level-2 output the tree completes the heartbeat of the level-1
subtree that the output carries, named by the level-2 input number. The
four synchronized levels of that subtree are searched from the subtree's
report pointer, in the order 0, 1, 2, 3 with wrap-around, and the first high
one is the named leaf. A subtree with no level high sends kind 2 with leaf
0. The pointer counts in Gray order (00, 01, 11, 10), so that a step is a
shift of its two bits, and it steps when the heartbeat is transferred into
level 3. The
levels are those of the transfer cycle, and ``hb_hold_i`` keeps every
heartbeat back in the one cycle in which a loopback shows in a level.

Heartbeat counter and slots
---------------------------

One 16-bit counter serves all routers. It counts from 0 to *P*-1, where *P*
is ``hb_period_i`` or 256 if that is lower, and restarts at 0 when it is at
or above *P*-1. The restart is decoded from the incremented count, which
must reach both ``hb_period_i`` and 256, so no decrement or clamp of
``hb_period_i`` is built. Slot ``s`` is the cycle in which the counter
equals ``8s``. The tree decodes counter bits [7:3] once, gated by bits
[15:8] and [2:0] being zero, into one slot pulse per level-1 router.
Because *P* is at least 256, all 32 slots fall in one period, eight cycles
apart.

Dead-link monitor
-----------------

The monitor keeps two bits of state per subtree, in Gray order, and moves
them as listed in the table below. A sign of life is a packet of correct
parity accepted by the collector, registered once with its subtree number
(source bits [6:2]), so it acts one cycle after the acceptance. The check of
subtree ``s`` runs in slot ``s``, the same cycle as its heartbeat.

=======  ============================  ==============  ===================
State    Meaning                       Sign of life    Check, no sign
=======  ============================  ==============  ===================
00       Heard in this period          00              01
01       Heard in the period before    00              11
11       One whole period silent       00              10, raise source 13
10       Reported                      00              10
=======  ============================  ==============  ===================

A sign of life in the cycle of a check wins. Reset and a sign of life clear
a subtree through one decode. Source 13 is registered, and its information
word is the counter bits [7:3] of the check cycle, which is the subtree
number. Only one subtree is checked per cycle, so no two reports can
collide.

Parity check at the root
------------------------

The root router's output packet is checked for even parity. A good packet
goes to the collector with ``alarm_valid_i`` and waits for its
acknowledge. A bad packet is acknowledged by the tree itself in the cycle it
is presented, never reaches the collector, and raises source 18 one cycle
later with the packet in bits [9:0] of the information word. The packet
register has no reset, because the collector reads an information word only
with its source pulse.

Tree ports
----------

The tree has the ports below. The information words are 32 bits, with the
unused high bits at 0.

=======================  =========  =====  =====================================
Port                     Direction  Width  Description
=======================  =========  =====  =====================================
``alarm_i``              in         128    Asynchronous alarm pins
``inj_valid_i``          in         1      Software injection (INJ_ALARM)
``inj_leaf_i``           in         7      Injected leaf
``lb_valid_i``           in         1      Self-test loopback request
``lb_leaf_i``            in         7      Loopback leaf
``hb_period_i``          in         16     HB_PERIOD[15:0]
``alarm_valid_o``        out        1      Packet toward the collector
``alarm_ack_i``          in         1      Collector acknowledge
``alarm_src_o``          out        7      Packet source
``alarm_kind_o``         out        2      Packet kind
``src_dead_o``           out        1      Source 13 pulse
``src_dead_info_o``      out        32     [4:0] subtree
``src_parity_o``         out        1      Source 18 pulse
``src_parity_info_o``    out        32     [9:0] received packet
=======================  =========  =====  =====================================

Latency of all alarms
---------------------

With all 128 pins rising in cycle 0, the first alarm moves as listed in the
table below.

=====  =========================================================
Cycle  Step
=====  =========================================================
0      Pins sampled high at the end of the cycle
2      Synchronized value high, rising edge seen
3      Pending bits set, leaf links valid, both level-3
       registers loaded through levels 1 and 2
4      Root register loaded
5      Collector accepts the first alarm
=====  =========================================================

From cycle 5 the root takes a packet in every cycle, alternating between
its two inputs while both are valid. A level-3 register is reloaded in the
cycle in which the root empties it, so the root never waits while a packet
is anywhere below it. The last of 128 alarms is then accepted in cycle 132,
plus one cycle for each heartbeat or loopback accepted in between and for
each cycle in which the collector holds its acknowledge low.

Timing
------

The long paths run through the passing levels. One starts at a leaf's
pending bit, passes the OR of the level-1 and level-2 valids into a
level-3 arbiter, and ends at the level-3 register. The other starts at the
collector's registered acknowledge, passes the root's and a level-3
router's take, the level-3, level-2 and level-1 grants, and ends at a
leaf's pending bit. Their arrival times on the netlist of ``make synth``,
taken with OpenSTA at the slow corner and without wire load, are listed in
the table below against the 10.417 ns period.

=============================================  ============  ==========
Path                                           Arrival (ns)  Slack (ns)
=============================================  ============  ==========
Leaf pending bit to a level-3 register         4.988         5.220
Leaf pending bit to another leaf's pending     3.472         6.741
bit, valid up and acknowledge down
Collector acknowledge to a leaf pending bit    2.564         7.644
Loopback sequencer state to the owed leaf      6.258         3.958
register, the worst path into the network
=============================================  ============  ==========

Alarm network checkers
----------------------

``ksl_alarm_sva`` binds to every router, every leaf and the tree. On each
router it checks that no input is acknowledged without valid, at most one
per cycle and one whenever the output takes a packet, that each input holds
valid until acknowledged and waits behind at most three other transfers,
and that every packet is passed or registered unchanged apart from the
appended input number, the label and the parity. A registered router holds
its output until the transfer and is empty after reset. At level 1 it checks
the kind and the named leaf of every heartbeat against the levels. On each
leaf it checks that valid is held until the acknowledge. On the tree it
checks the root handshake, that one packet is labelled per test, that an
owed alarm leaves once the sequencer stops following its leaf and the test
lines are free, that the test lines have one owner, that a software
injection is taken before the next can replace it, and that every level
report names a high leaf and every plain heartbeat comes from a subtree with
no level high.

Fault Collector
===============

The fault collector (``ksl_fault_collector``) turns fault sources into
reactions. It has 32 internal sources, which arrive as one-cycle pulses with a
32-bit information word each, and 128 external alarms, which arrive as packets
from the root of the alarm network. Every source has a sticky status bit and
a configured reaction. The collector also captures the first fault, flags
multiple faults, runs the windowed watchdog and drives the dual-rail fail-safe
pin pair.

Ports
-----

The collector has the ports below. Every output comes from a register, and
``fail_safe_o`` passes one gate that applies the frozen flags.

========================  =========  ======  ==============================================
Port                      Direction  Width   Description
========================  =========  ======  ==============================================
``src_int_i``             in         32      Internal source pulses
``src_info_i``            in         1024    Information word of source ``i`` at
                                             bits [32i+31:32i]
``alarm_valid_i``         in         1       Alarm packet valid
``alarm_ack_o``           out        1       Alarm packet acknowledge
``alarm_src_i``           in         7       Alarm number (source ``32+alarm_src_i``)
``alarm_kind_i``          in         2       0 alarm, 1 loopback, 2 heartbeat, 3 level
                                             report
``loopback_valid_o``      out        1       Loopback packet received (one cycle)
``loopback_src_o``        out        7       Alarm number of that loopback
``react_i``               in         480     Reaction of source ``s`` at bits [3s+2:3s]
``wdg_en_i``              in         1       Watchdog enable (CTRL bit 3)
``wdg_open_i``            in         32      WDG_OPEN
``wdg_close_i``           in         32      WDG_CLOSE
``wdg_service_i``         in         1       Correct service write (one cycle)
``wdg_bad_i``             in         1       Service write of a wrong value (one cycle)
``ff_clear_i``            in         1       Clear first fault and multiple flag
``reset_req_clear_i``     in         1       Clear the reset request
``w1c_int_i``             in         32      Clear sticky bits of sources 0 to 31
``w1c_ext_i``             in         128     Clear sticky bits of sources 32 to 159
``irq_fault_o``           out        1       Fault interrupt (level)
``nmi_req_o``             out        1       NMI request (one cycle)
``rollback_req_o``        out        1       Rollback request (one cycle)
``reset_req_o``           out        1       Reset request (level)
``fail_safe_o``           out        2       Dual-rail fail-safe pair
``fail_safe_active_o``    out        1       Fail-safe taken
``ff_valid_o``            out        1       First fault held
``ff_src_o``              out        8       First-fault source number
``ff_info_o``             out        32      First-fault information word
``multi_o``               out        1       Multiple faults
``sticky_int_o``          out        32      Sticky status of sources 0 to 31
``sticky_ext_o``          out        128     Sticky status of sources 32 to 159
``split_i``               in         1       Split mode in force (split-lock configuration)
========================  =========  ======  ==============================================

Sources and capture
-------------------

A source fires in cycle *t* when its ``src_int_i`` bit is high, or, for an
external source, when an alarm (kind 0) or a level report (kind 3) naming it
is accepted in cycle *t*. The watchdog raises source 12 from inside the
collector, in addition to ``src_int_i[12]``. In cycle *t+1* the sticky bit
of every source that fired in *t* is set, whatever its reaction code.

A source that fires also acts when both conditions below hold. Only a
source that acts takes its reaction and counts for the first-fault register
and the multiple-fault flag.

* Its code in cycle *t* is not 0. Source 1 always counts as fail-safe.
* It is internal, or it is external and its sticky bit is clear in cycle
  *t*, so the bit rises in *t+1*.

A repeated alarm or level report of an external source whose sticky bit is
still set therefore changes nothing. A W1C of that bit in the same cycle as
the packet does not help, because the bit stays set. The sticky bit of the
packet's source is read through a 128-to-1 multiplexer on ``alarm_src_i``,
in parallel with the multiplexer of its reaction code.

Source 21 is driven by the mode registers in the split-lock configuration
and tied to 0 in the other builds. Sources 22 to 31 are reserved. Their
``src_int_i`` bits are ignored, and their sticky bits read 0.

While ``split_i`` is high, a rollback reaction (code 3) drives ``reset_req_o``
as a reset request would, and ``rollback_req_o`` stays low.

The first-fault register captures when it is empty: it takes the lowest
source number that acts and that source's information word. Only the bits
that the source table of the Interface Specification defines for that source
are kept, and the others read 0. External sources carry information word 0,
and so does the watchdog. The multiple-fault flag is set when a source acts
while a first fault is already held, or when two or more sources act in one
cycle. Both stay until FAULT_CLEAR bit 0.

Because internal sources number below every external one and at most one
packet is accepted per cycle, an internal source always wins the first-fault
capture against an alarm in the same cycle.

Reactions
---------

Each source has a three-bit reaction code, listed in the table below. Source 1
(rollback escalation) takes fail-safe whatever its code, and its stored code
has no effect. The outputs change in cycle *t+1* for a source that acts in
cycle *t*.

=====  =============  ================================================================
Code   Reaction       Output
=====  =============  ================================================================
0      Disabled       Sticky status only
1      Interrupt      ``irq_fault_o`` high while any sticky source with code 1 is set
2      NMI            ``nmi_req_o`` high for one cycle
3      Rollback       ``rollback_req_o`` high for one cycle
4      Reset request  ``reset_req_o`` high until ``reset_req_clear_i``
5-7    Fail-safe      ``fail_safe_o`` at ``00`` and ``fail_safe_active_o`` high until
                      ``rst_n``
=====  =============  ================================================================

``irq_fault_o`` is recomputed every cycle from the sticky bits and the
current codes, so a change of a reaction register or a W1C takes effect one
cycle later. A source whose sticky bit was set while it had code 0 raises
``irq_fault_o`` once its code becomes 1. Two sources with code 2 (or 3) in
one cycle give one pulse.

Windowed watchdog
-----------------

The watchdog runs while CTRL bit 3 is set. Its counter holds the number of
cycles since the last service. It is held at 0 while the watchdog is
disabled, counts up from the first enabled cycle, and is set to 1 in the
cycle after a service. A watchdog fault is detected in the cycles listed in
the table below, and source 12 fires in the next cycle.

================================  ==============================================
Event in cycle *t*                Condition
================================  ==============================================
Early service                     ``wdg_service_i`` and counter < WDG_OPEN
Missed window                     No ``wdg_service_i`` and counter >= WDG_CLOSE
Wrong service value               ``wdg_bad_i``
================================  ==============================================

A service is therefore on time when the counter lies between WDG_OPEN and
WDG_CLOSE inclusive. A missed window restarts the counter as a service would,
so each further missed window raises source 12 again. A wrong value does not
restart the counter. With WDG_OPEN at 0 a service is never early. While the
watchdog is disabled, service writes of either kind are ignored.

Fail-safe output
----------------

While healthy, ``fail_safe_o`` alternates between ``01`` and ``10`` every
cycle, starting at ``01`` in the first cycle after reset. Once fail-safe is
taken it reads ``00`` from the next cycle until ``rst_n``.

The pair is held in two flops. Two independent frozen flags are set together
by a fail-safe reaction, each of them alone forces the output to ``00``, and
each one sets the other again in the next cycle. A toggle pair that is found
with both bits equal while healthy sets both frozen flags. A single upset of
any of these four flops therefore cannot make a frozen output toggle again,
and an upset of the pair itself while healthy ends in fail-safe rather than
in a pair that stops toggling at ``11``.

Alarm port
----------

``alarm_ack_o`` is driven from a register. It is low while ``rst_n`` is low
and in the first cycle after reset, and high from then on, so a packet is
accepted in every cycle in which ``alarm_valid_i`` is high. The sender must
hold the packet while ``alarm_ack_o`` is low. A loopback packet (kind 1) sets
``loopback_valid_o`` for one cycle in the next cycle with its alarm number on
``loopback_src_o``. It takes no reaction and sets no sticky bit. Heartbeat
packets (kind 2) are accepted and dropped. A level report (kind 3) is handled
as an alarm of the source it names.

Simultaneous events
-------------------

The outcome when a clear meets a new event in the same cycle is given in the
table below.

==================================  ===============================================
Case in one cycle                   Outcome
==================================  ===============================================
Source pulse and W1C of its bit     The sticky bit stays set
``ff_clear_i`` and a source pulse   The source is captured as the new first fault.
                                    The multiple flag reflects that cycle alone
``reset_req_clear_i`` and a         ``reset_req_o`` stays high
reset-request reaction
Fail-safe and any clear             Fail-safe is kept until ``rst_n``
==================================  ===============================================

Latent-Fault Self-Test
======================

Operation
---------

The self-test (``ksl_selftest``) is one small scheduler that serves both
builds through its parameter ``COPIES`` (2 or 3). It runs one check at a
time and keeps no table: the round position is a check code, an index and,
in the triple build, a copy number. The order of the checks, their bounds
and the information word are given in the self-test section of Kaslo-DCLS
Interface Specification.

The unit has the ports below. Every output is a register except
``st_inj_valid_o`` and ``lb_valid_o``, which are gated by the idle inputs of
the same cycle.

======================  =========  =====  ==============================================
Port                    Direction  Width  Description
======================  =========  =====  ==============================================
``enable_i``            in         1      CTRL bit 2
``period_i``            in         16     SELFTEST_CFG[15:0]
``busy_i``              in         1      Rollback, restore or replay running
``st_inj_valid_o``      out        1      Comparator injection for this compare frame
``st_inj_field_o``      out        6      Field of the injection
``st_inj_copy_o``       out        2      Copy of the injection (triple build)
``st_idle_i``           in         6      Channel idle flags of this compare frame
``st_hit_i``            in         1      Test flag of the compare or voter
``st_ecc_valid_o``      out        1      Self-test SRAM access request
``st_ecc_ready_i``      in         1      Request accepted
``st_ecc_flip_o``       out        39     Codeword bits to flip
``st_ecc_done_i``       in         1      Answer (one cycle)
``st_ecc_data_i``       in         32     Decoded data of the answer
``st_ecc_ce_i``         in         1      Correctable error in the answer
``st_ecc_ue_i``         in         1      Uncorrectable error in the answer
``lb_valid_o``          out        1      Loopback request (one cycle)
``lb_leaf_o``           out        7      Leaf of the loopback request
``loopback_valid_i``    in         1      Loopback packet at the collector
``loopback_src_i``      in         7      Leaf number of that packet
``src_fail_o``          out        1      Source 14 pulse
``src_fail_info_o``     out        32     Source 14 information word
``status_o``            out        32     ST_STATUS, bit 29 always 0
``split_i``             in         1      Split mode in force (split-lock configuration)
======================  =========  =====  ==============================================

Scheduler
---------

A 16-bit counter holds the cycles since the last round start and saturates.
A round starts when it reaches SELFTEST_CFG, so a change of the period takes
effect at once. The check code register doubles as the phase of the round
(1 comparator, 2 ECC correction, 3 ECC detection, 4 loopback), and a wait
flag separates issue from judgement. An abort flag is set in any cycle in
which an ECC or loopback check is outstanding while ``busy_i`` is high or
``enable_i`` is low, and turns the judgement into a repeat of the same check.

The comparator check drives ``st_inj_valid_o`` in the cycle in which the
field's ``st_idle_i`` bit is high, without a register in between, because
the idle flags belong to the frame on which the injection acts. The field
maps to its channel by fixed index ranges (0 to 9, 10 to 18, 19 to 23, 24 to
33, 34 to 43 and 44). ``st_hit_i`` is sampled one cycle later, which is the
status timing of the compare (t+3 for a t+2 frame). A rollback that starts
in the injection cycle suppresses that compare, and ``busy_i`` is then high
in the judgement cycle, so the check is repeated rather than failed.

The ECC checks hold ``st_ecc_valid_o`` from a register until
``st_ecc_ready_i``, with ``st_ecc_flip_o`` stable, and judge the next
``st_ecc_done_i`` pulse one cycle late. The pass result of the answer is
computed from ``st_ecc_ce_i``, ``st_ecc_ue_i`` and the pattern compare of
``st_ecc_data_i`` and registered with the pulse, because the decoder's path
from the shadow state does not meet 96 MHz with the judgement and report
logic behind it. The abort flag therefore covers the cycle of the answer as
well. The flip mask is a one-hot decode of the bit
position, ORed with the same decode rotated by one for the detection check.
The position register steps at the end of every round.

The loopback check pulses ``lb_valid_o`` and runs a 10-bit timer from 1. It
passes on ``loopback_valid_i`` with a matching ``loopback_src_i`` and fails
when the timer reaches ``KSL_ST_LB_TMO`` (320) without one.

The same timer bounds the two waits. It counts the cycles in which a
comparator check finds the block idle and its channel busy, and the cycles
in which the ECC request is held without ``st_ecc_ready_i``. It is cleared
at every judgement, so each check starts from 0. In the cycle in which a
waiting check finds the timer at 1,023 the check is skipped as not run, the
ECC request is dropped without acceptance, and the round position steps as
for a judged check. Sharing the loopback timer keeps the bound to one extra
timer bit and a compare with all ones.

A failure or a check not run loads the information word into a register and
pulses ``src_fail_o`` in the next cycle, with bit 14 set for a check not
run. ST_STATUS is built from the round count, the low twelve bits and bit 14
of that register and the running flag. Bit 29 is left 0, and the
configuration unit places the mode there.

While ``split_i`` is high, a round starts at the ECC correction check, so
the comparator checks are neither issued nor reported.

Non-interference
----------------

The self-test cannot delay normal work. A comparator injection lands only
in a channel that is idle in every copy, whose status no release or check
decision uses in that frame. The shadow state serves the ECC access only in
an SRAM cycle that nothing else wants and never counts it. A
loopback test waits for an idle subtree, and only one loopback is in the
network at a time, so a real alarm waits behind at most one test packet.

Checker and latent faults
-------------------------

The bound checker ``ksl_selftest_sva`` rebuilds the outstanding checks from
the ports alone. It asserts that an injection lands only in an idle channel
and only while ``busy_i`` is low and ``enable_i`` high, that no check is
issued while another is outstanding, that the ECC request is held stable
until accepted or withdrawn after exactly 1,024 cycles of waiting with a
not-run report, that source 14 fires exactly one cycle after a check that
was judged without a report and not aborted, with that check's information
word, that a comparator check is reported as not run only from a busy
channel after at least 1,024 cycles without a check, and that the round
count steps only at the end of a round.

Latent faults and the two endless waits are provided for the top-level
tests as force files in ``dv/faults``, each bound into ``ksl_dual_top`` and
armed by a plusarg, as listed below.

==============================  ==============================  ==============================================
File                            Plusarg                         Fault
==============================  ==============================  ==============================================
``ksl_fault_cmp_stuck.sv``      ``+ksl_fault_cmp_field=<f>``    Lowest-bit compare of field *f* stuck at equal
``ksl_fault_lb_cut.sv``         ``+ksl_fault_lb_leaf=<k>``      Loopback pending bit of leaf *k* never sets
``ksl_fault_ecc_nocorrect.sv``  ``+ksl_fault_ecc_nocorrect``    SRAM decoder passes the codeword uncorrected,
                                                                with its error flags intact
``ksl_fault_st_busy.sv``        ``+ksl_fault_st_instr_busy``    Instruction channel never idle for the
                                                                self-test
                                ``+ksl_fault_st_ecc_busy``      Shadow state never takes the self-test's
                                                                ECC request
==============================  ==============================  ==============================================

The two waits are forced for the triple build as well, by
``dv/faults/triple/ksl_fault_st_busy_triple.sv`` bound into
``ksl_triple_top``. The instruction wait is forced on the idle flag of the
compare (the voter), which then no longer follows the valids, so the compare
checker's idle assertion stands down in that run.

Limitations
-----------

Only the lowest bit of each field is flipped, so the compare of every other
bit is never exercised by the self-test. Walking the flipped bit through
every field would cost about 1,000 cells in the compare, the voter and the
self-test, which the area target does not allow. The compare takes
``st_hit_o`` from the inverse of the unflipped lowest-bit compare, so a
lowest-bit compare stuck at equal still produces the hit, and the comparator
check does not find the fault of ``ksl_fault_cmp_stuck.sv``. The ECC checks
find a decoder that no longer corrects only in rounds whose bit position
falls on a data bit (positions 0 to 31), which includes the first round
after reset.

Configuration Unit
==================

The configuration unit (``ksl_config``) is an APB4 subordinate. It holds the
safety settings (P2 registers) as a true copy and an inverted copy, compares
the copies every cycle, issues software commands and error injections as
one-cycle pulses, and reads back the status of the other units. Every output
toward the other units carries the true copy.

APB access
----------

The unit inserts no wait states. PADDR and PWRITE are registered in every
cycle, and the setup phase is marked by a registered flag, so the decode, the
read multiplexer and PSLVERR of the access phase work from registers and no
APB output depends on an APB input of the same cycle. The P2 index and the
status register of the read multiplexer are decoded from PADDR in the setup
phase and registered with it, so the path to PRDATA holds only the
multiplexer. PREADY
is a register that is low in reset and rises one cycle after ``rst_n``, so an
access whose access phase falls in that cycle waits one cycle. Every register is written whole, and PSTRB and PPROT
are not checked. An access to an address whose bits [1:0] are not 0 is
treated as unmapped.

PSLVERR is given in the access phase for the accesses below, and such an
access changes nothing.

* a read or write of an unmapped address (the read returns 0),
* a write to a read-only register,
* a write to a P2 register, INJ_CMP, INJ_ECC, INJ_CFG or INJ_ALARM while
  locked,
* in split mode, a write to INJ_CMP, or to SW_CMD with bit 0 set.

A read of a write-only register returns 0 without an error.

A write in access cycle *t* updates a register at the end of *t*, so a read
in any later access returns the new value. A command or injection write sets
its output pulse in cycle *t+1*. A W1C or FAULT_CLEAR write therefore changes
the collector state at the end of *t+1*, which the next APB read sees.

Unlock
------

Writing ``0x4B53_4C55`` and then ``0xB4AC_B3AA`` in two consecutive KEY
writes unlocks. Accesses to other registers between the two KEY writes do
not break the sequence. Any other KEY write locks, including a first key
written while unlocked, which starts a new sequence. LOCK bit 0 reads 1 from
the access after the second key. Reset locks.

Register map
------------

The register map, with offsets, fields, reset values and access, is given
in the Kaslo-DCLS Interface Specification, section Register Map.

Safety settings
---------------

Each P2 register is held twice: a true copy and a copy that stores the
complement. The thirty-eight registers are numbered by the P2 index in the
table below, which INJ_CFG uses and which the integrity source reports.

=========  ====================================
Index      Register
=========  ====================================
0 to 7     CTRL, RB_WINDOW, DRAIN_TMO, HALT_TMO, SCRUB_RATE,
           SELFTEST_CFG, WDG_OPEN, WDG_CLOSE
8 to 15    WIN0_BASE, WIN0_MASK, WIN1_BASE, ... WIN3_MASK
16 to 19   REACT_INT0 to REACT_INT3
20 to 35   REACT_EXT0 to REACT_EXT15
36, 37     RESTORE_TMO, HB_PERIOD
=========  ====================================

Each output carries the true copy, except ``hb_period_o``, which carries
HB_PERIOD raised to 256 when it is below 256. The reactions of the reserved
sources 22 to 31 are not stored, and that of source 21 is stored only in the
split-lock configuration. REACT_INT2 therefore holds the nibbles of sources
16 to 20 in bits [18:0], and also that of source 21 in bits [22:20] in the
split-lock configuration, and REACT_INT3 holds no bit at all. The codes that
are not stored reach the collector as 0.

A write updates both copies in the same cycle. Every cycle each register's
copies are compared over all its stored bits. In the first cycle in which a
register's copies differ, the configuration integrity source
(``src_cfg_integ_o``, collector source 9) is raised for one cycle in the
next cycle, with the register's P2 index as information word. A difference
that persists raises no further pulse. If several registers start to differ
in one cycle, one pulse names the lowest index. A register that differs and
is then rewritten is repaired, and a later difference pulses again.

Software injection
------------------

Injections need the unlock and take effect only when bit 31 (go) is set. For
a write in access cycle *t*:

* INJ_CMP pulses ``inj_cmp_valid_o`` in *t+1* with the field index. The
  compare unit flips the lowest bit of that field of core 1's copy for one
  compare cycle.
* INJ_ECC pulses ``inj_ecc_valid_o`` in *t+1* with the shadow word and a
  39-bit flip mask. The mask holds bit a, and bit b as well when bit 30 is
  set. Equal a and b give one flipped bit, and a bit number above 38 adds
  nothing to the mask.
* INJ_CFG rewrites the inverted copy of the chosen register at the end of
  *t+1* with the complement of its true copy, the chosen bit flipped.
  ``src_cfg_integ_o`` pulses in *t+3*. An index of 38 or more, or a bit
  that the register does not store, changes nothing and raises nothing. Only the
  inverted copy changes, so the outputs and the read value keep the true
  copy.
* INJ_ALARM pulses ``inj_alarm_valid_o`` in *t+1* with the leaf number on
  ``inj_alarm_leaf_o``. The alarm network raises a real alarm at that leaf.

The field index, shadow word, flip mask, leaf number and W1C masks are valid
only in the pulse cycle *t+1*, and the receiving units take them in that
cycle.

Commands
--------

Writes to the command registers give the one-cycle pulses below in cycle
*t+1*. W1C writes clear the sticky bits written as 1.

==============  =======  =========================================
Register        Bit      Pulse
==============  =======  =========================================
SW_CMD          0        ``sw_rollback_o``
SW_CMD          1        ``mm_clear_o``
SW_CMD          2        ``sw_alarm_o`` (source 15)
WDG_SERVICE     value    ``wdg_service_o`` for ``0x5AFE_C0DE``,
                         otherwise ``wdg_bad_o``
FAULT_CLEAR     0        ``ff_clear_o``
FAULT_CLEAR     1        ``reset_req_clear_o``
SRC_INT         31:0     ``w1c_int_o``
SRC_EXTk        31:0     ``w1c_ext_o`` bits [32k+31:32k]
==============  =======  =========================================

Split-lock configuration
------------------------

The parameter ``SPLIT_LOCK`` is 1 in the split-lock configuration and 0 in
the dual and triple builds. The values that depend on it are listed in the
table below.

=====================  =================================  =====================
Item                   ``SPLIT_LOCK`` 1                   ``SPLIT_LOCK`` 0
=====================  =================================  =====================
BUILD                  ``0x0000_1221`` (bit 12 set)       ``BUILD_VALUE``
Source 21 nibble of    Stored, reset 5 (fail-safe), so    Not stored, reads 0
REACT_INT2             the register resets to
                       ``0x0055_5153``
MODE_STATUS            [0] ``split_i``, [1] 1, [31:16]    0
                       count of ``mode_diff_i`` pulses,
                       saturating
ST_STATUS bit 29       ``split_i``                        The self-test's bit,
                                                          which is 0
Split-mode refusals    As listed under APB access         None
=====================  =================================  =====================

The refusal of SW_CMD reads bit 0 from the command data register, which
holds PWDATA of the setup phase, so PSLVERR has no path from PWDATA.

Implementation
==============

The P2 banks sit in ``ksl_config_regs``. Each copy of each register loads
through its own clock gate (``ksl_clock_gate``), 74 gates in all, and only
the named bits are stored, 807 bits per copy (810 in the split-lock
configuration). REACT_INT3, which stores no bit, has neither flops nor
gates. The table of stored bits and reset values is kept in ``ksl_config``
and passed to the banks as parameters, so the compare and the read path of the configuration unit see
the bits that are not stored as constants even when the hierarchy is kept.
The banks are reset because they are control state. One decoded register
select serves the write enables, the read path and the injection, and
during an INJ_CFG, in the cycle after the access, which is never an access
phase, it selects the target register, whose index the access phase of the
INJ_CFG write loads into the registered P2 index in place of the decoded
PADDR. The command data register loads
PWDATA in every cycle without a reset or an enable, because it is read only
with the pulses of the cycle after the write. INJ_CFG takes its bit number
from it, and the index of the integrity source loads in
every cycle, because it is read only with its pulse and is 0 otherwise.

The collector picks the lowest internal source with a two's-complement
isolate of the lowest set bit, so no loop searches the sources, and it
reduces the reaction decode of an alarm to a single 128-way selection
because at most one packet arrives per cycle. The interrupt level is taken
from the next value of every sticky bit, which already holds the alarm of
the current cycle and the W1C, so it needs no code from that selection. The first-fault information
multiplexer carries only the bits that the source table defines, and
reserved sources have no logic. One magnitude comparator serves the
watchdog, against WDG_OPEN in a service cycle and against WDG_CLOSE in any
other cycle. The first-fault source and information word hold until the next
capture and load through a clock gate (``ksl_clock_gate``) that is also open
in reset. The alarm's sticky bit is read through a second 128-way
selection on the same source number, which replaces the selection of a
separate enable bit. Both selections are AND-OR trees over one decode of the
source number, the decode that also sets the sticky bit.

Both units carry bound SystemVerilog checkers (``ksl_fault_collector_sva``
and ``ksl_config_sva``). They check the APB4 phases and that PSLVERR appears
only in an access phase, that locked P2 writes are refused and change
nothing, that the fail-safe pair never toggles once frozen, that the first
fault is stable until cleared, and that the integrity source fires for every
new difference between the copies. The collector checker also checks that a
source with code 0 is never captured and takes no reaction, that an external
source acts only when its sticky bit is clear and rises, and that every alarm
or level report sets its sticky bit. The configuration checker checks that
the reserved reaction bits stay 0 and that an INJ_CFG index past the table
changes neither copy.

Wrappers
========

The synchronizer wrapper (``ksl_sync``) is a chain of ``STAGES`` behavioural
flops per bit, reset to 0, with ``STAGES`` of at least 2. An input change
appears at ``q_o`` after ``STAGES`` clock edges.

The clock-gate wrapper (``ksl_clock_gate``) gives ``clk_o = clk_i & latch``,
where the enable latch is transparent while ``clk_i`` is low. For synthesis
the wrapper is read with ``KSL_ASIC`` defined, which instantiates the IHP
cell ``sg13g2_lgcp_1`` (pins ``CLK``, ``GATE``, ``GCLK``), so the elaboration
check sees a library cell and no inferred latch. Without the define the
latch is a simulation model and is reported as a latch by Yosys.

Fan-out, compare and sequencer checkers
=======================================

Each unit has a bound checker with concurrent assertions, written from this
section without reference to the unit's internals, except that the fan-out
checker reads the delay stages, the compare checker the realignment stages
and the sequencer checker the state register. The checked rules are summarised below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Assertions
   * - Fan-out
     - Copy 0 equals the bundle outside the interrupt fields. Interrupt and
       NMI masking. NMI set, clear, hold and reset. Copy k equals copy 0
       delayed by k times ``STEP``. Idle control bits after reset. Stored
       polarity of every stage.
   * - Core ports (``ksl_core_reset_sva``, bound into both tops)
     - No instruction RVALID, data RVALID or BVALID toward a core in a cycle
       in which its ``cN_rst_n_o`` is low, from the edge after the first
       one that samples ``rst_n`` low.
   * - Core readies (``ksl_halt_ready_sva``, bound into both tops)
     - In the dual build and in lock mode, no instruction ARREADY, data
       ARREADY, AWREADY or WREADY toward a core from the first cycle of its
       ``cN_halt_req_o`` to the cycle before its ``cN_resume_o``, for a
       rollback and for an escalation alike. In the triple build, none toward
       core 0 from the freeze, or from the cycle after a frame whose voted
       halt acknowledge is high in a restore, to the cycle before
       ``c0_resume_o``, and none toward cores 1 and 2 one and two cycles
       later. From an escalation's source 1 pulse until ``rst_n`` (in the
       triple build a restore failure's), with each core's skew, no ready
       and no new response toward a core, which is held halted out of reset
       in the dual build and in reset in the triple build.
   * - Compare
     - A bit-level reference compare with its own field table and code list
       checks every status output in t+3 and every event, code and multiple
       flag in t+4. Polarity of the realignment stages. No event without a
       difference. A self-test injection
       alone never raises an event, and a real difference beside it always
       does. Suppression windows of the compare. First code capture and
       hold, event count step and hold.
   * - Rollback
     - State legality and terminal escalated state. Coherence of the freeze,
       halt request, busy, commit enable and flush outputs. Start on a
       trigger, no start while disabled, no freeze without a cause. Events
       in the reset step absorbed. Reset step of exactly four cycles. Restart
       and count on a mismatch after the reset step and on a halt time-out.
       No restart by a collector or software request. Restore start only
       after both acknowledges and core 1's reset. Restore writes one at a
       time and only while held. Resume only after the pc write and the
       drain, with both acknowledges high and within the restore time-out,
       as a one-cycle pulse. Duration register. Escalation on departure,
       restore error, drain time-out and restore time-out, the last exactly
       ``restore_tmo_i`` plus one cycles after ``rs_start_o``. A reference window
       counter of the last two start cycles decides every cause 1
       escalation.

Sequencer limitations
=====================

NMI stays asserted toward the cores from the request until its trap entry
commits, which is at least three cycles after core 0 takes the trap. The
cores must not take a second NMI trap in that time.

A restart orphans a running restore stream, and the next stream starts only
when that one has ended, which adds up to the length of one stream (about 45
cycles) to a restarted rollback.

Area
====

Cells by unit
-------------

The area target is counted by ``make synth`` on the flat netlist of the dual
build. The same run keeps the hierarchy in a first pass and writes that
netlist, and ``make synth-units`` sorts each unit's cells from it. Flops are
counted by register bank. Every other cell is placed in a group by the
registers and outputs that its fan-out cone reaches, and ``buf_1`` cells
inserted by ABC are counted apart. The unit totals are upper bounds, because
constants tied at the top do not cross a unit boundary in that pass, so the
units add up to about 280 cells more than the flat total.

The tables below give the units of the configuration, I/O log and smaller
units as measured on the design before the area changes of this section, when
``make synth`` gave 31,066 cells for the dual build. Each is introduced by its
total.

The I/O log (1,554 cells) is dominated by its eight entries and the replay
read path.

==================================================  ======
Group                                               Cells
==================================================  ======
Entry flops, 8 entries of 82 bits                   656
Other flops (departure word, pointers, flags)       47
Replay read multiplexer and field compare           479
Pointers, count and commit compare                  244
Entry load enables and clock gates                  64
Buffers and other                                   64
==================================================  ======

The configuration unit (5,831 cells) spends most of its logic on the two
copies of the P2 registers, their compare and the read path.

==================================================  ======
Group                                               Cells
==================================================  ======
P2 bank flops, 807 bits in each copy                1,614
Other flops (word differences, command data,        120
address, injection)
Integrity compare and lowest-word encoder           1,709
Read multiplexer to PRDATA                          934
Command decode and outputs (W1C masks, ECC flip     451
decoder, pulses)
Reset values on the bank inputs                     418
Bank write data and enables                         252
Clock gates                                         74
Buffers and other                                   259
==================================================  ======

The compare unit (2,593 cells) holds two realignment stages and the
registered retire record.

==================================================  ======
Group                                               Cells
==================================================  ======
Realignment flops, two stages of 366 bits           732
Retire record and field result flops                201
Other flops (codes, event count)                    45
Field comparators and reductions                    998
Inverters of the second stage                       366
Event encoder and counters                          226
Buffers, clock gates and other                      25
==================================================  ======

The fault collector (2,288 cells) is mostly reaction logic over the 148
sources.

==================================================  ======
Group                                               Cells
==================================================  ======
Flops (sticky bits 149, watchdog 32, first fault    240
40, other 19)
Reaction decode and outputs, with the 128-way       1,296
code and sticky selection of an alarm
Watchdog counter and comparator                     257
First-fault capture multiplexer                     231
Sticky bits and W1C                                 150
Buffers, clock gate and other                       114
==================================================  ======

The input fan-out (1,222 cells) is two delay stages and the interrupt
register.

==================================================  ======
Group                                               Cells
==================================================  ======
Delay stage flops, two stages of 269 bits           538
Interrupt line flops                                64
NMI flops                                           2
Stage inverters, interrupt masks and idle values    603
Buffers and other                                   15
==================================================  ======

The rollback sequencer (910 cells) is mostly counters.

==================================================  ======
Group                                               Cells
==================================================  ======
Flops (window counters 64, restore item 44,         195
statistics 32, timers 32, state and control 23)
Window counters and escalation                      383
Timers and counters                                 277
Buffers and other                                   55
==================================================  ======

The self-test (627 cells) is mostly its timers and sequencing.

==================================================  ======
Group                                               Cells
==================================================  ======
Flops                                               80
Timers                                              196
ECC flip decoder                                    115
Sequencing and checks                               216
Buffers                                             20
==================================================  ======

The alarm network (4,447 cells) is at its guide.

==================================================  ======
Group                                               Cells
==================================================  ======
Flops (synchronizers 256, leaf state 256, routers   937
and tree 425)
Router arbiters and links                           1,595
Leaf edge and pending logic                         512
Injection and loopback selection into the leaves    703
and routers
Heartbeat, level reports and dead links             358
Buffers and other                                   342
==================================================  ======

Where the cells can come from
-----------------------------

The dual build must lose about 1,400 cells. The commit gate and the shadow
state are expected to give about 1,000 of them, so the units above must give
the rest, about 400. The study shows the following levers, before any RTL
change.

* The I/O log costs about 140 cells per entry (82 flops and its share of the
  read multiplexer and compare), so a depth equal to the derived bound is
  the largest single lever of these units.
* The command data register of the configuration unit carries a reset and a
  load enable, although every consumer reads it only with the pulse of the
  cycle after the write. About 60 to 90 cells.
* The configuration compare, the read multiplexer and the collector's
  reaction decode are required every cycle and are close to one or two cells
  per bit, so they give little without dropping a feature.
* The compare unit, the fan-out and the alarm network have no payload flop
  with a reset or an enable, and their inverters come from the
  opposite-polarity storage that the plan requires.


Results
-------

The levers were applied one at a time, and each step was measured by
``make synth`` on the dual build, as listed in the table below. The per-unit
counts come from the same runs. The flat count moves by up to about 200
cells between runs whose RTL differs in one unit only, because ABC maps the
flattened netlist as one piece, and the per-unit counts of units whose RTL
did not change move by up to about 100 cells. A single step smaller than
that is not resolved.

===========================================  ======  =====  =====  ======  =========
Step                                         Flat    Slack  I/O    Config  Collector
                                                     (ns)   log
===========================================  ======  =====  =====  ======  =========
Before the changes                           31,066  1.31   1,554  5,831   2,288
Command data register without reset or       30,885  1.70   1,564  5,933   2,288
enable
I/O log depth 7                              30,905  1.93   1,666  5,933   2,288
Read index decoded in the setup phase        30,977  1.24   1,661  6,020   2,288
Copies compared as masked words, P2 read     30,769  1.53   1,666  5,786   2,288
through the one-hot select
One decode of the alarm source in the        30,535  1.67   1,657  5,786   2,375
collector
Injection bit from the command data,         30,711  1.68   1,688  5,691   2,356
integrity index without reset or enable
INJ_CFG target loaded into the P2 index      30,519  1.89   1,688  5,784   2,375
===========================================  ======  =====  =====  ======  =========

The dual build ends at 30,519 cells, 547 below the start, with a setup slack
of 1.89 ns and no input-to-output path. The units whose RTL was not changed
end at 2,617 (compare), 1,222 (fan-out), 965 (rollback sequencer), 638
(self-test) and 4,449 (alarm network) cells. The triple build went from
34,510 to 33,961 cells, with a slack of 1.19 ns against 1.46 ns before
(``make synth TOP=ksl_triple_top``).

The log depth of 7 takes out 83 flops, but the index logic of a depth below
a power of two costs about as many cells, so the step shows no saving
within the variation. The depth has since been set to 5 (I/O log, Depth),
and no figure of this section was measured at that depth. The masked-word compare and the one-hot read of the P2
registers give the largest step of these units.

The worst path to ``s_apb_prdata`` has 4.36 ns of slack before the changes,
5.25 ns with the read index registered and 5.75 ns once the injection
multiplexer is off the path, in the timing check of ``make synth``, which
has no wire load.

Release fixes and split-lock mode
---------------------------------

Synchronous resets on every control register added about 370 cells to the
dual build, and the clash report's address register about 70. The levers in
the table below were measured one at a time from 29,771 cells (slack
2.00 ns), each by ``make synth`` on the dual build, and then together. As
above, a single flat figure is not resolved below about 200 cells, so the
per-unit count of the changed unit is the better guide.

===========================================  =======  =====  ==================  ====
Lever                                        Flat     Slack  Unit before, after  Kept
===========================================  =======  =====  ==================  ====
Sequencer window valid flags removed (the    29,824   1.50   982 from 1,003      yes
counters are reset)
I/O log count and replay counters of 3 bits  29,441   1.59   1,164 from 1,243    yes
Collector sticky bits only for the sources   30,033   1.86   2,289 from 2,387    yes
that the build raises
Shadow ECC information word without reset    29,697   1.88   5,251 from 5,265    yes
or enable
Clash address from an existing register      none     none   none                no
All kept levers together                     29,674   1.79
===========================================  =======  =====  ==================  ====

No other register holds a clashing load's address, because the load is
neither held nor issued, so the clash report keeps its own register. The
collector's step raised the flat count alone and lowered it together with
the others, which is the variation described above.

Held responses, resume mask and cause 6
---------------------------------------

Responses held through a freeze, the interrupt mask of the resume cycle and
the escalations of cause 6 took the dual build from 29,609 to 30,031 cells,
31 over its target. The levers in the table below brought it back. Each
keeps the unit's ports cycle for cycle. Each was measured by ``make synth``
on the dual build, with the levers of the rows above it in the same unit in
place and no other, so every unit starts from 30,031 cells. The unit
figures are from the hierarchy-kept pass of the same run.

===========================================  ======  =====  ===================
Lever                                        Flat    Slack  Unit before, after
                                                     (ns)
===========================================  ======  =====  ===================
Sequencer window counters and statistics     29,596  1.82   990, 895
behind clock gates, the decrement without
saturation
Shadow state: mtvec code from the store's    29,574  1.75   5,245, 5,162
head encoder, vector offset gated into the
add, pc-field select from the tail
Shadow state: self-test codeword from a      29,551  1.66   5,162, 5,129
constant, no pattern input to the head
encoder
Shadow state: error counters and scrub       29,257  1.40   5,129, 5,044
timer behind clock gates
Level report searched from a Gray-order      29,556  1.65   4,435, 4,431
pointer, heartbeat leaf ORed in
Collector reaction terms without the         29,673  2.11   2,265, 2,272
redundant enable, lowest source by a
prefix OR
Gate: one commit compare per entry, one      29,866  1.32   5,878, 5,828
flag decoder, no reset on the delay line's
fields and the registered log answer
Gate: one adder for the next sequence        29,629  1.45   5,828, 5,858
number, check distance from one shared count
All levers together                          29,245  1.30
===========================================  ======  =====  ===================

Only the sequencer and the shadow state lose clearly more cells than the
variation of their unit. The flat figures of single levers are not resolved,
and the level report and the gate changes are kept because they remove an
adder or a comparator that the unit no longer needs. ``make synth`` checks
the count against the target in every run.

A lever that was measured and not kept is the compare of the configuration
copies mapped as one XNOR cell per bit by a kept net. It removes about 390
cells of the unit, but the cells are larger, so the area grows. Flops with
an inverted output would save an inverter per bit of the opposite-polarity
stages of the compare and the fan-out, about 635 cells, but Yosys does not
use that output, and a wrapper around the library cell was not written.

On the RTL as delivered, ``make synth`` gives 29,412 standard cells for the
dual build, 32,394 for the split-lock configuration and 33,227 for the
triple build. The split-lock mode therefore costs 2,982 cells in this pair
of runs against the plan's guide of 2,200, most of them in the split port.

Layout Constraints
==================

The block is laid out at 96 MHz (``clk``, period *T* = 10.417 ns) at the slow
(1.08 V, 125 C) and fast (1.32 V, -40 C) corners of the PDK, with
``syn/ksl.sdc`` for every stage of the flow.

Its neighbours sit on the island's one balanced clock tree, so their flops
are clocked at about the block's own insertion delay *Lb*. Every input and
output delay is therefore measured from the clock edge at one register of
the block and widened by a skew allowance *s* = 0.25 ns on both sides. The
neighbour's edge then lies anywhere from *Lb* - *s* to *Lb* + *s* at each
corner, and each of the four port checks takes its worst edge. The
allowance also covers the block's own tree, whose registers must lie within
*s* of the reference register at both corners (Sign-off). At 0.15 ns the
routed trees of the dual build and the split-lock configuration spread to
0.22 ns and 0.18 ns from their reference registers at the slow corner, so
*s* is 0.25 ns. The delays are listed in the following table.

=========  ==================  ==================
Delay      Inputs              Outputs
=========  ==================  ==================
Maximum    0.2 *T* + *s*       0.2 *T* + *s*
           (2.333 ns)          (2.333 ns)
Minimum    -*s* (-0.250 ns)    -*s* (-0.250 ns)
=========  ==================  ==================

The window is placed by a reference pin rather than by the source latency
of a virtual clock, because one SDC cannot set a clock latency per corner in
OpenSTA, and a single window covering both corners would need about 1 ns of
hold padding on every port. Before the clock tree is built every register is
clocked at 0 ns and a fixed register serves as the reference. After the
tree, the hook ``syn/cts_post.tcl`` takes the register whose latency lies
nearest the mean over all registers at both corners, reads the constraints
again with that register and only then repairs timing. ``make pnr-latency``
reports the mean, minimum and maximum latency per corner and the latency of
the reference register, and the layout check fails if the reference lies
more than *s*/2 from the mean at either corner.

The SDC holds no timing exception. For the floorplan repair alone, while the
reset still reaches every register unbuffered, the flow leaves ``rst_n`` out
of timing, and it times the reset in full from placement on. Paths that fail
inside the block are fixed in the RTL.

Flow Settings
-------------

``make pnr`` runs the stock flow of the PDK's platform with
``syn/config.mk``. The settings that depart from the platform's defaults
and bear on the cell count or on routing are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Setting
     - Value
     - Reason
   * - ``REMOVE_ABC_BUFFERS``
     - 1
     - Synthesis leaves about 8,500 buffers in the dual build, most of them
       on register outputs. The floorplan removes them, and placement
       buffers only the nets that need it
   * - Tie sharing (``syn/gpl_post.tcl``)
     - 12 loads per tie in a 25 um bin
     - SG13G2 has no flop without a reset pin, so every register of the
       synchronous design ties its ``RESET_B`` high, and the floorplan gives
       each load a tie cell of its own (about 8,100 in the dual build).
       After global placement the ties of one bin are merged, which removes
       about 6,200 cells and their nets from routing. A tie that drives a
       port keeps its own net
   * - Routing tracks (``syn/make_tracks.tcl``)
     - Metal2 and Metal4 at 0.48 um, Metal1, Metal3 and Metal5 at 0.42 um
     - The pitches of the technology LEF. The platform's track script
       swaps them, which puts the vertical Metal2 tracks off the cell
       site's 0.48 um grid, on which the cells' Metal1 pins are drawn. The
       detailed router's first pass then left about 53,000 Metal2 shorts
       and spacing violations in each build
   * - Global routing derating (``syn/fastroute.tcl``)
     - Metal2 50%, Metal3 30%, Metal4 and Metal5 5%
     - Every pin's via and access stub lands on Metal2, which the global
       router does not count. At the platform's 5% on every layer it used a
       third of Metal2, left Metal4 and Metal5 nearly empty, and the
       detailed router's first pass ended with about 25,000 Metal2 shorts
       and spacing violations
   * - Placement density
     - 0.56 in the dual build, 0.60 in the split-lock and triple builds
     - At 0.60 the dual build's global route ran over capacity (GRT-0232)
       after the hold repair on the global route added 236 buffers, in the
       incremental route that follows the repair. The other two builds
       route at 0.60
   * - Cell padding
     - one site on each side, in global and detailed placement
     - A free site beside each cell gives the pins of neighbouring cells a
       Metal2 track of their own
   * - Port placement
     - none on the bottom edge up to x = 900 um
     - The SRAM lies on the core's bottom edge from x = 60 to 845 um, so
       ports on that stretch reach the core only around the macro's ends
   * - SRAM placement (``syn/macro_place.tcl``)
     - on the core's bottom edge at x = 60.48 um, pins facing the core
     - Cells placed in a channel below the macro reach the core only around
       its ends. With a 40 um channel, the ECC decode of the SRAM read was
       spread across it, with wires of up to 0.15 pF, and failed setup by
       0.08 ns after global routing
   * - Clock tree
     - sink clustering, macro clusters of 10 within 150 um, a buffer every
       75 um and at every branch point
     - The clock gates and the SRAM are macro sinks, and tight clusters of
       them shorten the insertion delay. Without the repeaters the upper
       levels of the tree run unbuffered across the core, and the register
       latencies of the dual build spread over 0.55 ns at the slow corner
   * - Clock routing (``syn/fastroute.tcl``)
     - Metal4 and Metal5
     - Routed on every layer, the clock nets of the dual build spread the
       register latencies over 0.33 ns at the slow corner on the global
       route, and over 0.19 ns on the two top layers
   * - Timing repair
     - after the clock tree in ``syn/cts_post.tcl``, and after global
       routing, hold margin 0.2 ns
     - The port delays need the reference register, which exists only
       after the tree, and the clock nets come out longer on the global
       route than estimated at placement
   * - Design repair margins (``syn/grt_pre.tcl``)
     - 20% below each capacitance and slew limit, in the repair on the
       global route only
     - The last design repair runs on the global route, and detailed
       routing lengthens some wires after it. Without a margin, an SRAM
       read data pin of the triple build ended at 0.0675 pF against its
       0.064 pF limit, and the dual build's worst pin just over it. With
       the margins in the placement repair as well, the dual build's
       global route ran over capacity after antenna repair
   * - Antenna repair
     - after global routing and after detailed routing
     - With the settings above the repair after global routing takes under
       a minute. After detailed routing the dual build took 82 and then 2
       diodes, the split-lock configuration 67, and the triple build 64 and
       then 1, each ending with no antenna violation

Sign-off
--------

``make pnr`` lays out the dual build, the split-lock configuration and the
triple build whole, each from its full-size netlist, and a layout is signed
off when the check of ``scripts/check_pnr.py`` and ``make gls`` pass on it.
Both run at the end of each build's flow, and ``make pnr`` fails if either
fails for any build. ``make pnr-check`` runs the check alone on the run
folders named by ``DUAL_PNR_HOME``, ``SPLIT_PNR_HOME`` and
``TRIPLE_PNR_HOME``. A figure that is missing or does not parse fails the
check like a figure out of its limit. The summary lines at the top of
``6_ksl_signoff.rpt`` are written by ``syn/final_report.tcl`` at the end of
the flow, followed by the worst paths and the worst port paths of each
corner. A summary line that does not parse, or that appears twice, fails.
The figures are read from the files in the following table, which are found
in the flow's reports, logs and results folders of the build.

.. list-table::
   :header-rows: 1
   :widths: 22 36 42

   * - Check
     - Read from
     - Passes when
   * - Report lines
     - ``6_ksl_signoff.rpt``, lines ``corner``, ``latency``, ``reference``,
       ``nets``, ``design_is_routed`` and ``cells``
     - Every summary line parses and none is repeated
   * - Size
     - ``cells`` line, core area and utilisation in ``6_report.json``
     - The layout holds one macro
   * - Layout files
     - ``6_final.gds``, ``6_final.odb``, ``6_final.v`` and ``5_route.odb``
       in the results folder
     - The three final files are present, not empty and not older than
       the routed database, and the GDS holds a structure named after the
       top
   * - Report dates
     - ``5_route_drc.rpt``, ``drt_antennas.log``, ``5_2_route.log``,
       ``6_ksl_signoff.rpt``, ``6_report.json``
     - The route's reports and log are not older than ``5_1_grt.odb``, and
       the sign-off figures not older than ``6_final.odb``. A run folder
       that is copied must keep its file times
   * - Setup and hold
     - ``corner`` line of each corner, in ns to six decimals
     - Worst slack has no minus sign and is less than *T* (a corner with no
       timed path reports a huge slack), and TNS is 0, for setup and for
       hold, at the slow and at the fast corner
   * - Capacitance and slew
     - Final violation counts and worst slack against each limit in
       ``6_report.json``
     - No violation of the library's capacitance or slew limits and no
       negative slack against them. The pins over the library's default
       fanout limit of 8, most of them clock tree leaves, are printed only,
       because no cell delay is characterized against fanout
   * - Routed nets
     - ``nets`` and ``design_is_routed`` lines
     - Every signal net with two or more pins has a wire and
       ``design_is_routed`` is 1
   * - Router DRC
     - Last violation count in ``5_2_route.log``, entries of
       ``5_route_drc.rpt``
     - Both are 0
   * - Ports
     - Port lists of ``6_final.v`` and of the synthesized ``1_2_yosys.v``
     - The layout has every port bit of the synthesized netlist and no
       other
   * - Clock
     - ``create_clock`` in ``6_final.sdc``
     - ``clk`` has the period *T*
   * - Port delays
     - ``6_final.sdc``, port list of ``6_final.v``, ``syn/ksl.sdc`` for *s*
     - Every port bit but ``clk`` has a minimum and a maximum delay, all at
       the values of the delay table above and from one reference pin
   * - Reference pin latency
     - Port paths in ``6_ksl_signoff.rpt``
     - The four worst port paths of each corner show the same positive
       clock arrival at the reference pin, within 5 ps
   * - Reference against mean
     - That arrival and the ``latency`` lines
     - The reference lies within *s*/2 of the mean register latency at
       both corners
   * - Timing exceptions
     - ``syn/ksl.sdc`` and ``6_final.sdc``
     - Every exception in ``syn/ksl.sdc`` has a comment line of three or
       more words above it, and ``6_final.sdc`` holds the same number
   * - Constraint commands
     - ``6_final.sdc``, ``6_1_fill.sdc``
     - The final constraints hold one clock and only port delays, drives,
       loads and the counted exceptions, every port delay, drive and load
       line has the form that ``syn/ksl.sdc`` writes, every input bit has the
       ``sg13g2_buf_4`` drive and every output bit the 10 fF load, and
       ``6_1_fill.sdc``, from which the sign-off timing is read, is the
       same file
   * - Registers timed
     - ``latency`` lines, flops and macros of ``6_final.v``
     - The latency figures cover every flop and macro of the netlist
   * - Antenna
     - Last net and pin counts in ``5_2_route.log``, ``drt_antennas.log``
     - Both counts are 0 and no entry of ``drt_antennas.log`` is marked
       violated. A missing count or report fails
   * - Clock spread
     - ``reference`` lines of ``6_ksl_signoff.rpt``, one per corner, with the
       reference register's latency and the lowest and highest register
       latency on the routed parasitics, and *s* from ``syn/ksl.sdc``
     - Every register latency lies within *s* of the reference register's
       at the slow and at the fast corner, compared at the report's
       resolution of 1 ps, and the reported reference pin
       is the one of ``6_final.sdc``
   * - Stage logs
     - Every stage log ``1_*.log`` to ``6_*.log`` but the one of
       ``make pnr-latency``
     - Every stage of the flow has its log, each holds its elapsed time,
       and none holds an error line of OpenROAD, Yosys or KLayout or a
       non-zero exit or a kill of the timed command. The stage times and their sum are
       reported

``make gls`` takes ``6_final.v`` of each build from ``PNR_HOME``, or of the
build named by ``TOP`` and ``CONFIG``, which may also be given any other
netlist of that build by ``GLS_NETLIST`` (for example the synthesized
``1_2_yosys.v``). The flow
writes ``6_final.v`` without its physical-only cells (fill, decap and
antenna diodes), and the PDK's rows have no tap cells, so only logic cells,
tie cells and the SRAM macro are simulated. Both runs are without delays.
The steps are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Step
     - Run
     - Passes when
   * - Netlist for Verilator
     - Yosys builds every cell from its function in the typical Liberty
       file and the clock gate from ``dv/gls/sg13g2_lgcp_1.v``, connects the
       signals that the dual harness reads inside the design to the Q pins
       of their registers, and flattens the netlist
     - Every probed register is found on exactly one net
   * - Top-level test
     - The netlist with the SRAM model in the Verilator harness of the
       build, test ``top_r10_rollback_time`` (dual) or ``triple_smoke``
       (triple), with random initial state
     - The test passes against the reference model
   * - Reset from unknown state
     - Icarus with the PDK's cell models and ``-gno-specify``, every input
       idle, ``rst_n`` low for 16 cycles and then high for 32
       (``dv/gls/ksl_gls_reset_tb.v``)
     - No control output (handshakes, core resets, halt, restore and resume
       strobes, interrupts, ``fail_safe_o``, ``reset_req_o``) is unknown at
       any falling edge after reset

Note that without delays Icarus carries the clock down the buffers of the
tree one event after another, so a register near the root can change before
a register at a leaf has sampled. The reset check asks only for known values,
which that order does not change, so the Icarus run is no functional check
of the routed netlist. Verilator evaluates the whole clock tree before any
register is clocked.

Formal Proofs
=============

Two SymbiYosys files in ``formal/`` prove the system-side properties of the
commit gate and the I/O log, and ``make formal`` runs every task of both.
Each file holds a proof at reduced sizes, the same proof at full size and a
cover check at reduced sizes. The target fails when a task fails, errors,
times out (``FORMAL_TIMEOUT``, 300 s) or ends undecided. Each harness drives
every input of its unit freely, except where an assumption listed below
follows the core interface contract, a rule of a neighbouring unit or a
reduction, and asserts the property on the unit's outputs.

Both properties are proved unbounded. The proofs run ``mode prove`` with the
``smtbmc`` engine, which is k-induction with the base case checked to the
same depth. Induction needs the state of the harness tied to the unit's own
state, so each harness also asserts strengthening invariants (pointer and
count relations, entry order, the tracked entry's fields and flags), and the
proof covers them too. The cover check shows that the tracked requests do
reach the events on which the properties fire, and that a tracked error flag
is kept until its number commits.

Reduced sizes
-------------

With ``KSL_FORMAL_SMALL`` defined, the sizes listed in the table below
replace those of the product. The reduced tasks are the quick check, and
the log's three entries keep the explicit index wrap of a depth that is not
a power of two. Addresses keep 32 bits, because the window test reads bits
31 to 12.

=====================  =====
Define                 Value
=====================  =====
``KSL_HOLD_DEPTH``     2
``KSL_OUTSTANDING``    2
``KSL_LOG_DEPTH``      3
``KSL_SEQ_W``          5
``KSL_DATA_W``         8
``KSL_STRB_W``         1
``KSL_ID_W``           1
``KSL_WIN_N``          1
=====================  =====

The payload registers load through the clock-gate wrapper. The tasks run
``formalff -declockgate``, which turns every gated register into a register
on ``clk`` with the gate's enable, so one solver step is one clock cycle. The
enable is the latch input while ``clk`` is low, so the harness holds ``clk``
low between steps.

Tasks
-----

The tasks are listed in the table below, with run times measured by
``make formal`` on a shared machine. The depth is the induction length in
cycles, and for a cover check the longest trace.

================  =====  =======  =========  =====  ======
File              Task   Sizes    Solver     Depth  Time
================  =====  =======  =========  =====  ======
ksl_gate_release  prove  Reduced  yices      10     38 s
ksl_gate_release  full   Full     bitwuzla   8      97 s
ksl_gate_release  cover  Reduced  yices      16     9 s
ksl_log_once      prove  Reduced  yices      8      1 s
ksl_log_once      full   Full     bitwuzla   8      4 s
ksl_log_once      cover  Reduced  yices      16     1 s
================  =====  =======  =========  =====  ======

The full-size tasks take most of the time and are the ones closest to the
limit on a loaded machine. The bound checkers ``ksl_commit_gate_sva`` and
``ksl_io_log_sva`` state both properties again as concurrent assertions
(``a_agree_*`` and ``a_once_*``), and they are on in every top-level test.

Release after agreement
-----------------------

The harness follows one write, chosen by a free input when its first half is
taken, whose AW alone carries a free constant address and whose W alone
carries a free constant data word. It also follows one read, the first
accepted at that address. The write's halves may be taken together or in
different cycles. Its compare result is the AND of ``cmp_eq_data_aw_i``
three cycles after its AW handshake and ``cmp_eq_data_w_i`` three cycles
after its W handshake, and the read's is ``cmp_eq_data_ar_i`` three cycles
after its acceptance. The
write is checked by the store check that follows the checks of every write
accepted before it since the last resume. The assertions are:

* an AW or W handshake of the tracked write happens only after both its
  compare results were equal and its store record was checked, at most once
  each, and never after a resume that followed its acceptance;
* an AR handshake of the tracked read, at an address outside the windows,
  happens only after its compare result was equal, at most once, and never
  after a later resume;
* while frozen, neither is released unless its sequence number has
  committed (read from the hold buffer's release signals);
* at reduced size, the load error flag of a read answered with an error
  before it committed, chosen by a second free input, stays set until the
  commit count passes the read's number (``a_load_error_kept``), and a bit
  is set only when its index lies between the committed count of the
  previous cycle and the next number (``a_load_error_only``). The full-size
  task lets 63 numbers be in flight, where the number 16 after the read may
  take its bit legally, so both checks are made at reduced size only.

The assumptions are listed below.

================================  ==========================================
Assumption                        Reason
================================  ==========================================
Reset in the first cycle only     Reset in mid-traffic is outside the task
Store checks in order, only for   Retire order and data request rules of the
accepted writes, at most six      core contract
writes unchecked
A load and a store never first    Data request rule of the core contract
presented in the same cycle
Fewer than a quarter of the       Sequence window
sequence numbers (8, or 64 at
full size) accepted and not
committed
A held access is answered before  Sequence window, see below
a quarter of the sequence
numbers (8, or 64 at full size)
of younger requests are accepted
Commit count starts at 0, steps   The shadow state commits one record per
by 0 or 1, never passes the next  cycle and only accepted requests
sequence number
Commit never passes a request     A record is checked only after its
accepted in the last three        compare, which comes three cycles after
cycles                            the request
Commit passes a tracked request   Only records whose compare was equal
only once agreed, and a held      commit, and a load retires only with its
read not at all                   data
Commit never passes a store that  A store commits only once its write has
has one half only                 been accepted into the hold buffer
The log answers only for its      Replay rules of the I/O log, proved by
replay entry, which moves only    the second task
after a take or a resume
Resume once, with drain done,     Sequencer rule
after three frozen cycles
B only for sent writes, R only    AXI4 subordinate rules, single-beat reads
for sent reads with RLAST
Windows constant                  Configuration is static
No fetches                        The instruction port is outside the task
Read data, burst, lock, cache     Fields only carried, never decided on
and prot held at 0, lengths 0
or 1, address bits 12 and 3:0
free
================================  ==========================================

The task leaves out the instruction port, reset in mid-traffic and two
writes to the tracked address. The gate compares sequence numbers modulo
the window, so an entry keeps its order only while fewer than half the
window of younger requests have been accepted. A held access must therefore
be taken and answered by the system before that many younger requests are
accepted, 16 at the reduced width and 128 at full size, and the task assumes
a quarter of the sequence numbers.

Logged access sent once
-----------------------

The harness follows one logged entry, chosen by a free input at its push,
and plays the gate. A re-executed access at the entry's sequence number is
sent to the system again if it becomes eligible while replay is inactive or
while the replay entry is newer than it, so the assertions are:

* from the cycle after each ``replay_arm_i`` until the entry is taken or
  commits, replay is active and the replay entry is the tracked entry or
  older;
* a request at the entry's sequence number, shown while it is the replay
  entry, gets a hit, a match exactly when kind, address, size, strobes and
  (for a write) data are equal, done when it is a write or its response
  has arrived, and the logged response data and code;
* a request at the entry's number that differs from it, or a request newer
  than it, raises the departure source in the next cycle unless it was
  already raised since the arm.

The assumptions are listed below.

==============================  ==========================================
Assumption                      Reason
==============================  ==========================================
Reset in the first cycle only   Reset in mid-traffic is outside the task
Push requests in sequence       Log record rules of the gate
order, only numbers not
committed and within a quarter
of the sequence numbers of the
count
Requests within a quarter of    Sequence window
the sequence numbers of the
count
Response only for a live read   The tracker keeps the index of a logged
entry without one               read and returns one beat
Take only with hit, match and   Replay rules of the gate
done
No push, request or take in     The gate is frozen in the resume cycle
the arm cycle
Commit count starts at 0,       Commit rules of the shadow state
steps by 0 or 1, never passes
the replay entry
==============================  ==========================================

The task leaves out reset in mid-traffic. It does not show that the gate
presents the request or takes the answer, which the first task and the
bound checker ``ksl_commit_gate_sva`` cover on the gate's side.

Protocol Models
===============

Two Murphi models in ``model/`` check the rollback and I/O-log protocol with
rumur, and ``make model`` runs them outside CI. Both run every program of
three data accesses and a closing ``wfi``, which is the smallest size at
which a store, a load and a held access meet in the hold buffer, the log and
the replay. Each model must finish within 300 s on two threads, and a
time-out fails the run.

The two models are compared in the table below.

==================  =================================  =================================
Item                ``ksl_messages``                   ``ksl_pipeline``
==================  =================================  =================================
Time base           Messages in any order              One rule per clock cycle
Core 0              Requests, store halves and         Valids of AR, AW and W, records,
                    records in program order           fetches and RREADY per cycle
Core 1              Realignment queue with upsets of   Two realignment stages, one
                    requests and records               upset
AXI IDs             Two                                One
Upsets              Two, the second in restore or      One
                    replay, and one departure
Fetch port          Left out                           One fetch at a time in a window
==================  =================================  =================================

Every message that reaches a state which does not expect it is an error,
for example a compare result for an unknown request or a store half without
an incomplete entry. Both models check the properties listed below.

==============  ============================================================
Check           Property
==============  ============================================================
Ownership       No access leaves before both copies agree or once its entry
                has been discarded. Every write and device read is sent
                exactly once across every rollback. The log pops no entry
                before its replay.
Data            A normal load returns the youngest older store, a device
                load the device's answer, a fetch every store retired by its
                handshake, and memory ends with the program's last store. A
                log entry holds the answer of its own read, and a read
                response is written only to an entry that still holds it.
Order           Same-ID answers in acceptance order, device accesses behind
                older write responses, the log in sequence order, the
                commit count equal to the committed memory instructions.
Deadlock        Every program completes or fails safe, and no state is
                stuck. Both models state this as a liveness property, the
                pipeline model through a progress measure described below.
==============  ============================================================

The pipeline model follows the timing of section Data Path Timing and the
latencies of the commit gate. The data-port readies are decided from the
state of the cycle before. A load is not taken while an older store half
waits or a store entry is incomplete, a store half is not taken while an
older load waits, and the second half of a taken store is always taken. A
fetch waits for every write without a system response and, from the fifth
cycle after its handshake, only for those whose store record has been
checked. The shadow state seals as in section Commit, and the gate and the
log see the count one cycle later. Uncommitted entries are discarded in the
second frozen cycle, and committed held writes and reads are released and
drained.

From every state that the pipeline model reaches, a state must be
reachable in which the program has finished or the last cycle raised a
progress measure. The measure orders the states first by the rollback
count, then by the step of the restart (reset, restore, wait, run) and its
timer, and last by a sum of counts: sealed records, committed memory
instructions, sent accesses and write responses, and while the cores run
also presented, retired, taken and answered accesses. Every cycle asserts
that the measure does not fall, and a state bit records whether it rose.
Because the measure is bounded, a path that raises it again and again ends
in a finished program, so the property shows that every state can reach
the end of its program. Rumur proves it over the stored states after the
search. The property asks for a path, not for every path, so a system or
core that never answers is not excluded. A liveness property on the
finished program alone was run by hand first, and rumur's pass after the
search did not end within the limit, because few states lie on the search
tree's path to a finished program. Deadlock detection stays on, so a state
that no cycle changes is reported during the search. A finished program
toggles a spare bit, so that its final state is not reported. Fields that no
later cycle reads are cleared, for example the compare flag of an access
that has left the hold buffer, so that states with the same future are
stored once.

The writer had to decide the points listed below, which the specification
leaves open.

* A store record's check flag reaches the hold entry two cycles after the
  check pulse, as the fetch rule's count of cycles assumes.
* A committed held entry is released during a freeze without the compare
  and check conditions, and a committed held read is not logged.
* The sequence number of a store is given to its first half, and the store
  retires only after its second.
* A store half and a load are never taken in one cycle. Under the rules
  this follows from the registered order.
* A load at or after the replay entry commits only after its match, as a
  store does. The seal rules of section Commit name only the store, but a
  load may retire before its answer, and without the rule the log frees
  the entry and the gate sends the device read a second time. The message
  model found this case while it still let a device load retire early.

The models leave out the items listed below. Each is covered elsewhere, as
the last column says.

==========================================  ====================================
Left out                                    Covered by
==========================================  ====================================
Sequence window and sequence wrap           ``a_seq_window``, ``gate_seq_window``
Non-memory instructions, interrupts and     ``top_irq_replay_mask``,
the replay mask                             ``top_fault_at_irq_entry``,
                                            ``log_resume_mask``
Write and normal-read error responses       Gate and top-level tests
Full hold buffer (three accesses, four      ``gate_ld_st_order``, ``gate_random``
entries)
Third rollback and escalation               Rollback unit tests
Fetches outside the windows, illegal        ``gate_fetch_window``,
shapes, the fetch throttle                  ``top_fb_throttle``
A W presented before its AW                 ``gate_r4_w_after_aw``
A second upset, two IDs (pipeline)          Message model
A load retiring before its data (message    Pipeline model
model)
A load other than a device load retiring    Not covered
before its data (pipeline)
==========================================  ====================================

The pipeline also cuts the restore to two cycles and the fetch-ahead bound
to two records, lets every write overlap the fetch, and fetches early only
while a write entry is open. The W of a store behind a load waits for the
load's data, which is the lw/sw case of the data-port rules.

Each rule that the models check has a switch, and ``make model`` runs every
variant with one switch turned off or one constant lowered. Three variants
differ in another way. ``late_log_response_frozen`` edits the condition of
the log response so that only a frozen gate passes a committed read's
response to the log, and ``lost_log_response_frozen`` so that a frozen gate
passes no response to the log. ``fetch_wait_all_liveness`` repeats
``fetch_wait_all`` with deadlock detection off, so that the liveness
property must find the deadlock. A variant passes only when it stops within
the limit with the error message of its own counterexample. The variants
and the tests that cover their counterexamples are listed in the table
below.

============================  ==========================================  ===============================
Variant                       Counterexample                              Test
============================  ==========================================  ===============================
``answer_order``,             An answer made inside the gate is           ``top_model_answer_order``
``answer_order_cycle``        overtaken by a younger same-ID read
``write_commit``              A store is released before an older load    ``top_model_store_after_load``
                              commits, and the load re-executes
``commit_replay``             A replayed store commits before its         ``top_model_replay_store``
                              match, and the log frees its entry
``normal_read_hold``          An upset normal read at a replay entry      ``top_model_replay_upset``
                              fails safe on one copy
``committed_store``,          A committed held store is discarded at a    ``top_r6_store_commit``
``committed_store_cycle``     freeze and never sent
``committed_read_cycle``      A committed held read is discarded at a     ``gate_committed_held_read``
                              freeze and never sent
``load_behind_store``,        A load is taken while an older store's      ``gate_r4_w_after_aw``
``load_behind_store_cycle``   entry waits for its W, and misses its data
``store_behind_load_cycle``   A store's AW is taken while an older load   ``gate_ld_st_order``,
                              waits, and its W waits for that load        ``top_ld_st_order``
                              (deadlock)
``fetch_wait_all``            A fetch waits for a store that cannot       ``top_fetch_store_ahead``
                              retire before the fetch's data (deadlock)
``fetch_age``                 With the age lowered to 4, a fetch leaves   ``top_fetch_age``
                              before the check flag of a store retired
                              in its handshake cycle
``log_depth``                 A log without backpressure overflows        ``log_fifo`` (log side only)
``late_log_response``         A device load retires before its data and   ``gate_committed_read_log``
                              commits, the log frees its entry, and the
                              response is written to that entry
``late_log_response_frozen``  As ``late_log_response``, with the          ``top_late_log_response_frozen``
                              response arriving during a freeze
``lost_log_response_frozen``  The response of a logged device read that   ``top_lost_log_response_frozen``
                              has not committed arrives during a freeze
                              and is dropped
``fetch_wait_all_liveness``   As ``fetch_wait_all``, found by the         ``top_fetch_store_ahead``
                              liveness property
============================  ==========================================  ===============================

The counterexamples of the first two owed cases are covered by
``top_replay_x0_load`` (a re-executed logged device load that retires before
its replay answer reaches the device once) and ``top_fetch_age`` (a store
record presented in the cycle of a fetch handshake to the same block, with
slow write responses). One test is still owed: the gate waiting while the log
is full. A core that keeps the contract never makes a release wait
(``a_depth_bound``), ``log_fifo`` checks only that a full log refuses a push,
and ``top_model_log_full`` fills the log to its depth of 5 at the top level
without a release waiting.

Two edits of the pipeline model find no error and are therefore not run as
variants. They were run by hand on one thread and are listed in the table
below.

==============================  ==========  ======  ==========
Edit                            States      Time    Result
==============================  ==========  ======  ==========
Replay commit rule turned off   920,217     254 s   No error
Log of one entry                752,035     198 s   No error
==============================  ==========  ======  ==========

With the replay commit rule turned off, a replayed access still
commits after its match, because the logged answer is in the log before the
cores resume and the request's compare result reaches the gate at least two
cycles before its record can seal. The rule is kept for the message model,
where it is needed. With a log of one entry the liveness property still
holds, so the model gives no lower bound on the log depth for progress.

The runs of one clean ``make model`` on a shared machine, with two threads
for the two models and one for each variant, are listed in the table below.
The whole target took 24 minutes. ``fail_lost_log_response_frozen`` was
added afterwards and measured by a second ``make model`` in the same build
folder, which ran only that variant.

====================================  ==========  ======  ================================
Run                                   States      Time    Result
====================================  ==========  ======  ================================
``ksl_messages``                      2,125,254   76 s    No error
``ksl_pipeline``                      920,217     168 s   No error
``fail_answer_order``                 27,292      0 s     Same-ID response order broken
``fail_answer_order_cycle``           26,689      3 s     Same-ID response order broken
``fail_write_commit``                 595,004     16 s    Normal read returned wrong data
``fail_commit_replay``                855,099     26 s    Committed entry not yet replayed
``fail_normal_read_hold``             179,855     5 s     Fail-safe without departure or
                                                          escalation
``fail_committed_store``              512,712     14 s    Normal read returned wrong data
``fail_committed_store_cycle``        872,904     193 s   Exactly once at the end
``fail_committed_read_cycle``         872,708     193 s   Exactly once at the end
``fail_load_behind_store``            4,107       0 s     Normal read returned wrong data
``fail_load_behind_store_cycle``      2,157       0 s     Normal read returned wrong data
``fail_store_behind_load_cycle``      478,864     100 s   Deadlock
``fail_fetch_wait_all``               337,003     65 s    Deadlock
``fail_fetch_wait_all_liveness``      829,093     231 s   Liveness property violated
``fail_fetch_age``                    267,086     44 s    Fetch missed a retired store
``fail_log_depth``                    138,919     18 s    I/O log overflow
``fail_late_log_response``            209,514     32 s    Log response for an entry that
                                                          has left
``fail_late_log_response_frozen``     209,515     33 s    Log response for an entry that
                                                          has left
``fail_lost_log_response_frozen``     37,406      5 s     Device read data lost in a
                                                          freeze
====================================  ==========  ======  ================================

``fail_fetch_wait_all_liveness`` searches the whole state space and then
runs the liveness pass on one thread, so it has the smallest margin to the
limit, followed by the two committed-entry variants of the pipeline model,
which find their counterexample late in the search.

Test Plan
=========

The unit tests, the directed top-level tests of both builds and the random
tests run on models built with Verilator line, branch and user coverage.
``make test`` writes the data and ``make coverage`` reads it. The upset
campaigns run on the same models but write no data. A unit test counts
toward the build whose parameters it uses. Lines and branches are counted in
the design files of each build's file list, and each build must reach 90% of
both. Every excluded line or file is listed with its reason in
``dv/coverage_exclusions.txt``, and ``make coverage`` fails when an exclusion
no longer matches anything.

The events that the tests must reach are listed below. Each is a cover
property in ``rtl/sva/ksl_cover_sva.sv``, bound to the named module and counted
over the unit and top-level runs, and ``make coverage`` fails when one is
never hit. As for the tests, a figure or cover point that is listed with its
reason in ``dv/known_failures.txt`` is reported and does not fail the target.

=====================================  =======================================
Event                                  Checker and cover point
=====================================  =======================================
Fetch in a window sent                 ``ksl_commit_gate_cover.c_fetch_window``
Fetch outside every window sent        ``ksl_commit_gate_cover.c_fetch_device``
Data read in a window sent             ``ksl_commit_gate_cover.c_read_window``
Device read sent                       ``ksl_commit_gate_cover.c_read_device``
Write in a window sent                 ``ksl_commit_gate_cover.c_write_window``
Device write sent                      ``ksl_commit_gate_cover.c_write_device``
Fetch of an illegal shape accepted     ``ksl_commit_gate_cover.c_illegal_fetch``
Data read of an illegal shape          ``ksl_commit_gate_cover.c_illegal_read``
accepted
Data write of an illegal shape         ``ksl_commit_gate_cover.c_illegal_write``
accepted
Protocol source raised                 ``ksl_commit_gate_cover.c_protocol_source``
Hold buffer full (4 entries)           ``ksl_commit_gate_cover.c_hold_full``
Logged device read answered by the     ``ksl_commit_gate_cover.c_logged_response_frozen``
system while the gate is frozen
Read beat or write response shown      ``ksl_commit_gate_cover.c_response_held_frozen``
and not taken when the gate freezes
I/O log full                           ``ksl_io_log_cover.c_log_full``
Replay of a read                       ``ksl_io_log_cover.c_replay_read``
Replay of a write                      ``ksl_io_log_cover.c_replay_write``
Departure                              ``ksl_io_log_cover.c_departure``
Reaction code 0, source disabled       ``ksl_fault_collector_cover.c_react_disabled``
Reaction interrupt                     ``ksl_fault_collector_cover.c_react_interrupt``
Reaction NMI                           ``ksl_fault_collector_cover.c_react_nmi``
Reaction rollback                      ``ksl_fault_collector_cover.c_react_rollback``
Reaction reset request                 ``ksl_fault_collector_cover.c_react_reset``
Reaction fail-safe                     ``ksl_fault_collector_cover.c_react_fail_safe``
Escalation cause 1, three rollbacks    ``ksl_rollback_cover.c_escalate_window``,
in the window                          ``ksl_voter_restore_cover.c_escalate_window``
Escalation cause 2, uncorrectable      ``ksl_rollback_cover.c_escalate_restore_ue``,
word in a restore                      ``ksl_voter_restore_cover.c_escalate_restore_ue``
Escalation cause 3, drain time-out     ``ksl_rollback_cover.c_escalate_drain``,
                                       ``ksl_voter_restore_cover.c_escalate_drain``
Escalation cause 4, departure          ``ksl_rollback_cover.c_escalate_departure``
Escalation cause 5, restore time-out   ``ksl_rollback_cover.c_escalate_restore_tmo``,
                                       ``ksl_voter_restore_cover.c_escalate_restore_tmo``
Escalation cause 6, mismatch or no     ``ksl_rollback_cover.c_escalate_rb_off``,
majority with rollback disabled        ``ksl_voter_restore_cover.c_escalate_nomaj_off``
Drain time-out                         ``ksl_rollback_cover.c_drain_tmo``,
                                       ``ksl_voter_restore_cover.c_drain_tmo``
Halt time-out                          ``ksl_rollback_cover.c_halt_tmo``,
                                       ``ksl_voter_restore_cover.c_halt_tmo``
Restore time-out                       ``ksl_rollback_cover.c_restore_tmo``,
                                       ``ksl_voter_restore_cover.c_restore_tmo``
Second mismatch while both cores are   ``ksl_rollback_cover.c_mismatch_held``
held in a rollback
Disagreement while all three cores     ``ksl_voter_restore_cover.c_disagree_held``
are held in a restore
Difference at an interrupt entry       ``ksl_dual_top_cover.c_fault_at_irq_entry``,
                                       ``ksl_triple_top_cover.c_fault_at_irq_entry``
All 128 alarm pins high at once        ``ksl_alarm_tree_cover.c_all_alarms``
Dead link                              ``ksl_alarm_tree_cover.c_dead_link``
Alarm packet parity error              ``ksl_alarm_tree_cover.c_parity``
Comparator check passes                ``ksl_selftest_cover.c_pass_comparator``
ECC correction check passes            ``ksl_selftest_cover.c_pass_ecc_correction``
ECC detection check passes             ``ksl_selftest_cover.c_pass_ecc_detection``
Loopback check passes                  ``ksl_selftest_cover.c_pass_loopback``
Comparator check fails                 ``ksl_selftest_cover.c_fail_comparator``
ECC correction check fails             ``ksl_selftest_cover.c_fail_ecc_correction``
ECC detection check fails              ``ksl_selftest_cover.c_fail_ecc_detection``
Loopback check fails                   ``ksl_selftest_cover.c_fail_loopback``
``rst_n`` low with a system            ``ksl_dual_top_cover.c_reset_mid_traffic``,
transaction outstanding                ``ksl_triple_top_cover.c_reset_mid_traffic``
Core reset of a rollback or restore    ``ksl_dual_top_cover.c_core_reset_mid_traffic``,
with a system transaction outstanding  ``ksl_triple_top_cover.c_core_reset_mid_traffic``
=====================================  =======================================

Split-lock configuration tests
------------------------------

The split-lock configuration runs on a Verilator model of its own, built
from ``rtl/ksl_dual_split.f`` with the define and the same harness. Under
``KSL_SPLIT_LOCK`` the harness drives the strap, adds the ``m1`` managers
and a second system model, which holds core 1's own memory and shares the
device region of core 0's. In split mode core 1's stand-in replays its own
program and Spike log (``split_core1`` or ``split_order``). The harness
checks each program's memory image and device traffic on its own manager
pair, the core contract on both cores, and in lock mode that the ``m1``
managers stay idle. The reference model predicts each core's image and
ordered traffic and the collector in either mode, with a rollback reaction
taken as a reset request and the software requests refused in split mode.

The directed tests of ``dv/tb/split_tests.list`` are listed in the table
below. ``make test`` runs them in one step together with the model's
self-check of the mode and the dual build's upset campaign on this
configuration in lock mode, 1,000 upsets on the campaign's fixed seed. Line
and branch coverage of the design files of ``rtl/ksl_dual_split.f`` is taken
from the directed runs of this step and the unit runs of ``config_split`` and
``split_port``, against 90% of each.

=============================  ======================================  ==========================================
Test                           Stimulus                                Checked
=============================  ======================================  ==========================================
``split_mode_after_reset``     Each mode after reset, both programs    BUILD, MODE_STATUS and ST_STATUS bit 29,
                               running in split mode                   idle ``m1`` in lock mode, images and
                                                                       traffic against the model
``split_strap_mid_traffic``    Strap toggled every 37 cycles while     MODE_STATUS during the run, mode and
                               ``rst_n`` is high, in each mode         traffic unchanged
``split_strap_across_reset``   Strap changed before an ``rst_n``       The new mode after the reset, traffic from
                               pulse in mid-traffic, both directions   the reset on
``split_reset_mid_traffic``    ``rst_n`` pulse in split mode with      Each request taken in the first cycle it
                               transactions owed, then a fetch and a   can be, answers from each core's own
                               load or store on each core and an APB   memory, ``m1`` requests one cycle later,
                               read in the first cycle                 idle ports in reset
``split_order_store_load``,    Core 1's same-address pairs against a   The outcome table of the Split port
``split_order_load_store``,    system that holds writes or reads       section, the wait rules at ``m1_data``
``split_order_store_store``,   while it answers the other channel      and program order of every request
``split_order_device``
``split_rate_core1``           Scripted loads and stores on core 1     Each latency of the Split port table
                               with an always-ready system             exactly, one transfer per cycle on each
                                                                       channel, no refusal
``split_contract_rready``      Core 1's instruction RREADY low for     The contract check flags exactly those
                               four cycles outside reset               cycles, and nothing with RREADY high
``split_mode_upset_lock``,     One mode register flipped in a cycle    Registers equal one cycle later, source 21
``split_mode_upset_split``     with transactions owed, each register   in the next cycle with its word,
                               in each mode                            MODE_STATUS, traffic against the model
``split_rollback_refused``     SW_CMD bit 0, INJ_CMP and a software    PSLVERR, RB_STATUS, MM_STATUS and the
                               alarm with the rollback reaction, in    reset request against the model
                               each mode
``split_selftest``             One self-test round with idle cores,    No source 14, ST_STATUS bit 29, loopbacks
                               in each mode                            90 cycles earlier in split mode
``split_nmi``                  An NMI reaction, then NMI entry         ``c1_nmi_o`` two cycles after ``c0_nmi_o``,
                               records driven on core 1 and, 15        falling three cycles after core 1's
                               cycles later, on core 0                 entry, ``c0_nmi_o`` held until core 0's
``split_lock_smoke``,          ``top_smoke`` and                       As in the dual build, with ``m1`` idle
``split_lock_rollback``        ``top_r10_rollback_time`` in lock mode
=============================  ======================================  ==========================================

The events of the mode that these tests must reach are listed below. Each
is a cover property in ``rtl/sva/ksl_split_cover_sva.sv``, which the split
configuration's checker list binds, and ``make coverage`` counts them with the
cover points above.

=========================================  ============================================  ===================================
Event                                      Checker and cover point                       Reached by
=========================================  ============================================  ===================================
Split mode in force after reset            ``ksl_split_top_cover.c_split_mode``          ``split_mode_after_reset``
Mode register difference                   ``ksl_split_top_cover.c_mode_difference``     ``split_mode_upset_lock``,
                                                                                         ``split_mode_upset_split``
Core 1 read of normal memory waiting for   ``ksl_split_port_cover.c_read_waits_write``   ``split_order_store_load``
an overlapping unanswered write
Core 1 write to normal memory waiting for  ``ksl_split_port_cover.c_write_waits_read``   ``split_order_load_store``
an overlapping unanswered read
Core 1 device access waiting for an        ``ksl_split_port_cover.c_device_waits``       ``split_order_device``
unanswered access
Rollback reaction taken as a reset         ``ksl_split_top_cover.c_rollback_as_reset``   ``split_rollback_refused``
request
SW_CMD bit 0 or INJ_CMP refused            ``ksl_split_top_cover.c_request_refused``     ``split_rollback_refused``
=========================================  ============================================  ===================================

Directed test figures
---------------------

Some directed tests check a figure that is derived from the specification
rather than stated in it. These tests and their figures are listed in the
table below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and figure
   * - ``top_model_log_full``
     - Outside a replay, device loads to x0 run behind a device store whose
       next record waits for them, and the log occupancy (OCC_STATUS bits
       [11:8]) must reach the depth of 5 (section I/O log, Depth). In the two
       replay cases a logged device store is replayed ahead of device loads
       to x0. Core 0's device reads after the resume must be taken at least 5
       cycles apart. The occupancy must stay at 3 or below for 12 cycles from
       the last cycle in which OCC_STATUS shows the replay active and reach 2
       there, and it must stay at 5 or below elsewhere. OCC_STATUS is read in
       every cycle.
   * - ``top_load_store_same_cycle``
     - Both cores are driven by a script that presents a load and a store
       (AW and W together) first in the same cycle, once to normal memory and
       once to device addresses. The run names the break, and the contract
       check must flag it. The load must be answered once with SLVERR and
       data 0, and the store with its posted OKAY. Source 8 must pulse once,
       with the load's address, between the handshake and the SLVERR beat.
       System traffic, the memory image, SRC_INT, FF_SOURCE, FF_INFO,
       FAULT_STATUS and ``irq_fault_o`` are compared with the reference
       model, which keeps the load off the system ports and counts it as a
       memory instruction.
   * - ``top_store_release``
     - Stores with AW and W together, alone, as the last access behind one
       or three normal loads, in a stream of 24 stores each behind one to
       three loads, and as the first of two stores whose records come back
       to back, with a system that answers in one cycle. A write leaves in
       max(*t+5*, *c+3*, *m+1*) (Latencies). Neither *c* nor *m* is seen at
       the ports, so both are placed from core 0's store record in *r*. The
       record reaches the shadow state in *r+3* (Data Path Timing), and a
       checked store record raises ``store_checked_o`` as it arrives
       (Shadow state, Commit), so *c* is *r+3*. A write waits only for the
       older memory instructions to commit (Checked, Committed and
       Released). The one before the store is sealed when the store's own
       record arrives, and the count passes it one cycle after the seal, so
       *m* is *r+4*. A store with no older access finds the count at its
       number. Every store must reach ``m_data`` with AW and W in exactly
       *r+6*, or in the cycle after the older write if that is later,
       because entries are released in order, one per cycle.
   * - ``triple_rate_loads``, ``triple_rate_lw_sw``, ``triple_rate_mixed``,
       ``triple_rate_device_loads``, ``triple_rate_device_mixed``
     - Streams of 200 to 401 data accesses from three traffic stand-ins, with
       a system that answers in one cycle. The cycles from core 0's first
       taken request to its last must equal those of a model of core 0's
       ports that follows the specification's latencies and rules. In the
       model the gate takes a request in t+3 at the earliest and one per cycle
       in order. A normal read leaves on the system port in t+4, and a device
       read in t+5 once every older write has its system response. A write
       taken by the gate in *G* leaves in max(*G+3*, *r+6*) for core 0's
       store record in *r*, in order after the older held requests. No read
       is taken while a read is held, until the cycle after its release.
       Reads reach the core in order, one beat per cycle, and the input
       queues give the readies by their fill rule. The device streams open
       with eight normal loads, so that the records ahead of the first fetch
       beat arrive within the reset fill. The model gives 809 cycles for the
       device loads and 1,558 for the mixed device stream. Every fetch lies
       in a window, so the release of a fetch outside every window is not
       exercised by these streams.
   * - ``triple_rate_fetch_outside``
     - Every copy presents one four-beat fetch of program words, with every
       queue empty and a system that answers in one cycle, while window 0
       covers the words or only the other half of the program RAM. The fetch
       must leave on the system port in *t+4* in the window and in *t+5*
       outside every window (Voted release, interface specification). The
       gate takes it in *T+1*, which is *t+3*, and with ``VOTED`` a held
       fetch leaves 2 cycles after the gate takes it.
   * - ``triple_store_release``
     - Stores with AW and W together, alone, as the last access behind one
       or three normal loads, and in a stream of 24 stores each behind one
       to three loads, with a system that answers in one cycle. With
       handshake *h* and record *r*, the write rule of Voted release in the
       interface specification gives max(*G+3*, *r+6*). The gate takes one
       request per cycle in order and none of its refusals arises, so *G* is
       *h+3*. Every store must leave in exactly *r+6*, or in the cycle after
       the older write leaves if that is later.
   * - ``triple_rate_stores``
     - As the other streams, except that the stores fill the hold buffer. The
       model keeps the buffer's four entries, each taken again two cycles
       after its system write response, and the stream may take at most the
       model's count of 711 cycles.

The replay cases of ``top_model_log_full`` cannot fill the log. During a
replay every read is held, a device read is held until its compare, and a
held read keeps ARREADY low until the cycle after its release (interface
specification, Port timing). Core 0's device reads are therefore taken at
least five cycles apart and reach the log at most one in five cycles. Let
the replayed store's write be taken in cycle *T* and *c* be *T+m*. The
replay count of the Depth section then holds with at most *m*/5, rounded
up, new entries in place of *m*. The log holds at most the smaller of that
number and *15-m*, and up to *T+2* the replayed store and one read. The
largest value is 3, at *m* equal to 11 and 12. The test cannot see *T*, but
the replay flag falls in the cycle after the last take, so the last cycle in
which OCC_STATUS shows the flag is *T*, and the 12 cycles from it are *m*
from 0 to 12.

An APB read takes two cycles, so one run can read OCC_STATUS only every
second cycle and could miss a peak that lasts one cycle. Each case of
``top_model_log_full`` is therefore run twice with the same seed, with the
reads set up in even cycles and then in odd cycles, and the two runs must
show the same system traffic, rollback and resume cycles and record count.
The samples of both runs together cover every cycle from the first read to
the last.

Mutants
-------

The mutants are deliberate one-line faults in the RTL, listed in
``dv/mutants/table.csv`` with the file, the line, the old and new text and
the tests that must catch each one. ``scripts/mutants.sh`` draws them with
``shuf`` from a fixed random source and picks each fault from a fixed list of
operators. The first 30 rows were drawn across the units in proportion to
their lines, half of them on control lines (a condition, a selection or a
register update). Further rows are drawn over given line ranges, or over the
lines changed since a revision, with the same filter, operators and random
source. A line that was only realigned does not count as changed. A define
line of a shared header is drawn for the units whose files use its macro, and
its row names the tests of all of them. The table is committed before a run,
rows are only added, and a row leaves only when it no longer builds or its
line is gone.

The split port is a unit of its own and, like the triple build's input
queues, is drawn only over given lines. A configuration row names the tests
of both configuration benches, the lock-step build and the split-lock build
(``SPLIT_LOCK`` set), and its fault must elaborate with both values of the
parameter. The split-mode registers (``ksl_split_mode``) belong to no unit.
Only the top-level split-lock tests reach them, and a row names unit tests
alone, so their lines are never drawn.

The split-lock configuration and the release fixes were drawn over given
lines, each draw with half of its rows on control lines. Their rows are
listed in the table below.

=======  ===========================================================  =====  ======  ========
Rows     Lines                                                        Drawn  Killed  Survived
=======  ===========================================================  =====  ======  ========
51-60    ``ksl_split_port.v`` and the split-mode lines of the         10     10      0
         compare, fan-out, rollback, configuration, collector and
         self-test units
61-66    Clash report, voted compare stages, I/O log depth and        6      3       3
         replay port, and the new resets of control registers
=======  ===========================================================  =====  ======  ========

The three survivors of the second draw change reset values. Rows 61 and 62
set the alarm tree's followed-level and loopback sample registers, which the
loopback sequencer reads only after it has left its idle state and loaded
them. Row 63 resets an I/O log entry's kind to a write. The log reads a kind
only at the replay entry, and the replay entry is always pushed after the
last reset, so the mutant changes only ``rq_done_o`` and ``rq_match_o`` while
replay is inactive, where the Replay section gives them no value. Its proof
has two parts: an induction over copies in which the kind read is masked
until the entry is pushed, and a temporal induction showing that the replay
entry has been pushed after the reset. The mutant is therefore equivalent at
the outputs the log defines, not at every pin.

``make mutants`` applies each row to a copy of ``rtl/`` and runs its tests.
A row is killed when a test reports a failure, which includes the bench's
cycle watchdog and the bound checkers. A build error or a time-out is never a
kill. A surviving row must get a new test or an equivalence proof, and at
most two rows may be waived with a reason. Survivors are listed in
``dv/mutants/survivors.txt``, and each run repeats every listed proof.

The table holds 67 rows. A run kills 58 and leaves 9 survivors. Rows 18 and
24 are waived, and rows 27, 39, 47, 49, 61, 62 and 63 are proved equivalent,
as listed in the table below.

=========  ========================  ==============================================
Rows       Proof                     Method
=========  ========================  ==============================================
27         ``voter_encoder.sh``      SAT miter of the two encoder functions
39         ``gate_order_regs.sh``    Temporal induction over the request-order
                                     registers
47, 49,    ``reset_guard.sh``        ``equiv_induct`` with the register observed
61, 62                               through its guard
63         ``log_kind_reset.sh``     ``equiv_induct`` with the masked kind read and
                                     temporal induction of the replay entry's push
=========  ========================  ==============================================
