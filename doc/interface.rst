..
   ============================================================================
   interface.rst : ports, contract, codes and registers
   ============================================================================

=====================================
Kaslo-DCLS Interface Specification
=====================================

.. sectnum::

Overview
========

Kaslo-DCLS sits between two RV32IMC cores and the system. The leading core
(core 0) drives the system side, and the trailing core (core 1) runs the same
code two cycles later. Every core output is compared bit by bit. Writes and
device reads are held until both copies agree on them, and a divergence rolls
both cores back to the last committed instruction. A fault collector turns
every fault source into a configured reaction and drives a dual-rail
fail-safe pin pair.

Two builds are defined. The dual build (top ``ksl_dual_top``) has the compare
unit, the I/O log and the rollback sequencer. The triple build (top
``ksl_triple_top``) replaces them with a two-of-three voter. Both builds
contain the alarm network, the fault collector, the latent-fault self-test
and the configuration unit.

Every port is synchronous to ``clk`` (96 MHz) except ``alarm_i``. The reset
``rst_n`` is active low and synchronous, and the integrator synchronizes it
and holds it low for at least two cycles (section Reset).

Ports
=====

Parameters
----------

The top modules take the parameters below.

=================  ===============  ===============================================
Parameter          Default          Meaning
=================  ===============  ===============================================
``NMI_VECTOR``     ``0x0000_0100``  Address at which an NMI entry continues
``RESET_VECTOR``   ``0x0000_0000``  Pc of the cores after reset, restored by a
                                    rollback before the first commit
=================  ===============  ===============================================

Bus widths
----------

Every AXI4 port uses the widths below. Optional AXI4 signals that are not
listed (QoS, region, user) are absent.

==========  =====  ==========  =====
Field       Bits   Field       Bits
==========  =====  ==========  =====
address     32     ``*len``    8
data        32     ``*size``   3
strobe      4      ``*burst``  2
ID          2      ``*lock``   1
``*resp``   2      ``*cache``  4
``*prot``   3
==========  =====  ==========  =====

Core-side ports
---------------

Each core ``N`` (0 and 1 in the dual build, also 2 in the triple build) has
the ports below. On the AXI4 ports the core is the manager and Kaslo-DCLS the
subordinate. Core 1 receives every one of its inputs exactly two cycles after
core 0 (one cycle per copy step in the triple build). Only core 0's outputs
drive the system side. The other copies' outputs are compared, never used.

================================  =========  ====================================================
Port                              Direction  Description
================================  =========  ====================================================
``s_cN_instr_ar*``                in/out     Instruction read address channel (``arready`` out)
``s_cN_instr_r*``                 out/in     Instruction read data channel (``rready`` in)
``s_cN_data_aw*``                 in/out     Data write address channel
``s_cN_data_w*``                  in/out     Data write data channel
``s_cN_data_b*``                  out/in     Data write response channel
``s_cN_data_ar*``                 in/out     Data read address channel
``s_cN_data_r*``                  out/in     Data read data channel
``cN_retire_valid_i``             in         Retire record valid
``cN_retire_pc_i[31:0]``          in         Record pc
``cN_retire_insn_i[31:0]``        in         Instruction word (compressed in bits 15:0)
``cN_retire_rd_addr_i[4:0]``      in         Destination register, 0 for none
``cN_retire_rd_data_i[31:0]``     in         Destination register value
``cN_retire_csr_we_i``            in         CSR written by the instruction
``cN_retire_csr_addr_i[11:0]``    in         CSR address
``cN_retire_csr_data_i[31:0]``    in         New CSR value, or mtval in a trap record
``cN_retire_trap_i``              in         Trap entry or halt record
``cN_retire_cause_i[7:0]``        in         Cause, ``{interrupt, code[6:0]}``
``cN_irq_o[63:0]``                out        Interrupt lines, masked during replay
``cN_nmi_o``                      out        Non-maskable interrupt, held until its entry commits
``cN_rst_n_o``                    out        Core reset, active low
``cN_halt_req_o``                 out        Halt request
``cN_halt_ack_i``                 in         Halt acknowledge
``cN_restore_reg_we_o``           out        Register write strobe
``cN_restore_reg_addr_o[4:0]``    out        Register number
``cN_restore_reg_data_o[31:0]``   out        Register value
``cN_restore_csr_we_o``           out        CSR write strobe
``cN_restore_csr_addr_o[11:0]``   out        CSR address
``cN_restore_csr_data_o[31:0]``   out        CSR value
``cN_restore_pc_we_o``            out        Pc load strobe
``cN_restore_pc_o[31:0]``         out        Pc value
``cN_resume_o``                   out        Resume, one-cycle pulse
================================  =========  ====================================================

Each AXI4 channel carries the fields ``valid``, ``ready``, ``id`` and the
request or response fields of AXI4: ``addr``, ``len``, ``size``, ``burst``,
``lock``, ``cache`` and ``prot`` on AR and AW, ``data``, ``strb`` and
``last`` on W, ``resp`` on B, and ``data``, ``resp`` and ``last`` on R. The
instruction port has AR and R only.

System-side ports
-----------------

On the system side Kaslo-DCLS is the AXI4 manager.

======================  =========  =================================================
Port                    Direction  Description
======================  =========  =================================================
``m_instr_ar*``         out/in     Instruction read address channel
``m_instr_r*``          in/out     Instruction read data channel
``m_data_aw*``          out/in     Data write address channel, ``awid`` always 0
``m_data_w*``           out/in     Data write data channel
``m_data_b*``           in/out     Data write response channel
``m_data_ar*``          out/in     Data read address channel
``m_data_r*``           in/out     Data read data channel
``s_apb_psel``          in         APB4 select
``s_apb_penable``       in         APB4 enable
``s_apb_pwrite``        in         APB4 write
``s_apb_paddr[11:0]``   in         APB4 byte address
``s_apb_pwdata[31:0]``  in         APB4 write data
``s_apb_pstrb[3:0]``    in         APB4 write strobes (registers are written whole)
``s_apb_pprot[2:0]``    in         APB4 protection (not decoded)
``s_apb_prdata[31:0]``  out        APB4 read data
``s_apb_pready``        out        APB4 ready, low only in reset
``s_apb_pslverr``       out        APB4 error
``irq_i[63:0]``         in         Interrupt lines, level sensitive
``nmi_i``               in         NMI, taken on its rising edge
``alarm_i[127:0]``      in         Asynchronous alarm inputs
``fail_safe_o[1:0]``    out        Dual-rail fail-safe pair
``irq_fault_o``         out        Fault interrupt
``reset_req_o``         out        Reset request to the system
======================  =========  =================================================

Triple build
------------

``ksl_triple_top`` has the ports and parameters of ``ksl_dual_top`` plus a
third core-side set with ``N`` equal to 2, which has exactly the names,
widths and directions of the core 0 and core 1 sets (``s_c2_instr_*``,
``s_c2_data_*``, ``c2_retire_*``, ``c2_irq_o``, ``c2_nmi_o``,
``c2_rst_n_o``, ``c2_halt_req_o``, ``c2_halt_ack_i``, ``c2_restore_*`` and
``c2_resume_o``). Core 1 sees its inputs one cycle after core 0 and core 2
two cycles after core 0. Its BUILD register reads ``0x0000_0132``. The
triple build is specified in its own section below, where it differs from
the dual build.

Split-lock configuration
------------------------

The split-lock configuration is the dual build compiled with the define
``KSL_SPLIT_LOCK``, from the file list ``rtl/ksl_dual_split.f``. Its top
``ksl_dual_top`` has every port of the dual build and the ports below. Without
the define these ports do not exist and the dual build contains no logic of
the mode. The triple build has no split-lock configuration.

======================  =========  =================================================
Port                    Direction  Description
======================  =========  =================================================
``split_lock_i``        in         Mode strap, 1 for split mode, sampled in reset
``m1_instr_ar*``        out/in     Core 1's instruction read address channel
``m1_instr_r*``         in/out     Core 1's instruction read data channel
``m1_data_aw*``         out/in     Core 1's data write address channel, ``awid``
                                   always 0
``m1_data_w*``          out/in     Core 1's data write data channel
``m1_data_b*``          in/out     Core 1's data write response channel
``m1_data_ar*``         out/in     Core 1's data read address channel
``m1_data_r*``          in/out     Core 1's data read data channel
======================  =========  =================================================

The ``m1_*`` managers have the fields and widths of ``m_instr_*`` and
``m_data_*``. In lock mode their valids and readies are low and their inputs
are ignored.

Port timing
-----------

No output depends in the same cycle on an input of its own AXI4 or APB4
interface, on ``rst_n``, or on ``irq_i`` and ``nmi_i``. Each such input is
registered before it reaches an output, and the latencies that this adds are
listed in the table below. Cycle 0 is the cycle in which the input changes.

=======================================  ======================================
Input event                              First cycle seen at the outputs
=======================================  ======================================
``rst_n`` sampled high after reset       1 (readies toward the cores and
                                         PREADY), and 1 for ``c0_rst_n_o``
``irq_i`` line changes                   1 at ``c0_irq_o`` and 3 at
                                         ``c1_irq_o`` (1, 2 and 3 at cores 0,
                                         1 and 2 in the triple build)
``nmi_i`` rises                          1 at ``c0_nmi_o``, with the same
                                         steps as the interrupt lines
APB setup phase                          1 (PRDATA and PSLVERR of the access
                                         phase, no wait state)
=======================================  ======================================

In the dual build ARREADY, AWREADY and WREADY of core 0's data port are
decided from registered state alone, and a request presented while its ready
is high is accepted in that cycle. Loads to normal memory are accepted one per
cycle, up to the contract's four requests in flight, so their rate is set by
the system's latency. A store whose AW and W are presented together is
accepted in that cycle. AW and W may also be accepted in different cycles.
The first half allocates the store's hold-buffer entry, which stays
incomplete until the other half arrives, and the other half is accepted in
the cycle it is presented.

Program order comes from the cycle in which each valid first rose, which is
registered. This relies on the contract rule that a load's AR and a store's
AW or W are never first presented in the same cycle. No load is accepted
while an older AW or W waits or a hold-buffer entry is incomplete, and no
half of a new store is accepted while an older load waits. A load therefore
always finds the data of every older store in the hold buffer, and a store
whose W waits for the data of an older load cannot block that load.

A request that registered state cannot place at once is refused by a
conservative ready. The refusals and their cost are listed in the table
below.

=====================================  ==============  ===========================
Case                                   Ready held low  Request accepted from
=====================================  ==============  ===========================
Older store half waiting, or a store   ARREADY         The cycle after the store's
entry incomplete                                       entry is complete
Older load waiting                     AWREADY and     The cycle after the load
                                       WREADY of a     is accepted
                                       new store
A read held in the hold buffer, any    ARREADY         The cycle after the held
ID (device read, illegal shape,                        read is released (sent,
replay)                                                answered locally or taken
                                                       by replay)
Hold buffer full                       ARREADY, and    Two cycles after the event
                                       AWREADY and     that ends the oldest entry
                                       WREADY of a     (its system write response,
                                       new store       or the release of a read)
Four data reads accepted and not       ARREADY         The cycle after the core
answered                                               takes the oldest read's
                                                       last beat
Two normal reads waiting for the       ARREADY         The cycle after the system
system's ARREADY                                       takes one
Four posted write responses not taken  AWREADY and     The cycle after the core
by the core                            WREADY of a     takes one
                                       new store
Sequence window closed (section        ARREADY, and    The cycle after it opens
Sequence numbers and the I/O log)      AWREADY and
                                       WREADY of a
                                       new store
Beats after the first of an illegal    ARREADY and     The cycle after the last
write burst                            AWREADY         beat
=====================================  ==============  ===========================

During replay every read is held, so each read waits for the release of the
one before it, which takes at least five cycles. The second half of a store
is refused only in reset, while the gate is frozen and during a core reset.
In the dual build, a core that breaks the contract and first presents a load
and a store in the same cycle (a clash) has both taken in that cycle when
ARREADY and the ready of the store's half are high. The load is ordered
first, takes the lower of the two sequence numbers and is answered with
SLVERR without reaching the system, and the store proceeds as any other
store. Source 8 is raised in the cycle after the handshake with the load's
ARADDR as its information word. Source 8 carries one report per cycle. The
local answer of an illegal data request is reported first, so a clash's
report is delayed by one cycle for each cycle in which such an answer is
reported, and a clash is reported ahead of the local answer of an illegal
fetch. A clash whose report is still delayed in the cycle in which the next
clash is taken is reported once together with it, with the later load's
address. When only the store's half is ready, the store is taken first and
the load follows it as a younger request, and when only ARREADY is high, the
load is taken first and the store follows it. No source is raised in either
case. The triple build raises no source for a clash, and the order of the two
is free.

In the triple build the readies toward core 0 come from the fill state of
the input queues alone.

No output depends in the same cycle on an input of another interface
either. The system-side responses reach the cores through the gate's
registers, so each port can use the whole of its fifth of the period.
``make synth`` lists every combinational path from an input port to an
output port of the synthesized netlist and fails if there is one.

Core Interface Contract
=======================

The cores are not part of the block, so the rules below are part of this
specification. Kaslo-DCLS is correct only for cores that keep them, and the
testbench stand-ins keep them exactly.

The contract rules are listed in the table below.

=================  ===========================================================
Rule               Content
=================  ===========================================================
Determinism        With the same reset and the same input sequence a core
                   produces the same outputs cycle by cycle. Every output bit
                   is defined every cycle, payload included while its valid is
                   low.
Retire order       At most one retire record per cycle, in program order. A
                   record is emitted for every executed instruction, every trap
                   entry and every halt entry.
Data requests      A load or store that does not trap before its access issues
                   exactly one single-beat request on the data port, in program
                   order. Misaligned accesses trap without a request. The
                   retire record of a load or store is presented no earlier
                   than the cycle after its request is accepted (the AR
                   handshake of a load, both the AW and the W handshake of a
                   store). A load's AR and a store's AW or W are never first
                   presented in the same cycle. Every accepted data request
                   belongs to an instruction that retires (no speculative
                   requests), and at most four are accepted and not yet
                   retired.
Fetch              Reads only, ARSIZE of 4 bytes, single beat, INCR up to 16
                   beats or WRAP of 2, 4, 8 or 16 beats, never crossing 4 KB.
Fetch ahead        A core retires at most 4 records (``RETIRE_AHEAD``) after
                   the last instruction-read beat that it accepted, counting
                   instructions, trap entries and halt entries. A core with a
                   larger fetch buffer or an instruction cache must refetch
                   to keep this rule. A record presented in the cycle of a
                   beat counts against the beat before it, and the count
                   starts again when the core leaves reset.
Writes             AW and W may be presented in either order or together. The
                   response is posted by Kaslo-DCLS, so a store may retire
                   before or after it.
Halt               On halt request the core stops at an instruction boundary,
                   emits a halt record, raises halt acknowledge, accepts
                   register, CSR and pc writes and continues at the loaded pc
                   on resume. A core held in halt request through its reset
                   leaves reset halted. A core that leaves reset halted emits
                   no halt record.
Traps              Trap entry and ``mret`` follow the RISC-V machine-mode rules.
                   A load access fault (``mcause`` 5) may follow an error
                   answer or be raised before any request, as by a core with
                   memory protection of its own.
Interrupts         The 64 lines are level sensitive and held by their sources
                   until serviced.
Response readies   RREADY of the instruction port is high in every cycle
                   outside the core's own reset, in both builds, so a shown
                   instruction beat is taken in the cycle it is shown. In the
                   triple build RREADY of the data port and BREADY are high
                   in every cycle outside the core's own reset as well.
=================  ===========================================================

A load whose data no later instruction reads (a load to x0) may retire before
its read data arrives, which the gate handles at no cost to the core. A load
whose data is used must not, because a response that arrives after its load
has committed is dropped during a rollback's freeze. A held read that has committed is still released during a rollback's
freeze, and the drain waits for its system response, which is dropped. A
logged read whose load commits before its response has left the I/O log, so
the gate does not pass that response to the log.

Retire Records
==============

A trap record has ``cN_retire_trap_i`` set and the trapped pc in the pc
field. The cause codes are listed in the table below.

================================  ===============  ================================================
Record                            Cause            Next pc
================================  ===============  ================================================
Exception                         RISC-V code      ``mtvec`` base
Interrupt line ``i`` (0 to 63)    ``0x80|(16+i)``  ``mtvec`` base, plus ``4*(16+i)`` when vectored
NMI entry                         ``0xFF``         ``NMI_VECTOR``
Halt                              ``0x3F``         The record's own pc
================================  ===============  ================================================

A trap entry sets ``mepc`` to the record pc, ``mcause`` to
``{cause[7], 24'b0, cause[6:0]}``, ``mtval`` to the record's CSR data field,
``mstatus.MPIE`` to ``MIE``, ``MIE`` to 0 and ``MPP`` to 3. ``mret`` sets
``MIE`` to ``MPIE`` and ``MPIE`` to 1.

The shadow state keeps the CSRs listed below, in this table order. A record
that writes any other CSR raises the unshadowed-CSR source, and that value is
not restored by a rollback.

=====  ==========  ===============================
Index  Address     CSR
=====  ==========  ===============================
0      ``0x300``   mstatus (MIE, MPIE, MPP)
1      ``0x304``   mie
2      ``0x305``   mtvec
3      ``0x340``   mscratch
4      ``0x341``   mepc
5      ``0x342``   mcause
6      ``0x343``   mtval
7      ``0x7C0``   mirqen0, enables of lines 0 to 31
8      ``0x7C1``   mirqen1, enables of lines 32 to 63
=====  ==========  ===============================

A record is checked when every field compares equal in both copies. It is
committed when it is checked and the pc of the next instruction is
confirmed. The next pc is confirmed by the next record's pc field comparing
equal, or it is computed: for a trap entry from ``mtvec`` or
``NMI_VECTOR``, and for ``wfi`` (``0x1050_0073``) as its pc plus 4. A halt
record confirms the record before it and is not an instruction. A store
commits only once its write has been accepted into the hold buffer. Commit
stops at the first compared difference and resumes after the next restore,
or stays stopped after an escalation until ``rst_n``. A
record that has not committed when the first difference is seen runs again
after the rollback.

Commit does not wait for the shadow state's SRAM. The SRAM writes of a
committed record can follow later, also after a difference or a freeze, and
every one of them is written before the restore reads the shadow state. The
committed memory count therefore reaches a record's sequence number as soon
as it commits.

The shadow state holds up to 9 checked records, committed or not, whose SRAM
writes have not all been made. A checked record that finds them full raises
source 5, is dropped, and stops commit as a compared difference does, so
nothing more commits until the next rollback (restore in the triple build)
restarts the cores from the last committed record. With its reset reaction,
fail-safe, source 5 instead holds the block in fail-safe until ``rst_n``. A
core that keeps the contract never fills the 9 records.

Compare and Mismatch Codes
==========================

Core 0's outputs in cycle *t* are compared with core 1's in cycle *t+2*,
every bit every cycle. The mismatch event reaches the sequencer, the commit
gate, the shadow state and the collector in cycle *t+4*, two cycles after
core 1 presents the output. The specification's limit is four cycles.

The mismatch code is ``{port[3:0], field[3:0]}``. When several fields differ
in one compare cycle the lowest code is reported. The field index in the
last column is the one used by INJ_CMP.

====  ==============  =========================================================  =======
Port  Group           Fields 0, 1, 2, ...                                        Index
====  ==============  =========================================================  =======
1     Instruction     arvalid, arid, araddr, arlen, arsize, arburst, arlock,     0-9
                      arcache, arprot, rready
2     Data AW         awvalid, awid, awaddr, awlen, awsize, awburst, awlock,     10-18
                      awcache, awprot
3     Data W and B    wvalid, wdata, wstrb, wlast, bready                        19-23
4     Data AR and R   arvalid, arid, araddr, arlen, arsize, arburst, arlock,     24-33
                      arcache, arprot, rready
5     Retire          valid, pc, insn, rd_addr, rd_data, csr_we, csr_addr,       34-43
                      csr_data, trap, cause
6     Restore         halt_ack                                                   44
====  ==============  =========================================================  =======

Only the first event of a rollback is reported. Further differences caused
by the same fault are absorbed until both cores are held in reset, and the
compare is suppressed during that time.

System Side Behaviour
=====================

Request classes
---------------

Up to four normal-memory windows are set in WINn_BASE and WINn_MASK. An
address is normal memory when a window is enabled and
``(addr & mask) == (base & mask)`` over bits 31 to 12. Every other address is
device region. After reset no window is enabled, so every access is treated
as a device access until software sets the windows.

The release rules are listed in the table below. *Compared* means that core
1's request has been found equal to core 0's, which is known three cycles
after core 0 presents it.

==============================  ====================================================
Request                         Released to the system
==============================  ====================================================
Fetch of a legal shape in a     One cycle after core 0's handshake, unless its burst
window                          range overlaps a held write that has no system
                                write response yet (see below)
Fetch outside every window      When compared. No younger fetch is accepted
                                meanwhile.
Data read of a legal shape in   One cycle after core 0's handshake
a window
Device read                     When compared, every older held entry released,
                                every older write answered by the system, and no
                                rollback in progress
Write                           When AW and W are compared, the store's retire
                                record is checked, every older entry is
                                released and every older memory instruction has
                                committed
Device write                    As a write, and every older write answered by the
                                system. It waits for the release of an older device
                                read, not for its answer, so the system decides
                                which reaches the device first.
Illegal shape                   Never. If compared equal it is answered locally
                                with SLVERR (reads) and raises the protocol source.
==============================  ====================================================

A legal data access has a length of one beat and a size of 1, 2 or 4
bytes. A legal fetch follows the contract's fetch rule.

A fetch returns the data of every store whose retire record core 0
presented no later than the fetch's handshake. A fetch that overlaps a held
write without a system write response is therefore held. From the fifth
cycle after the handshake it waits only for writes whose store record has
been checked. A store that has not retired by then may lie past the core's
fetch-ahead bound, and it could only retire after this fetch returns data.
A program that executes code it has stored must refetch it after the store
retires, as ``fence.i`` does.

Write responses toward the core are posted: OKAY is returned when both
halves of the write are in the four-entry hold buffer, in acceptance order. An error response
from the system to a released write raises the write bus error source and
is never reported to the core. All system writes use AWID 0, so two writes
to one address always reach memory in program order.

Loads and stores are accepted strictly in the order in which they are first
presented (section Port timing). A normal read receives, byte by byte, the data of the youngest
older write that has not yet been answered by the system, merged into the
data returned by memory. Read responses toward the core keep AXI same-ID
order, including answers made inside Kaslo-DCLS (log replay, local SLVERR).
At most four requests per port are outstanding on the core side and on the
system side.

Instruction read data toward the cores is withheld in cycle *c* when the
reset fill of the shadow state (section Reset) wrote a word in cycle *c-1*,
or when the shadow state holds 2 or more checked records whose SRAM writes
have not all been made at the end of cycle *c-1*. A beat that has already
been shown is not withheld. The count includes a record that arrives in
cycle *c-1* and excludes one that leaves in it. A record that core 0
presents in cycle *t* arrives in *t+3* in both builds.

A record leaves in the cycle in which its last SRAM word is written. The
words are written one per cycle, oldest record first, from the cycle after
the record commits. A record without a word leaves in the cycle after it
commits, or in the cycle after the older record with words has left. The
youngest record commits only when the next record confirms its next pc
(section Retire Records), so it stays counted until then, and a record that
arrives while an older one is not yet committed keeps the count at 2 or
more for its arrival cycle. The SRAM words of each record are listed in the
table below.

===========================  ======================================
Record                       SRAM words, one cycle each
===========================  ======================================
Writes rd (not x0)           1
Writes a table CSR           1
Writes rd and a table CSR    2
Trap entry                   3 (mepc, mcause, mtval)
Any other record             0
===========================  ======================================

No record word is written while the reset fill runs. After it, only an
INJ_ECC access or the read of a self-test ECC check takes the SRAM port
ahead of the record words, for one cycle each.

Sequence numbers and the I/O log
--------------------------------

Every accepted data request gets an 8-bit sequence number in program order.
Sequence numbers are compared modulo 256, so every number still in use must
lie less than 128 behind the next one. The gate therefore accepts no data
request while the oldest entry of its hold buffer lies 127 or more numbers
behind the next sequence number. This can only happen to a committed write
that the system has neither taken nor answered, because every other number
in use is bounded by the contract's limit on requests in flight. Core 0 then
sees its data port stall after at most 126 younger requests, for as long as
the system keeps the write, and the write keeps its order whatever the
system's latency.

The shadow state counts committed memory instructions, which are committed
loads and stores and load-access-fault trap records. A load-access-fault
record counts as a memory instruction exactly when its load's request was
answered with an error, so a fault raised before any request is not counted.
The I/O log
records every write and device read released before its instruction commits,
with its response data. An entry is freed when its instruction commits. The
log holds five entries, the most that cores keeping the core contract can
reach under the Port timing rules, and a release waits while it is full.

After a rollback the sequence numbers restart at the committed count. A
re-executed held access whose sequence number matches a logged entry is not
sent out: a read is answered with the logged data and response, and a write
is dropped. A difference in kind, address, size, strobes or write data, or a
held access that passes a logged one, is a departure. The access is not
released and the departure source is raised (fail-safe by default). During
the replay every data read is held for the compare like a device read, so
that a departure is only declared for an access on which both copies agree. A store at or after the
replay entry commits only once its match has dropped it, and so does a
load, which may retire before its answer. Interrupts and NMI
toward the cores are masked from the cycle in which ``cN_resume_o`` pulses
until every entry logged before the rollback has been replayed.

Rollback
========

A rollback starts on a mismatch event, on a collector reaction of rollback
or on a software request (SW_CMD bit 0), while CTRL bit 0 is set. While CTRL
bit 0 is clear, a mismatch event that finds the sequencer idle escalates
with cause 6, so fail-safe is taken whatever the reaction of source 0, and a
rollback reaction or a software request is ignored. The cores see the
sequence below.

=======  ============================================================================
Step     Seen at the ports
=======  ============================================================================
Freeze   Readies toward the cores stop and no new response is shown. A response
         already shown to a core stays, with its payload, until its handshake or
         that core's reset. Released transactions complete on the system side,
         and committed held writes are still released.
Reset    ``c0_rst_n_o`` pulses low with ``c0_halt_req_o`` held high. Core 1 follows
         two cycles later.
Restore  After both halt acknowledges, registers x1 to x31, the table CSRs and the
         pc are written through the restore port, one item per cycle.
Resume   ``c0_resume_o`` pulses once the restore stream has ended, the pc is written,
         the system side has drained and both halt acknowledges are still high.
         Core 1 resumes two cycles later.
=======  ============================================================================

The specification's limit is 200 cycles from the mismatch event to core 0's
resume when memory answers within 32 cycles. A mismatch after both cores are
held, an uncorrectable shadow word or a halt time-out restarts the sequence
from the reset step and counts as another rollback. A mismatch event that
falls after resume starts a new rollback, also when its difference was
presented during the restore step. Three rollbacks within RB_WINDOW cycles,
an uncorrectable shadow word during a restore, a drain time-out, a restore
time-out or a departure escalate to fail-safe. A core that never
acknowledges its halt escalates only when RB_WINDOW spans three halt
time-outs with their reset steps. After an escalation the dual build holds
both cores halted, out of reset, with every ready toward them low and no new
response shown, until ``rst_n``.

The restore step starts in the cycle after both halt acknowledges have been
seen. If resume has not been given RESTORE_TMO cycles after that, source 19
pulses and the rollback escalates with cause 5, so fail-safe is taken. A
restore stream that never ends and a core that drops its halt acknowledge
during the restore (a violation of the core contract) therefore end in
fail-safe and never hang. In the triple build the restore controller applies
the same time-out.

Triple Build
============

The triple build runs three cores. Copy ``k`` (0, 1 or 2) receives every
input ``k`` cycles after core 0, so a core output presented by core 0 in
cycle *t* is presented by core 1 in *t+1* and by core 2 in *t+2*. The voter
realigns the outputs of cores 0 and 1 to core 2's time frame and votes two
of three, bit by bit, on every core output. The voted stream drives the
commit gate and the shadow state. A disagreeing copy is reported and, at the
next quiesce point, all three cores are restored from the shadow state. The
triple build has no compare unit, no I/O log and no rollback sequencer, so
MM_STATUS reads 0 and OCC_STATUS bits [11:8] and 16 read 0.

Frames and latency
------------------

In this section *t* is the cycle in which core 0 presents an output and
*T = t+2* the cycle in which core 2 presents it, which is the voter's frame.
The voter's timing is listed in the table below.

==========================================  ===================================
Event                                       Cycle
==========================================  ===================================
Vote of the frame, voted request handed to  *T*
the gate's input queue
Voted retire record seen by the shadow      *T+1*
state
Self-test flag ``st_hit``                   *T+1*
Disagreement or no-majority source raised   *T+2*, two cycles after the
                                            trailing core presents the output
==========================================  ===================================

The specification's limit for detection is four cycles after the trailing
core presents the output.

Voted release
-------------

The commit gate works on the voted requests, never on core 0's request
alone, because a response goes to all three cores and a faulty leading
request must never reach the system. The readies toward core 0 are given
ahead of the vote, from the state of the gate's input queues alone, and are
backed by space in them. The queues are four requests deep on the
instruction port and on each of the data port's AR, AW and W channels. The
rules are listed in the table below.

==============================  ===================================================
Item                            Rule
==============================  ===================================================
ARREADY of the instruction      High in cycle *t* while the instruction queue has
port toward core 0              room for every request that can still arrive.
ARREADY of the data port        High in cycle *t* while each of the AR, AW and W
toward core 0                   queues holds fewer than four requests counted
                                together with the cycles *t-1* and *t-2* in which
                                that channel's ready was high.
AWREADY and WREADY toward       As the data ARREADY, and also while a write whose
core 0                          other half has been taken waits for this half.
Readies toward cores 1 and 2    The values given to core 0, one and two cycles
                                later. No ready depends on a core's valid.
Readies in a restore            Low from the freeze to resume, and in every
                                cycle before resume after a frame whose voted
                                halt acknowledge is high. The restore ends at
                                resume, so the readies are high again in the
                                cycle in which core 0 sees ``c0_resume_o``, and
                                a request presented in the next cycle is taken
                                in that cycle.
Request taken                   A channel of frame *T* is taken when its voted
                                valid is high, the ready given in *t* was high
                                and the channel has a majority in every field.
                                The gate sees the request in *T+1* at the
                                earliest, and a write once both halves are taken.
Request order                   Data requests keep the order in which the voted
                                stream first presents them. The AW and W of a
                                write count from the first of the two, and the
                                n-th W beat belongs to the n-th AW.
Release to the system           By the dual build's release rules, with every
                                request counted as compared equal in the cycle
                                it enters the gate. With every queue empty a
                                normal read or fetch leaves on the system port
                                in *t+4*, and a fetch outside every window or a
                                device read in *t+5*. A write leaves by the
                                write rule below.
Write response toward the       OKAY with the write's AWID, posted in *T+1* of the
cores                           frame in which the second half of the write is
                                taken, in that order. Cores 1 and 2 see it one and
                                two cycles later.
Read data toward the cores      From the gate as in the dual build, with RREADY
                                taken as high. Cores 1 and 2 see the same beats one
                                and two cycles later.
==============================  ===================================================

The queues never set the rate of core 0's ports. A ready can be high in
every cycle while the gate takes one request per cycle, and the input queues
alone take one data request per cycle for loads, stores and both (unit test
``skid_rate``, ``make test-unit``). The gate takes one voted data request per
cycle, so with a system that answers at once the rate of the data port is
set by the core's limit of four data requests accepted and not retired,
counted over the round trip from core 0's handshake to the load's retire
record. A stream of loads to normal memory with a system that answers in one
cycle runs at 0.563 loads per cycle (``triple_rate_loads``), which is the
figure that the latencies of this section give.

A write is still released only once its voted store record has been
checked and every older memory instruction has committed, so the gate's
store counting is unchanged. The triple build does not need these
conditions, because a restore never re-executes work, but keeping them
leaves the gate as it is. Let *G* be the cycle in which the gate takes the
write, which is *t+3* for a write whose later half core 0 hands over in *t*
with every queue empty, and *r* the cycle in which core 0 presents the
store's retire record. The write's AW and W are presented to the system
together in cycle max(*G+3*, *r+6*). The write leaves later only while an
older hold-buffer entry is unreleased, while two released writes wait for
the system's AWREADY or WREADY, or, for a device write, while an older write
waits for its system response. A store retires no earlier than the cycle
after both of its handshakes, so a store behind empty queues leaves in
*r+6*, six cycles after core 0 presents its record. The older memory
instructions never hold a write later, because their records are confirmed
no later than the store's own record and commit by *r+4*.

A store record counts its write as accepted once the write is in the data
input queue, because every queued request enters the gate, in order, before
the quiesce point.

A data write burst (AWLEN not 0) is a contract violation. In the triple
build each W beat is paired with the next AW request, so the burst and the
writes after it are not defined.

Disagreement and no majority
----------------------------

Every field of the compare table in section Compare and Mismatch Codes is
voted, with the same field index. A copy disagrees on a field when its value
differs from the value on which the other two copies agree. A field on
which all three copies differ has no majority. The reports are listed in the
table below.

==========  ========================================  ===================================
Source      Raised when                               Information word
==========  ========================================  ===================================
16          A copy disagrees on a field while no      [5:0] field, [9:8] copy
            restore runs
17          A field has no majority, at any time      [5:0] field
20          A copy disagrees on a field while the     [5:0] field, [9:8] copy
            restore step runs, from the cycle after
            all three halt acknowledges are seen
            to resume
==========  ========================================  ===================================

When several fields are reported in one frame, the lowest field index is
reported, and for source 16 and 20 the copy is that field's disagreeing
copy. VOTE_STATUS holds the field and copy of the last source 16 or 20 and
counts both, saturating at 65535. A request whose channel has no majority in
any field is not handed to the gate, and a retire record with no majority in
any retire field is not checked, so the shadow state stops committing.
Source 17 takes fail-safe after reset.

Frames in which any core was in its reset are not voted for reports. After
``rst_n`` rises, and after the core reset of a restore, the first report can
come from the frame in which core 2 leaves reset.

Disagreements while a restore runs but before its restore step are not
reported, because they come from the fault that started it. Whether a
disagreement falls in a restore is decided in *T+1*, and a restore counts
as running from the cycle in which its trigger is taken. A difference that
lasts several frames is therefore reported once, by the source 16 pulse that
starts the restore, and a source 20 pulse that restarts it is not followed
by another for the same difference.

INJ_CMP flips the lowest bit of the chosen field of core 1's copy in one
frame. Core 1 then disagrees, the vote masks it, and source 16 is raised
with the real reaction.

A self-test injection flips the lowest bit of the chosen field of the chosen
copy in the pair compares only. It never changes the vote or any collector
source, and every real difference in the frame, in the flipped bit too,
raises its ordinary source.

Because no ready depends on a core's valid and the response readies are
high by contract, a fault in core 0 on a valid, RREADY or BREADY changes no
handshake. It is reported as a disagreement like any other field, and the
other two copies reach the quiesce point.

Restore
-------

A restore starts on a disagreement (source 16), on a field with no majority
(source 17), on a collector reaction of restore (code 3) or on a software
request (SW_CMD bit 0), while CTRL bit 0 is set and no restore is running.
While CTRL bit 0 is clear, a field with no majority that finds no restore
running escalates with cause 6, so fail-safe is taken whatever the reaction
of source 17, because the stopped commit and the request that is not handed
on are released only by a restore. A disagreement is still masked by the
vote. The cores see the steps below.

========  ==========================================================================
Step      Seen at the ports
========  ==========================================================================
Quiesce   ``c0_halt_req_o`` rises, core 1 and core 2 follow one and two cycles later.
          Requests are still accepted, released and answered under the normal rules.
          The quiesce point is the first cycle in which the voted halt acknowledge
          is high, the data input queue holds no request and no data ready of the
          last two cycles is unresolved, and every accepted data request belongs
          to a committed instruction.
Freeze    From the quiesce point, readies and responses toward the cores stop and
          released transactions complete on the system side.
Reset     ``c0_rst_n_o`` is low for four cycles with ``c0_halt_req_o`` held high.
          Core 1 and core 2 follow one and two cycles later.
Halt      The step ends when all three halt acknowledges are high.
Restore   Registers x1 to x31, the table CSRs and the pc are written through the
          restore port, one item per cycle. The pc is that of the voted halt
          record, which is the confirmed next pc of the last committed
          instruction.
Resume    ``c0_resume_o`` pulses once the restore stream has ended, the pc is
          written, the system side has drained and all three halt acknowledges are
          still high. Core 1 and core 2 resume one and two cycles later.
========  ==========================================================================

Because every accepted access belongs to a committed instruction at the
quiesce point, the cores resume after the last access that left the system
side, and no access runs twice. The cores are reset only after the system
side has drained, so no transaction is outstanding at the core reset of a
restore that resumes. This order is required, because the triple build keeps
no I/O log and a response that arrived after the reset would reach the
restored cores as the answer to their next request with the same ID. The
cores are reset with a transaction outstanding only when a restore escalates
before the drain has ended and holds them in reset.

From the freeze until resume every ready toward the cores is low, so a
request that a core presents while it is held in reset is never taken and
never reaches the system. The readies toward core 0 are high in the cycle
in which it sees ``c0_resume_o``, so a fetch or data request that core 0
presents in the first cycle after its resume is taken in that cycle. An
escalation that begins in the resume cycle is the exception: it holds the
cores in reset from the next cycle, and every ready toward them is low from
then on.

A disagreement, a field with no majority or a collector reaction during a
restore does not start a new one.

The failures of a restore are listed in the table below. Each raises its own
source, and those with an escalation also raise source 1 with the cause
shown, which always takes fail-safe.

===================================  =========  ===========  =====================================
Failure                              Source     Escalation   Afterwards
===================================  =========  ===========  =====================================
Disagreement during the restore      20         none         Restart from the reset step, counted
                                                             as another restore
Halt acknowledges not all high       11         none         Restart from the reset step, counted
within HALT_TMO cycles of the                                as another restore
reset step's end
No resume within RESTORE_TMO         19         cause 5      Cores held in reset
cycles of the restore step's start
Uncorrectable shadow word in the     4          cause 2      Cores held in reset
restore stream
Quiesce point or drain not reached   10         cause 3      Cores held in reset
within DRAIN_TMO cycles of the
start
Third restore within RB_WINDOW       none       cause 1      Cores held in reset
cycles
===================================  =========  ===========  =====================================

A core that drops its halt acknowledge during the restore step therefore
ends in fail-safe through the restore time-out. RB_STATUS counts restores,
restarts included, in bits [15:0], and gives in bits [31:16] the cycles from
the start of the last completed restore to its resume. OCC_STATUS bit 17 is
high while a restore runs.

Escalation information for source 1 is ``{count[15:0], 12'd0, cause[3:0]}``
as in the dual build.

Split-Lock Mode
===============

Operation
---------

In the split-lock configuration the strap ``split_lock_i`` selects one of two
modes at reset. In lock mode the block behaves exactly as the dual build
described in the sections above, and the ``m1_*`` managers are idle. In split
mode the two cores run as independent cores, each with its own program and
its own path to the system, and no fault of either core is detected.

Core 0 keeps its whole path in split mode: the commit gate, the I/O log, the
shadow state and the ``m_instr`` and ``m_data`` managers. The compare reports
every field equal and raises no event, so the gate releases core 0's requests,
the shadow state commits its retire stream and the log frees its entries
exactly as behind a partner that agrees. Core 0's rates, latencies and
concurrent-request outcomes are those of lock mode.

Core 1 reaches the ``m1_instr`` and ``m1_data`` managers through the split
port. Its requests leave unchecked, with no hold buffer, forwarding or log.
Core 1's responses and readies come from the split port in place of the
fan-out's delay line. Its interrupt lines, NMI and reset still come through
the fan-out, two cycles after core 0's.

In split mode no checking property holds for either core. A fault in either
core reaches memory and devices. The three design properties (no write or
device read before both copies agree, every device access exactly once per
architectural execution, and the restored state after resume), the formal
proofs and the protocol models hold in lock mode only.

Mode
----

``split_lock_i`` is sampled in every cycle in which ``rst_n`` is low, and the
value sampled in the last cycle of reset is the mode until the next reset. A
change of the strap while ``rst_n`` is high has no effect, so the mode never
changes in mid-traffic and no state passes from one mode to the other.

The mode is held in three registers. The mode in force is the majority of
the three registers, which every unit reads directly, so no unit depends on
one register alone. In every cycle after reset each register is loaded with
the majority, so an upset of one register changes the mode in neither
direction and is gone one cycle later. When the three registers differ in
cycle *c*, source 21 is raised in cycle *c+1* with their three values of
cycle *c* as its information word, and MODE_STATUS counts the event.
MODE_STATUS bit 0 reads the mode in force.

Split port
----------

The split port keeps the memory order that the core contract lets a core rely
on. Core 1's data requests leave ``m1_data`` in program order, each when the
rules below allow it. A store leaves when both its AW and W have been
accepted, with AWVALID and WVALID raised in the same cycle. Every write goes
out with AWID 0, and the write response carries the store's own AWID back to
core 1. Reads keep their ARID.

A request waits at the head of the order while any rule of the table below
holds. A write is unanswered until its write response is taken from the
system, and a read until its last read beat is taken.

=========================  ====================================================
Request                    Waits while
=========================  ====================================================
Read of normal memory      An unanswered write overlaps it, or four reads are
                           unanswered
Write to normal memory     An unanswered read overlaps it, or four writes are
                           unanswered
Read or write of a device  Any access of core 1's data port is unanswered
=========================  ====================================================

Two accesses overlap when they address the same 32-bit word and share a byte
of it. A write's bytes are its strobes. A read's bytes follow from its
address bits [1:0] and its ARSIZE: a byte read covers its own byte, a
halfword read covers the aligned half that holds it (bytes 0 and 1, or 2 and
3 by address bit 1), and an ARSIZE of 4 bytes or more covers the whole word.
An address is a device address when it lies outside every enabled
normal-memory window (WINn_BASE and WINn_MASK), the same windows that
classify core 0's requests. A request is classified in every cycle in which
it waits unshown at the head of the order, with the windows of that cycle,
and not at its acceptance, so a window written while the request waits takes
effect on it. Once its ARVALID, or either half of a store, has been shown on
``m1_data``, the request stays shown until its handshakes whatever the
windows do. Core 1's instruction reads are always normal memory and are not
ordered against its data accesses.

With nothing waiting, the latencies of the split port are those of the
table below. Cycle *t* is the cycle of the handshake named in the first
column.

===========================================  ================================
Handshake in cycle *t*                       Result
===========================================  ================================
Core 1 instruction AR accepted               ``m1_instr_arvalid`` in *t+1*
``m1_instr`` R beat taken                    Shown to core 1 in *t+1*
Core 1 load accepted                         ``m1_data_arvalid`` in *t+1*
Second half of a core 1 store accepted       ``m1_data_awvalid`` and
(or AW and W together)                       ``m1_data_wvalid`` in *t+1*
``m1_data`` R beat taken                     Shown to core 1 in *t+1*
``m1_data`` B response taken                 Shown to core 1 in *t+1*
===========================================  ================================

Each channel carries one transfer per cycle. With a system whose readies are
always high, core 1's instruction port takes a fetch in every cycle, its data
port takes a load in every cycle up to the contract's four requests in
flight, and a store with AW and W together in every cycle. Every ready toward
core 1 and toward the system comes from registered state, and every one of
them is low until cycle 3 after reset (section Reset), the cycle in which
``c1_rst_n_o`` rises. Each request
channel of core 1's data port (AR, AW and W) enters a slice of two entries,
and a new load or store is offered ARREADY, AWREADY and WREADY together. The
refusals of core 1's data port are listed in the table below.

=========================================  ====================================
Case                                       Ready held low
=========================================  ====================================
A store has one of its halves accepted     ARREADY, and the ready of the half
                                           already accepted. The missing half
                                           is accepted in the cycle it is
                                           presented.
The AR, AW or W slice holds two entries    ARREADY, AWREADY and WREADY of a
                                           new request
=========================================  ====================================

A younger load therefore never passes a store that has one half accepted.
When a load and a store both wait for a ready, they are accepted in the same
cycle, and the one whose valid rose first is the older in the order. When
both valids rose in the same cycle, which the core contract excludes, the
store is the older. ``m1_instr_rready`` is high in every cycle of split mode
from cycle 3 after reset, and the instruction read data stage holds
one beat. This relies on the core contract's rule that a core holds
instruction RREADY high outside its reset. A core that drops it loses beats.

Where core 1's requests meet on one address the outcome is given in the table
below.

==========================================  ====================================
Case                                        Outcome
==========================================  ====================================
Load after a store to the same bytes        The load leaves after the store's
                                            write response, so it reads the
                                            store's data.
Store after a load of the same bytes        The store leaves after the load's
                                            answer, so the load reads the old
                                            data.
Two stores to the same address              Reach memory in program order (one
                                            AWID).
Device write, then a device read            The read leaves after the write's
                                            response.
Reads with different IDs                    Order of the answers is free.
Core 0 and core 1 on one address            No order between the two managers.
==========================================  ====================================

Units that need a partner
-------------------------

The table below lists what changes in split mode outside the two paths.

=============================  ================================================
Unit or function               In split mode
=============================  ================================================
Compare                        Every field equal, no mismatch event, MM_STATUS
                               unchanged
Rollback sequencer             Never starts, restarts or escalates. Restore and
                               replay stay idle and the halt requests stay low.
Rollback reaction (code 3)     Takes effect as a reset request (code 4)
SW_CMD bit 0                   A write with bit 0 set is refused with PSLVERR
                               and changes nothing
INJ_CMP                        Every write is refused with PSLVERR and changes
                               nothing
Self-test                      Comparator checks are skipped. ECC and loopback
                               checks run as in lock mode.
NMI                            Each core has its own latch (below)
Interrupt lines, core resets   As in lock mode, core 1 two cycles after core 0
Collector, alarm network,      As in lock mode
configuration, watchdog,
fail-safe output
=============================  ================================================

Core 0's NMI latch works as in lock mode and releases NMI when core 0's NMI
entry commits. Core 1 has a latch of its own. It is set by the same events as
core 0's (a rising edge of ``nmi_i`` or an NMI reaction), so ``c1_nmi_o``
rises two cycles after ``c0_nmi_o``. It is released by core 1's own retire
port: ``c1_nmi_o`` falls three cycles after the cycle in which core 1 presents
a trap record with cause ``0xFF``. A set event in the same cycle as the
release wins, as in core 0's latch.

In split mode a self-test round runs the ECC and loopback checks only, and
takes 90 cycles fewer than a dual-build round (section Round time). A skipped
check is never reported as failed or as not run, and ST_STATUS bit 29 reads 1
while the mode is split.

APB carries no manager identity, so the block cannot tell the two cores'
configuration accesses apart. In split mode the software of one core owns
the configuration, and the system must keep the other core from writing it.
As in lock mode, only another KEY write breaks an unlock sequence.

Alarm Network
=============

Each pin ``alarm_i[k]`` is an asynchronous input that is synchronized inside
Kaslo-DCLS. A rising edge of the synchronized pin raises external source
``32+k`` once, with the reaction set for that source in REACT_EXTk. The
alarms travel to the collector as packets through a tree of routers, and the
tree also carries self-test loopbacks and heartbeats that show each part of
the tree to be alive.

Pin capture
-----------

A pin is sampled at every rising edge of ``clk`` through two synchronizer
flops. The alarm is raised by a rising edge of the synchronized value, so a
level held high raises exactly one alarm, and the pin must fall and rise
again for the next one. The capture rules are listed in the table below,
where *T* is the clock period (10.417 ns). They hold at a leaf under a
loopback test as well.

=======================================  ==========================================
Pin waveform                             Result
=======================================  ==========================================
Low for at least 2 *T*, then high for    Always one alarm
at least 2 *T*
High for less than 2 *T*                 One alarm or none, never two
Low for less than 2 *T* inside a high    A second alarm or none
level
High while ``rst_n`` is low and after    One alarm after reset
reset
=======================================  ==========================================

A rising edge while that leaf's previous alarm is still waiting to be sent
merges with it, so the collector sees one alarm.

A write of INJ_ALARM with bit 31 set raises an alarm at leaf [6:0] as a
rising edge would, without touching the pin. It replaces two samples of the
pin at the leaf's synchronizer, and a pin edge in those samples merges with
it. It is sent, merged and reacted to like a pin alarm.

A self-test loopback request tests the leaf through the synchronizer, the
edge register and the pending bit that its alarms use. In one cycle, the
test cycle, the leaf's synchronizer samples the inverse of the synchronized
level in place of the pin. The synchronized value therefore changes for one
cycle, and the edge register sees a rising edge two cycles after the test
cycle when the level was low, or three cycles after it when the level was
high and stays high. The leaf's packet that carries this test edge reaches
the collector as a loopback packet, which takes no reaction. A loopback
therefore passes at a leaf whose pin is held high, and the held level raises
no second alarm.

The test and a real alarm at the same leaf are told apart as follows. The
test cycle follows a cycle in which no packet of the leaf's subtree waits
and the leaf's edge register sees no rising edge, so an alarm that waits
goes first. A pin edge that reaches the edge register after the test cycle
and before the test edge raises its alarm as usual. When that alarm has not
left the leaf by the test edge, the two merge into the alarm, and the test
is repeated as soon as the subtree is idle again. The test is also repeated
when the pin falls during the test, so that no test edge comes. A pin edge
after the test edge, and a pin that was low before the test cycle and is
high after it, raise an alarm of their own, which is sent after the
loopback packet. Such an alarm is delayed by at most the loopback packet
and a few cycles, and it is never lost or merged with the test. While the
leaf's first packet after the test edge waits, every further edge of the
leaf merges into one alarm that follows it.

Packets
-------

Every packet carries ten bits, laid out as in the table below. The parity bit
makes the exclusive OR of all ten bits zero.

=======  ========  =================================================
Bits     Field     Meaning
=======  ========  =================================================
[6:0]    source    Leaf number, which is the alarm number
[8:7]    kind      0 alarm, 1 loopback, 2 heartbeat, 3 heartbeat with a
                   level report
[9]      parity    ``^{kind, source}``
=======  ========  =================================================

Packets with correct parity are handed to the collector. The collector
raises source ``32+source`` for an alarm or a level report, reports a
loopback to the self-test, and drops a heartbeat of kind 2. A packet with
wrong parity is removed by the network and raises source 18 with the
received packet in bits [9:0] of the information word. It is not passed on
as an alarm and does not count as a sign of life.

Latency
-------

Let cycle 0 be the cycle that ends with the first clock edge at which a pin
is sampled high, after a low of at least 2 *T*. With no other packets in the
tree and the collector's acknowledge high, the collector accepts the alarm in
cycle 5. The tree delivers at most one packet per cycle to the collector,
and it delivers one in every cycle while any packet waits in it.

When all 128 pins rise in cycle 0, the last alarm is accepted no later than
cycle ``132 + H + L + S``. *H* is the number of heartbeats accepted in the
same stretch, *L* the number of loopbacks, at most 1 because the self-test
keeps one loopback outstanding, and *S* the number of cycles in which the
collector holds its acknowledge low while a packet waits. Heartbeat slots
fall eight cycles apart whatever the period, so at most 21 heartbeats are
accepted in the first 160 cycles. The design bound is therefore cycle 154
with the acknowledge always high, against the specification's limit of 160
cycles, and it holds for every heartbeat period from the shortest, 256
cycles.

Heartbeat and dead link
-----------------------

The leaves are grouped into 32 subtrees of four, subtree ``s`` holding leaves
``4s`` to ``4s+3``. The heartbeat period is *P* = HB_PERIOD[15:0] cycles,
or 256 when HB_PERIOD is below 256. A heartbeat counter runs from 0 to
*P*-1 and restarts, starting at 0 in the first cycle after reset. Subtree
``s`` has its slot in the cycle in which the counter equals ``8s``. In its
slot, a subtree that has sent no alarm or loopback packet since its previous
slot sends a heartbeat packet. A heartbeat waits while any leaf of the
subtree has a packet to send, and for one cycle in each loopback test, the
cycle in which the tested leaf's synchronized level shows the test.

A heartbeat also reports the level of the subtree's synchronized pins. When
no pin of the subtree is high it is sent as kind 2 with source ``4s`` and
takes no reaction. Otherwise it is sent as kind 3 and names one leaf whose
synchronized pin is high, chosen in rotation: each subtree keeps a pointer
that is 0 after reset and advances by one leaf after each of its
heartbeats, and the heartbeat names the first high leaf at or after the
pointer. The levels are those of the cycle in which the heartbeat enters
the tree. A leaf whose pin stays high is therefore named within four
heartbeats of its subtree. The collector treats a level report like an
alarm of the named source, which has an effect only while that source's
sticky bit is clear (section Fault Collector). An alarm whose packet was
lost, or whose sticky bit software cleared while its pin stays high, is
thus raised again within four heartbeat periods in which the subtree sends
no alarm or loopback packet.

Any packet of correct parity that the collector accepts from subtree ``s``
(source bits [6:2] equal to ``s``) is a sign of life. In every slot of
subtree ``s`` the network checks whether a sign of life arrived since the
slot before. When none arrived in two consecutive whole periods between
slots, source 13 is raised with ``s`` in bits [4:0] of the information word.
It fires once, and again only after the subtree has been heard and has
fallen silent again. Source 13 fires between 2 *P* + 3 and 3 *P* + 2 cycles
after the cycle in which the collector accepted the last sign of life from
the subtree. A subtree whose packets reach the collector within *P* cycles of
being sent is never reported. Slots of different subtrees fall in different
cycles, so at most one subtree is reported per cycle. After reset every
subtree counts as heard in its first period.

A change of HB_PERIOD takes effect at once. The counter restarts from 0 when
it is at or above the new *P*-1, so the periods of that moment can be
shorter or longer than either setting and must not be relied on for the
dead-link bound.

Reset
-----

While ``rst_n`` is low the network holds no packet, every pending alarm and
loopback is cleared, and the synchronizer inputs are held at 0, so that the
synchronizers hold 0 from the second cycle of reset on. No packet is offered
to the collector in the first cycle after reset. A pin that is high across
reset raises one alarm, which reaches the collector in cycle 5 after
``rst_n`` is first sampled high, counted as above.

Fault Collector
===============

Sources
-------

The collector has 32 internal sources and 128 external ones. External alarm
``k`` is source ``32+k``. The internal sources are listed in the table below
with the information word captured for the first fault.

======  ===========================  ======================  ==========================
Source  Name                         Raised by               Information word
======  ===========================  ======================  ==========================
0       Lockstep mismatch            Compare                 Mismatch code
1       Rollback escalation          Sequencer, voter        Cause and count
2       Log departure                I/O log                 Sequence numbers, reason
3       Shadow correctable error     Shadow state            Word and origin
4       Shadow uncorrectable error   Shadow state            Word and origin
5       Shadow write-queue overflow  Shadow state            0
6       Unshadowed CSR write         Shadow state            CSR address
7       Write bus error              Commit gate             Write address
8       Protocol violation           Commit gate             Request address
9       Configuration integrity      Configuration           P2 register index
10      Drain time-out               Sequencer, voter        0
11      Halt time-out                Sequencer, voter        0
12      Watchdog                     Collector               0
13      Dead link                    Alarm network           Subtree number
14      Self-test failure            Self-test               Index, check, copy, not run
15      Software alarm               Configuration           0
16      Voter disagreement           Voter                   Field and copy
17      Voter uncorrectable          Voter                   Field
18      Alarm packet parity error    Alarm network           Received packet
19      Restore time-out             Sequencer, voter        0
20      Disagreement in a restore    Voter                   Field and copy
21      Mode register difference     Mode registers          The three registers
22-31   Reserved                     Never raised            0
======  ===========================  ======================  ==========================

Sources 16, 17 and 20 are raised only in the triple build, and source 21
only in the split-lock configuration. The packed
information words are listed below. FF_INFO holds only the bits that this
table names for the captured source, the other bits read 0, and a source
that the table does not list has information word 0.

======  ==============================================================================
Source  Information word
======  ==============================================================================
0       [7:0] mismatch code
1       [3:0] cause (1 three rollbacks in the window, 2 uncorrectable word in a
        restore, 3 drain time-out, 4 departure, 5 restore time-out, 6 mismatch, or
        in the triple build no majority, with rollback disabled), [31:16] rollback count
2       [7:0] the request's sequence number, [15:8] the replay entry's, [19:16]
        reason (1 field difference, 2 a held access passed the entry)
3, 4    [5:0] word, [7:6] origin (0 scrub, 1 restore, 2 injection check, 3
        protected flop with word 0 pc, 1 count, 2 mtvec, 3 mstatus)
6       [11:0] CSR address
7, 8    [31:0] address
9       [5:0] P2 register index
13      [4:0] level-1 subtree s, which holds leaves 4s to 4s+3
14      [7:0] field, word or leaf index, [11:8] check (1 comparator, 2 ECC
        correction, 3 ECC detection, 4 loopback), [13:12] copy (0 in the dual
        build), [14] check not run
16, 20  [5:0] field, [9:8] copy
17      [5:0] field
18      [9:0] the received packet {parity, kind, source}
21      [2:0] the three mode registers, 1 for split
======  ==============================================================================

Source 8 carries the address of the illegal request, and for a load and a
store started in the same cycle the address of the load.

Reactions
---------

Each source has a three-bit reaction, listed in the table below. Escalation
(source 1) always takes fail-safe whatever its setting.

=====  =============  =============================================================
Code   Reaction       Effect
=====  =============  =============================================================
0      Disabled       Sticky status only, no first-fault capture
1      Interrupt      ``irq_fault_o`` high while the source's sticky bit is set
2      NMI            NMI toward the cores, held until its entry commits
3      Rollback       Rollback (restore in the triple build), ignored while one runs
4      Reset request  ``reset_req_o`` high until FAULT_CLEAR bit 1
5-7    Fail-safe      ``fail_safe_o`` frozen at ``00`` until ``rst_n``
=====  =============  =============================================================

Every source sets its sticky bit one cycle after it fires, whatever its
reaction code. An enabled source (code 1 to 7) also takes its reaction and
is a fault for the first-fault register in that cycle. A source with code 0
is disabled: it takes no reaction, is never captured and never sets the
multiple-fault flag. The code in force in the cycle in which the source
fires decides.

An internal source acts every time it fires. An external source acts only
when its sticky bit rises, so an alarm or a level report of a source whose
sticky bit is still set changes nothing more. An alarm that arrived while
its source was disabled leaves the sticky bit set, so software that enables
the source must also clear its sticky bit (SRC_EXTk) for a pin that is still
high to be acted on. The level report then raises it again within four
heartbeat periods. ``irq_fault_o`` is the exception to the rule on codes,
because it follows the sticky bits and the codes in force in each cycle: a
sticky bit that is set takes the interrupt as soon as its code becomes 1.

The first-fault register captures the source number and information
word of the first fault after a clear. When several sources fire in one
cycle the lowest source number is captured, and the multiple-fault flag is
set whenever a fault arrives while a first fault is held or two arrive
together.

While healthy ``fail_safe_o`` alternates between ``01`` and ``10`` every
cycle. After fail-safe it stays at ``00`` until ``rst_n``, and no single flop
upset can make it toggle again.

The watchdog, when CTRL bit 3 is set, must be serviced by writing
``0x5AFE_C0DE`` to WDG_SERVICE. A service earlier than WDG_OPEN cycles after
the previous one, no service within WDG_CLOSE cycles, or a write of any
other value raises source 12.

Latent-Fault Self-Test
======================

Operation
---------

While CTRL bit 2 is set, the self-test checks in idle cycles that the compare
unit (the voter in the triple build), the SECDED decoder of the shadow state
and every alarm leaf still detect a fault. Each check forces one fault and
expects its report on a test path of the checked unit, so a test event never
sets a sticky bit, never counts in MM_STATUS, ECC_STATUS or VOTE_STATUS, and
never takes a reaction. A check whose report does not arrive raises source 14.

The block is idle while no rollback (a restore in the triple build) is
running and the I/O log is not replaying, that is while OCC_STATUS bits 16 and
17 are both 0. A round starts in the first cycle in which CTRL bit 2 is set,
the block is idle, no round is running, and at least SELFTEST_CFG[15:0]
cycles have passed since the previous round started, or since reset for the
first round. When a round runs longer than the period, the next one starts in
the first idle cycle after it ends.

Round order
-----------

A round runs its checks one at a time, in the order of the table below. A
check is issued no earlier than the cycle after the previous check was
judged.

=====  ==============  =====  ========================================  =======  =======
Order  Check           Code   Index                                     Dual     Triple
=====  ==============  =====  ========================================  =======  =======
1      Comparator      1      Field 0 to 44, in the triple build        45       135
                              copies 0, 1 and 2 of each field in turn
2      ECC correction  2      Word 62                                   1        1
3      ECC detection   3      Word 62                                   1        1
4      Loopback        4      Leaf 0 to 127                             128      128
=====  ==============  =====  ========================================  =======  =======

Checks
------

Each check is issued in an idle cycle and judged as given in the table below.

===============  ==============================================  =====================================
Check            Issued                                          Passes when
===============  ==============================================  =====================================
Comparator       In the first idle cycle *c* in which the        The compare (voter) reports the
                 field's channel is idle in both copies (all     injected field on its test flag in
                 three) in the compare frame. The lowest bit of  cycle *c+1*. The check is judged in
                 the field is flipped in core 1's copy (in the   *c+1*.
                 chosen copy in the triple build) for that
                 compare cycle only.
ECC correction   In the first idle cycle. The pattern            The answer carries the pattern,
                 ``0xA5C3_0F96`` is encoded, codeword bit *p*    correctable set and uncorrectable
                 is flipped, and the word is written into        clear. Judged in the cycle after the
                 shadow word 62, read back and decoded.          answer.
ECC detection    As ECC correction, with codeword bits *p* and   The answer has uncorrectable set and
                 *(p+1) mod 39* flipped.                         correctable clear.
Loopback         In the first idle cycle *r*. A loopback         The collector receives a loopback
                 packet is requested at the leaf.                packet with the leaf's number in one
                                                                 of the cycles *r+1* to *r+320*.
                                                                 Judged in the cycle of arrival, or
                                                                 in *r+320*. Pin traffic that keeps
                                                                 the tested leaf's subtree busy
                                                                 until *r+320* fails the check.
===============  ==============================================  =====================================

The channels are the instruction port, data AW, data W and B, data AR and R,
the retire port and the halt acknowledge, and a channel is idle as defined in
the compare section of Kaslo-DCLS Microarchitecture. An ECC check waits for a
free SRAM cycle, because the shadow state's head write, the restore read-out
and scrub keep priority. Both waits are bounded, as given under Checks not run. The bit
position *p* is 0 after reset and steps by one, from 38 back to 0, at the
end of every round. A loopback packet with another leaf's number does not
end a loopback check, and one that arrives after its check was judged is
ignored.

A real difference in the flipped bit of the injected field, in the cycle of
a comparator check, cancels the injection, so that check fails and raises
source 14. A real difference in any other bit of the field, or in any other
field, raises an ordinary mismatch event in the same cycle. An INJ_CMP of
the same field in the injection cycle therefore also makes the check fail.

The comparator check flips only bit 0 of each field, so a compare bit of a
wider field that is stuck at equal above bit 0 is not found by the
self-test. A check that walks the flipped bit through every bit of every
field needs a bit position and a wide flip mask per field in the compare
(the voter) and in the self-test, about 1,000 cells, which the area target
of the block does not allow.

Checks not run
--------------

The wait of a check is bounded at 1,024 cycles, fixed and not configurable.
A comparator check counts the idle cycles of the block in which its channel
is not idle, and an ECC check counts the cycles in which its request waits
for the shadow state to take it. In the cycle in which a check reaches 1,024
cycles of waiting it is given up, an ECC request is withdrawn, and the round
goes on with the next check in the next cycle. The check raises source 14 in
the cycle after, with bit [14] of the information word set and the check's
code, index and copy in the other bits. A loopback check ends at its own
time-out and is never reported as not run.

Aborted checks
--------------

A check is aborted, with no failure, when the block stops being idle or
CTRL bit 2 is cleared while it is outstanding. For a comparator check this
is decided in the judgement cycle *c+1*. An ECC or loopback check is
outstanding from the cycle after it is issued to its judgement cycle, and it
is still awaited to its answer or time-out, so that at most one check of any
kind is outstanding. The aborted check is issued again in the next idle
cycle, and the round goes on from there. While CTRL bit 2 is clear, no check
is issued, and a running round waits and keeps ST_STATUS bit 31 set.

Failures
--------

A failed check raises source 14 in the cycle after its judgement, with the
information word below. From that cycle on, the word's bits [11:0] appear in
ST_STATUS[27:16] and its bit [14] in ST_STATUS[28]. A check not run is
reported in the same way, so software tells a fault found (bit 28 clear)
from a check that could not run (bit 28 set). Source 14 takes the interrupt
reaction after reset. Neither report stops the round.

=======  =================================================================
Bits     Source 14 information word
=======  =================================================================
[7:0]    Index: field, 62 for both ECC checks, or leaf
[11:8]   Check code (1 comparator, 2 ECC correction, 3 ECC detection,
         4 loopback)
[13:12]  Copy of a comparator check in the triple build, otherwise 0
[14]     1 when the check was not run, 0 when it ran and failed
[31:15]  0
=======  =================================================================

ST_STATUS[15:0] counts completed rounds, saturating at 65535, and increments
in the cycle after the last loopback check of a round is judged. Bit 31 reads
1 from the cycle after a round starts and returns to 0 in the cycle in which
the count increments.

Round time
----------

With every channel idle, no rollback and no alarm traffic, a dual-build round
takes 97 + 2\ *E* + 128 (*L* + 1) cycles from its start to the cycle in
which the round count increments. *E* is the number of cycles from the
acceptance of a self-test access by the shadow state to its answer, and *L*
the number of cycles from a loopback request to its arrival at the
collector. The comparator checks take 90 of those cycles, and the triple
build adds 180 for its 135 checks. Heartbeats count as alarm traffic here.
Heartbeat slots fall eight cycles apart, so at most one heartbeat delays each
loopback check, by one cycle, and heartbeats lengthen a round by at most 128
cycles. A round therefore fits in the reset period of 4,096 cycles,
heartbeats included, whenever *E* is at most 10 and *L* at most 29.

Register Map
============

Registers are 32 bits wide and written whole. P2 registers are safety
settings: a write needs the unlock sequence, each is held twice with the
second copy inverted, and both copies are compared every cycle. A write to
an unmapped address, to a read-only register, or to a P2 or injection
register while locked is answered with PSLVERR and changes nothing. A read
of an unmapped address returns 0 with PSLVERR. An address whose bits 1 and 0
are not zero is unmapped. PREADY is low in reset and in the cycle in
which ``rst_n`` is first sampled high, and high otherwise.

Every access must have its setup phase, as APB4 requires. The address, the
register decoded from it and the direction are registered in the setup
phase, and PRDATA and PSLVERR of the access phase come from these registers,
so an access completes in its first access-phase cycle. A status register is read as it stands in the access
phase.

Writing ``0x4B53_4C55`` and then ``0xB4AC_B3AA`` to KEY, in two consecutive
KEY writes, unlocks. Accesses to other registers between the two KEY writes
do not break the sequence. Any other KEY write locks again.

The registers are listed in the table below.

==============  =================  ======  ==  =================  ==================================================
Offset          Name               Access  P2  Reset              Fields
==============  =================  ======  ==  =================  ==================================================
``0x000``       ID                 RO          ``0x4B53_4C10``    [31:8] block code ``0x4B534C`` ("KSL"),
                                                                  [7:4] major and [3:0] minor version (1.0)
``0x004``       BUILD              RO          ``0x0000_0221``    [1:0] build (1 dual, 2 triple), [7:4] copies,
                                                                  [11:8] skew step in cycles, [12] split-lock
                                                                  configuration (``0x0000_1221``)
``0x008``       KEY                WO                             Unlock sequence, reads 0
``0x00C``       LOCK               RO          ``0``              [0] unlocked
``0x010``       CTRL               RW      P2  ``0x0000_0003``    [0] rollback enable (a mismatch escalates
                                                                  while clear), [1] scrub enable,
                                                                  [2] self-test enable, [3] watchdog enable
``0x014``       RB_WINDOW          RW      P2  ``0x0010_0000``    Rollback counting window, cycles
``0x018``       DRAIN_TMO          RW      P2  ``0x0000_0100``    [15:0] drain time-out, cycles
``0x01C``       HALT_TMO           RW      P2  ``0x0000_0040``    [15:0] halt time-out, cycles
``0x020``       SCRUB_RATE         RW      P2  ``0x0000_0400``    [15:0] cycles between scrub reads
``0x024``       SELFTEST_CFG       RW      P2  ``0x0000_1000``    [15:0] self-test period, cycles
``0x028``       WDG_OPEN           RW      P2  ``0x0000_0000``    Cycles from a service until the window opens
``0x02C``       WDG_CLOSE          RW      P2  ``0x0010_0000``    Cycles from a service until the window closes
``0x030``       WDG_SERVICE        WO                             ``0x5AFE_C0DE`` services the watchdog
``0x034``       RESTORE_TMO        RW      P2  ``0x0000_0100``    [15:0] restore-step time-out, cycles
``0x038``       HB_PERIOD          RW      P2  ``0x0000_0400``    [15:0] alarm heartbeat period, cycles
``0x03C``       INJ_ALARM          WO                             Needs unlock. [6:0] alarm leaf, [31] go
``0x040+8n``    WINn_BASE          RW      P2  ``0``              n = 0 to 3. [31:12] base, [0] enable
``0x044+8n``    WINn_MASK          RW      P2  ``0``              [31:12] mask
``0x060``       SW_CMD             WO                             [0] rollback request, [1] clear mismatch capture,
                                                                  [2] software alarm
``0x064``       INJ_CMP            WO                             Needs unlock. [5:0] field index, [31] go
``0x068``       INJ_ECC            WO                             Needs unlock. [5:0] shadow word, [13:8] bit a,
                                                                  [21:16] bit b, [30] double, [31] go
``0x06C``       INJ_CFG            WO                             Needs unlock. [5:0] P2 index, [12:8] bit, [31] go
``0x070``       MM_STATUS          RO          ``0``              [7:0] first mismatch code, [31:16] event count
``0x074``       RB_STATUS          RO          ``0``              [15:0] rollback count, [31:16] last duration
``0x078``       OCC_STATUS         RO          ``0``              [2:0] hold-buffer occupancy, [11:8] log
                                                                  occupancy, [16] replay active, [17] rollback busy
``0x07C``       ECC_STATUS         RO          ``0``              [15:0] corrected count, [31:16] uncorrectable count
``0x080``       FF_SOURCE          RO          ``0``              [7:0] first-fault source, [31] valid
``0x084``       FF_INFO            RO          ``0``              First-fault information word, kept
                                                                  by FAULT_CLEAR until the next capture
``0x088``       FAULT_STATUS       RO          ``0``              [0] multiple faults, [1] fail-safe, [2] reset request
``0x08C``       FAULT_CLEAR        WO                             [0] clear first fault and multiple flag,
                                                                  [1] clear reset request
``0x090``       SRC_INT            W1C         ``0``              Sticky status of sources 0 to 31
``0x0A0+4k``    SRC_EXTk           W1C         ``0``              k = 0 to 3, sticky status of sources 32+32k upward
``0x0B0``       ST_STATUS          RO          ``0``              [15:0] completed self-test rounds, [27:16] bits
                                                                  [11:0] of the last self-test report's
                                                                  information word, [28] its bit [14] (check not
                                                                  run), [29] comparator checks skipped (split
                                                                  mode), [31] round running
``0x0B4``       VOTE_STATUS        RO          ``0``              [5:0] field of the last disagreement, [9:8] its
                                                                  copy, [31:16] disagreement count. Reads 0 in the
                                                                  dual build
``0x0B8``       MODE_STATUS        RO          ``0``              [0] split mode in force, [1] split-lock
                                                                  configuration, [31:16] mode register difference
                                                                  count. Reads 0 without the split-lock
                                                                  configuration
``0x100+4k``    REACT_INTk         RW      P2  see below          k = 0 to 3, source 8k+j at bits [4j+2:4j]
``0x140+4k``    REACT_EXTk         RW      P2  ``0x1111_1111``    k = 0 to 15, external source 8k+j at bits [4j+2:4j]
==============  =================  ======  ==  =================  ==================================================

Counters saturate. Bit 3 of every reaction nibble reads 0 and is ignored.
The nibbles of the reserved sources 22 to 31 are not stored and read 0, so
REACT_INT3 always reads 0. Source 21's nibble is stored only in the
split-lock configuration, and reads 0 without it. The reaction registers
reset to the values below.

==============  =================  ================================================
Register        Reset              Reactions of sources 8k to 8k+7
==============  =================  ================================================
REACT_INT0      ``0x1151_1553``    3, 5, 5, 1, 1, 5, 1, 1
REACT_INT1      ``0x1114_1551``    1, 5, 5, 1, 4, 1, 1, 1
REACT_INT2      ``0x0005_5153``    3, 5, 1, 5, 5, 0, 0, 0, and ``0x0055_5153``
                                   (source 21 fail-safe) in the split-lock
                                   configuration
REACT_INT3      ``0x0000_0000``    0
==============  =================  ================================================

INJ_CMP flips the lowest bit of the chosen field of core 1's copy for one
compare cycle. The difference is real and takes the real reaction. INJ_ECC
flips bit a, or bits a and b when bit 30 is set, of the stored codeword of
one shadow word. The self-test's ECC checks reach shadow word 62 through a
port of their own and are answered 3 cycles after the shadow state accepts
them (*E* = 3 in the round time). They are never counted in ECC_STATUS and
never raise source 3 or 4, and one delays a restore by at most one cycle.
INJ_ALARM raises a real alarm at the chosen leaf of the
alarm network. It takes the configured reaction of source 32 plus the leaf
number. INJ_CFG flips one bit of the inverted copy of a P2 register and so
raises the configuration integrity source. A flip of a bit that the register
does not store, or an index of 38 or more, has no effect.

HB_PERIOD[15:0] reads back as written, also below 256, and bits 31:16 read 0.
A value below 256 is used as 256.

INJ_CFG and the integrity source name a P2 register by its index, given in
the table below.

====================  ==========
P2 register           Index
====================  ==========
CTRL                  0
RB_WINDOW             1
DRAIN_TMO             2
HALT_TMO              3
SCRUB_RATE            4
SELFTEST_CFG          5
WDG_OPEN              6
WDG_CLOSE             7
WINn_BASE, WINn_MASK  8+2n, 9+2n
REACT_INTk            16+k
REACT_EXTk            20+k
RESTORE_TMO           36
HB_PERIOD             37
====================  ==========

Concurrent Requests
===================

The outcome wherever two requests meet on one address or resource is given
in the table below.

========================================  =====================================================
Case                                      Outcome
========================================  =====================================================
Load against an older held or released    The load returns the store's bytes, merged byte by
store to the same bytes                   byte with memory data, until the store's system write
                                          response. A younger store is never seen.
Load and store presented together         Outside the contract. In the dual build, when both
                                          are taken in one cycle, the load is answered with
                                          SLVERR, the store proceeds and source 8 is raised
                                          with the load's address (section Port timing). When
                                          only one is taken, the other follows it as a
                                          younger request and no source is raised. The triple
                                          build raises no source for a clash, and the order of
                                          the two is free.
Same-ID reads with held, forwarded and    Answers reach the core in the order the reads were
replayed answers                          accepted for that ID.
Reads with different IDs                  Order is free.
Writes to one address with different IDs  Reach memory in program order (one AWID). Posted
                                          responses return in acceptance order.
APB write against a hardware update of    A source pulse wins over a W1C of its sticky bit in
the same register                         the same cycle. A new fault in the cycle of
                                          FAULT_CLEAR is captured as the new first fault. A
                                          counter update in the cycle of a read is seen by the
                                          next read.
Mismatch in the cycle of a release        Requests already compared equal complete. No
                                          uncommitted request is released from the event cycle
                                          on.
Mismatch in the cycle of a commit         Commit stops one cycle before the event (at the first
                                          compared difference), so nothing committed depends
                                          on the differing record.
Mismatch in the cycle of an interrupt     The entry commits only if it was checked before the
entry                                     difference. Otherwise it runs again after the replay,
                                          because the line is still high.
Mismatch in the cycle of a halt           Absorbed if both cores are not yet held, otherwise
                                          the rollback restarts from reset and counts.
Device read answered after the mismatch   The response is logged and replayed to the re-executed
                                          read.
Write held by the system while younger    The write keeps its order. At most 126 younger data
loads run                                 requests are accepted, and the data port then stalls
                                          until the write's system response.
Load retired before its read data, then   The read is committed, so it is still released during
a mismatch while its read is held         the freeze. Its system response is taken and dropped,
                                          and the drain completes only after it.
Load retired before the data of its       The log entry is freed at the commit and its index may
logged device read                        be reused. The response is dropped at the log and
                                          reaches the core as any other read data.
Alarm and loopback at one leaf            Both are delivered as separate packets. An alarm
                                          that already waits goes first, and a pin edge
                                          during the test follows the loopback.
Pin edge and INJ_ALARM at one leaf        One alarm.
Scrub against a commit write to one word  The scrub write-back is cancelled, and the commit's
                                          value stays.
INJ_ECC of word 62 against a self-test    The check's answer is not affected, because its
ECC check                                 write and read of word 62 take consecutive cycles.
                                          The injection's report depends on the codeword that
                                          the last check left in the word.
Rollback request during a rollback        A collector or software request is ignored. A
                                          mismatch before both cores are held belongs to the
                                          running rollback, and one after that restarts it.
========================================  =====================================================

Reset
=====

``rst_n`` resets every unit and is sampled at the rising edge of ``clk``.
It must be sampled low at two or more consecutive edges, because the alarm
synchronizers carry no reset. Their inputs are held at 0 while ``rst_n`` is
low, so they hold 0 only from the second cycle of reset on (section Alarm
Network, Reset). From the first edge at which
it is sampled low until it is sampled high again, every valid and ready
toward the cores and the system is low, ``cN_rst_n_o`` is low, PREADY is low
and no transfer is accepted. The readies and PREADY come from registers, so
a transfer whose handshake falls
on the edge at which ``rst_n`` is first sampled low completes and is then
discarded by the reset. Payload fields and the interrupt lines toward a core
are undefined while its ``cN_rst_n_o`` is low, and a core in reset must
ignore them. The configuration returns to its reset values and the lock
closes. While ``rst_n`` is low ``fail_safe_o`` holds ``01``. The fail-safe
pair restarts toggling.

AMBA resets both ends of an interface together, so the system-side AXI4
subordinates and the APB4 manager share ``rst_n`` with the block (as
ARESETn and PRESETn), and the block resets the cores itself. A reset
therefore clears every transfer on every interface at once. An interconnect
that kept a burst across the reset would hand stale beats to the next fetch
with the same ID, and a write whose AW was taken at the reset edge would
wait for ever for its W. A transfer that the system side or the APB4
manager presents while ``rst_n`` is low (a response beat, or an APB4 setup
or access phase) lies outside this specification, and the block's
behaviour for it is not defined. A request that a core presents while its
``cN_rst_n_o`` is low is not accepted, as described below for the core
resets of a rollback.

In the split-lock configuration the mode is taken from ``split_lock_i``
during reset (section Mode), and the ``m1_*`` managers follow the same rules
as ``m_instr`` and ``m_data``.

The first cycles after reset are listed in the table below. Cycle 0 is the
first cycle in which ``rst_n`` is high.

=================================  ==========================================
Event                              Cycle
=================================  ==========================================
Inputs may present a transfer      0
Readies toward the cores and       1, the first cycle in which a handshake
PREADY high                        can fall
Readies of the split port toward   3, with ``c1_rst_n_o``
core 1 and the system, split mode
``c0_rst_n_o`` high                1 (2 and 3 at cores 1 and 2 in the triple
                                   build)
``c1_rst_n_o`` high, dual build    3
First APB access completes         1, when its setup phase is cycle 0
Reset fill of the shadow state     0 to 63, SRAM word *w* in cycle *w*
First instruction beat shown to    65 at the earliest
core 0
=================================  ==========================================

Neither core is halted when it leaves reset. After reset the shadow state
holds pc ``RESET_VECTOR`` and writes the zero codeword into each of its 64
SRAM words, so that the first instructions never run ahead of a shadow state
that could not take their commits. The fill holds back the instruction read
data toward the cores and nothing else. A fetch that core 0 presents from
cycle 1 is accepted and released to the system by the release rules
(sections Request classes and Voted release), and before software enables a
window it is a fetch outside every window. While the fill runs the gate takes up to two beats of the
answer from the system, and the system holds the rest.

The first beat is shown to core 0 in the first cycle *c* in which both
conditions below hold. The rest of the burst follows under the same rules.

* The gate took the beat from the system in cycle *c-1* or earlier.
* Instruction read data is not withheld in cycle *c* by the rule of section
  Request classes. Because the fill writes its last word in cycle 63, this
  is never before cycle 65.

A core may retire up to four records before its first beat, by the
contract's fetch-ahead rule. Their SRAM words wait for the fill and are
written one per cycle from cycle 64 on, so they can hold the first beat
past cycle 65. When every such record has arrived by cycle 63, the first
beat is not shown before cycle ``max(65, 64 + W)``. *W* counts the SRAM
words of all of these records except the youngest, plus one for each of
them without a word that is younger than one with words. A stream of loads
that write a register thus delays the first beat, and a stream of stores
does not.

A rollback's core reset affects only the cores and the core-side state of
Kaslo-DCLS. While a core is held in its reset, the core-side ports accept no
transfer, and no response reaches the core. Configuration, collector state,
the shadow state and the system-side transactions are kept. In the first
cycle after resume the core may present a request, and it is accepted under
the usual rules. No fill runs after a core reset, and the shadow state holds
no record at resume, so the first beat after resume is shown in the cycle
after the gate takes it from the system, unless records that arrive after
resume withhold it by the rule of section Request classes.

Timing Targets
==============

The specification's targets are listed in the table below.

======================  ====================================================
Target                  Limit
======================  ====================================================
Detection latency       Within four cycles of the trailing core presenting
                        the difference
Rollback time           Under 200 cycles from detection to resume with
                        memory answering within 32 cycles
Recovery rate           At least 99% of output-changing single-bit upsets in
                        one core recover by one rollback
All alarms at once      The last of 128 arrives within 160 cycles
Clock                   96 MHz in IHP SG13G2
Area                    Dual under 30,000 cells plus one SRAM macro, triple
                        under 38,000
======================  ====================================================
