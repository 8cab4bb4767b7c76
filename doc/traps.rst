Traps and control registers
===========================

A trap is taken at C on a bundle boundary. The core saves the PC to return to
in EPC, STATUS in ESTATUS, the cause in CAUSE and an address or code in TVAL,
sets STATUS to supervisor with interrupts disabled, increments the trap
depth, and continues at TVEC. The trapping bundle does not commit and every
younger bundle is discarded. RTE restores the supervisor and interrupt-enable
bits from ESTATUS, decrements the trap depth and continues at EPC. RTE at
depth 0 leaves the depth at 0. Nested traps are allowed, and a handler that
re-enables interrupts or may trap again saves EPC and ESTATUS first.

=====  ================  ============  ==================================
Code   Cause             EPC           TVAL
=====  ================  ============  ==================================
0x01   illegal syllable  bundle PC     first syllable bits 31:0
0x02   schedule          bundle PC     register or entry, see pairs
0x03   misaligned        bundle PC     effective address
0x04   access fault      bundle PC     effective address
0x05   bus error         bundle PC     effective address
0x06   machine check     bundle PC     MCAUSE code
0x07   trap              next bundle   TRAP code
0x08   fetch access      bundle PC     bundle PC
0x09   interrupt         bundle PC     source number, 0 to 63
=====  ================  ============  ==================================

When a bundle has several causes, the one with the lowest rank wins: machine
check, interrupt, fetch access, illegal syllable, schedule violation,
misaligned, access fault, bus error, trap. Within one cause an exception
found before C wins, then the lowest slot number decides TVAL.

The MPU raises fetch access and access fault (see :doc:`protection`).

A TRAP bundle counts as executed for the return. EPC is the next bundle in
program order, the loop-back included, and the loop counters keep the TRAP
bundle's decrement. Its other syllables do not take effect, so TRAP is
normally alone in its bundle.

A machine check also asserts machine_check_o, which stays high until rst_ni.
The core keeps running and enters the handler at TVEC. A trap entry that
would raise the trap depth above 7 is a machine check (MCAUSE 9) and the
trap depth stays at 7.

An uncorrectable word found under a committed store is reported after its
bundle has left. It is taken as a machine check (MCAUSE 8) at the next
bundle that reaches C, with that bundle's PC in EPC. A bundle whose external
access is already on the bus completes first. An access that is released but
still waits for the store buffer to drain is not on the bus yet, so its bundle
takes the machine check and the access never goes out.

Privileged operations
---------------------

RTE and TRFDROP are illegal in user mode. CSRR and CSRW may name the CSRs
below. Writing a read-only CSR, or naming an undefined one, is an illegal
syllable. In user mode only FLAGS, FRM, CYCLE, CYCLEH and RETIRED may be
accessed, and any other CSR access is illegal. This covers the interrupt
CSRs at 0x070 to 0x07d and the MPU CSRs at 0x080 to 0x09f, which are
supervisor only. Addresses 0x07e, 0x07f and 0x083+4n for n from 1 to 7
are undefined. Decode raises all of these,
because the mode seen at D is always current: every mode change restarts
fetch.

Control and status registers
----------------------------

=======  ==========  ====  ==============================================
Address  Name        Mode  Contents
=======  ==========  ====  ==============================================
0x000    STATUS      RW    bit 0 supervisor, bit 1 interrupt enable,
                           bits 6:4 trap depth (read only), bits 10:8
                           interrupt level
0x001    EPC         RW    return PC, bit 0 reads zero
0x002    CAUSE       RW    cause code of the last trap, bits 7:0
0x003    TVEC        RW    trap vector, bit 0 reads zero
0x004    TVAL        RW    address or code of the last trap
0x005    ESTATUS     RW    STATUS before the last trap, bits 10:8, 6:4
                           and 1:0
0x006    MCAUSE      RO    reason of the last machine check
0x007    FLAGS       RW    sticky flags: bit 0 saturation, 3 inexact,
                           4 underflow, 5 overflow, 6 divide by zero
                           (never raised), 7 invalid. Bits 2:1 and
                           31:8 read zero
0x008    SCRATCH     RW    free for software
0x009    FRM         RW    bits 1:0 dynamic rounding mode of the FMA
                           (0 RNE, 1 RTZ, 2 RDN, 3 RUP)
0x010    LS0         RW    loop 0 start, bits 31:0
0x011    LE0         RW    loop 0 end, bits 31:0
0x012    LC0         RW    loop 0 count, bits 15:0
0x013    LS1         RW    loop 1 start, bits 31:0
0x014    LE1         RW    loop 1 end, bits 31:0
0x015    LC1         RW    loop 1 count, bits 15:0
0x020    FAULTVEC    RW    marks, 4 bits per arithmetic slot, slot n in
                           bits 4n+3:4n, bit 0 ALU, 1 shifter, 2 MAC,
                           3 FMA. Bits 21:16 generators, generator
                           2l+g in bit 16+2l+g. Bit 15 (the FMA of
                           A3) is written and read back but marks no
                           operator
0x021    FAULTPERM   RO    permanent marks, same layout
0x022    TRFOPEN     RO    one bit per open TRF entry
0x023    VOTECFG     RW    bits 7:0 bucket weight, 15:8 threshold,
                           23:16 clear run length
0x024    LEAKPERIOD  RW    bits 15:0 cycles per leak unit, 0 no leak
0x025+l  LSBUCKETl   RO    buckets of load-store slot l, bits 7:0 AGU,
                           15:8 checker
0x028+n  BUCKETn     RO    buckets of slot n, class c in bits 8c+7:8c
0x02c    FLOGSTAT    RW    bits 7:0 records since the last write
                           (saturating), 11:8 newest record, bit 31
                           overflow
0x02d    FLOGSEL     RW    bits 3:0 record read through FLOGWORD
0x030    CYCLE       RO    cycle counter bits 31:0
0x031    CYCLEH      RO    cycle counter bits 63:32
0x032    RETIRED     RO    committed bundles
0x033    BANKSTALL   RO    cycles stalled on DTCM bank conflicts
0x040    ECCCOUNT    RO    corrected single-bit errors, all memories
0x050+   FAULTCOUNT  RO    FAULTCOUNTn_c at 0x050 + 4n + c: votes that
4n+c     n_c               marked operator c of slot n, 16 bits,
                           saturating
0x060+w  FLOGWORDw   RO    word w (0 to 7) of the selected fault-log
                           record
0x068+j  FLOGWORD    RO    word 8+j (j 0 to 2) of the selected record,
         (8+j)             the pointer values of a generator vote
0x070    IRQEN0      RW    interrupt enables, source n in bit n
0x071    IRQEN1      RW    interrupt enables, source 32+n in bit n
0x072+k  IRQPRIOk    RW    priorities of sources 8k to 8k+7, source
                           8k+j in bits 4j+2:4j, bit 4j+3 reads zero
0x07a    IRQPEND0    RO    synchronized irq_i bits 31:0
0x07b    IRQPEND1    RO    synchronized irq_i bits 63:32
0x07c    IRQACT0     RO    active sources 31:0
0x07d    IRQACT1     RO    active sources 63:32
0x080+   MPU         RW    MPUCTL and the region registers, see
0x09f                      :doc:`protection`
0x0a0+k  GENCOUNTk   RO    votes that marked generator k = 2l+g, 16 bits,
                           saturating
0x0ff    HARTID      RO    zero
=======  ==========  ====  ==============================================

After reset STATUS is supervisor with interrupts disabled, TVEC is zero,
VOTECFG is 0x080c08 (weight 8, threshold 12, clear run 8), LEAKPERIOD is
1024, FLOGSTAT reads 0xf00 (newest record 15) and every other CSR is zero.
A CSR read returns the state before its own bundle.
CSRW restarts fetch at the next bundle, so a write to a CSR is seen by the
next bundle. In the proof build a CSR reads as its low 8 bits and CSRW
writes only those.

Notes on single registers:

- FLAGS collects, at commit, the flags of every written arithmetic result.
  A CSRW to FLAGS writes its value ORed with the flags of its own bundle.
- The loop registers hold the loop state after the last committed bundle:
  its fetch snapshot, then its LOOP setup or CSR write. A LOOP with a count
  of zero sets LC to 1. Every redirect from C loads the fetch loop state
  from these registers, and a trap loads the state from before its bundle.
- FRM is read by decode for an FMA syllable with frm 7. The CSRW that
  writes it restarts fetch, so the next bundle decodes with the new mode.
- FAULTVEC, FAULTPERM, the buckets, VOTECFG and LEAKPERIOD are held in
  triplicated flops. A FAULTVEC write is a ground command: a 1 sets a
  permanent mark, a 0 clears the mark with its permanence, bucket and
  clear run. It takes effect for the bundles fetched after the restart.
  Voting, buckets and the fault log are described in pairs.rst.
- BUCKETn and FAULTCOUNTn_c are defined for n from 0 to 3 in both builds,
  and read zero for a slot the build lacks. Both builds have three
  load-store slots, so LSBUCKETl and GENCOUNTk always exist.
- The generator bits of FAULTVEC are set and cleared by a write like the
  arithmetic bits.
- CYCLE counts every clock cycle after reset. ECCCOUNT adds up to three
  corrections per cycle (fetch, load-store, core register files).
- STATUS bits 10:8 hold the interrupt level. An interrupt entry raises it,
  any other trap keeps it, and RTE restores it from ESTATUS. A CSRW to
  STATUS may set it to any value.
- IRQEN and IRQPRIO reset to zero, so every source starts disabled at
  priority 0.
- In the proof build the interrupt level lies outside the low 8 bits of
  STATUS and ESTATUS, so software can neither read nor write it there. A
  CSRW to STATUS or ESTATUS leaves the level and its saved copy unchanged.

Machine-check codes in MCAUSE:

====  ===============================================================
Code  Reason
====  ===============================================================
1     pair mismatch with no healthy third slot, whose two
      re-executions disagree
2     both members of a pair marked, or both generators of one access
3     uncorrectable fetch
4     uncorrectable register read
5     uncorrectable accumulator read
6     uncorrectable load
7     an access mismatched again after a replay without a third
      generator
8     uncorrectable word under a committed store
9     trap depth overflow
10    uncorrectable pointer read
11    no majority: the third execution or generation equals neither
      member
====  ===============================================================


Interrupts
----------

nd_irq takes 64 level-sensitive requests from irq_i. Each source n has an
enable bit in IRQEN and a 3-bit priority in IRQPRIO. Priority 0 never
interrupts and 7 is the highest. A source is a candidate when its
synchronized input is high, it is enabled and its priority is not 0. The
candidate with the highest priority wins, and among equal priorities the
lowest source number wins.

The winner is requested when STATUS bit 1 (interrupt enable) is set and its
priority is above the interrupt level in STATUS bits 10:8. The request is
taken as a precise trap by the first bundle at C that can take it:

- EPC is the PC of that bundle, which does not commit. Every younger bundle
  is discarded.
- CAUSE is 0x09 and TVAL is the source number.
- ESTATUS receives STATUS, including the interrupt level before the entry.
- STATUS becomes supervisor with interrupts disabled, the trap depth goes
  up by one, and the interrupt level becomes the source's priority.
- The source is marked in IRQACT.

The handler re-enables interrupts with a CSRW to STATUS when it wants to be
nested, after saving EPC and ESTATUS. Only a source of a higher priority
can then interrupt it. RTE restores the level from ESTATUS and clears the
IRQACT bit of every source whose priority is above the restored level.
Because a level holds at most one source, IRQACT has at most one bit per
priority set. A source stays pending as long as its device holds irq_i
high, so the handler must clear the request at the device before RTE.

Interrupts are taken with split pairs open. TRF entries and unchecked bits
keep the trap-depth tag of the code that produced them, as for an
exception. The trap-depth limit applies as well. A bundle that would take
an interrupt at depth 7 takes a machine check with MCAUSE 9 instead, the
level and IRQACT stay unchanged and the source stays pending.

Timing
~~~~~~

The inputs pass a two-flop synchronizer and a priority tree registered in
two stages. Counting cycle 0 as the cycle that begins with the rising edge
at which irq_i is first sampled high, the request is presented at C in
cycle 3. When a bundle at C can take it in that cycle, the handler's first
bundle is at C in cycle 13, provided it lies in one ITCM line. A later
bundle at C delays both by the same number of cycles.

A source whose input falls is withdrawn with the same delay. The decision
at C in cycle t uses the input as sampled at the edge that begins cycle
t-3, and an input low at that edge is not taken. Writes to IRQEN and
IRQPRIO, STATUS and ESTATUS take effect for the bundles after the CSRW,
because CSRW restarts fetch.

Boundary
~~~~~~~~

A bundle at C takes the interrupt unless one of the following holds:

- It has a machine check of its own, which is taken first. The interrupt
  stays pending.
- Its external access has started. An access starts in a cycle in which
  its bundle is at C with no cause to trap (the interrupt included) and the
  store buffer is empty, and the AXI master raises ARVALID or AWVALID two
  cycles later. From the cycle after the start, the bundle completes and
  commits (or takes its bus error) and the next bundle at C takes the
  interrupt. An access that is released but still waits for the store
  buffer has not started, and its bundle takes the interrupt.

Every other cause of the bundle (fetch access, illegal, schedule,
misaligned, access fault, TRAP) loses to the interrupt. The bundle does not
commit and runs again after RTE, when it raises its exception. The same holds for a HALT, RTE, SYNC or CSRW
bundle and for the bundle at a hardware-loop end, whose loop counters are
restored from before the bundle as for any trap. A core halted by HALT
takes no interrupt, because no bundle reaches C.

A mismatch at C is voted first. An interrupt requested during the vote is
taken at the boundary right after the voted bundle commits. EPC is then
the first uncommitted bundle, and the rest of the replay buffer is
dropped. After a generator vote the voted bundle does not commit, and the
interrupt is taken at the boundary before its replay, with EPC its own PC
(see :doc:`pairs`, Generator votes).

Run control
-----------

After reset the core is halted until fetch_enable_i is high or the debug
unit resumes it. HALT commits with its bundle, restarts fetch at the next
bundle and stops the core, which then stays halted until a debug resume or
reset. Debug halts, steps, breakpoints and watchpoints are taken at C as
described in :doc:`debug`. A debug halt takes precedence over every cause
of the bundle at C and changes no CSR.

nd_except holds the run state. The points below are fixed by the RTL where
:doc:`debug` leaves a choice:

- A debug halt also wins over a mismatch at C, so no vote starts. The
  bundle is voted when it reaches C again after resume.
- The hit bits are those of the halted bundle whatever the reason, so a
  halt request that meets a watchpoint bundle reports the watchpoint with
  its bit set.
- In the reset state a halt request wins over fetch_enable_i in the same
  cycle, and the core leaves the reset state for a request halt. RESUME or
  STEP in the same cycle as a halt request starts the core, and the request
  then halts its first bundle.
- The halt points fetch at DPC with the loop state of the last committed
  bundle, as a trap does. A DPC write or a debug CSR write while halted
  points fetch again, so RESUME and STEP only let fetch run.
- A step that ends in a trap entry halts when the handler's first bundle
  reaches C, so DPC is TVEC.
- core_halted_o also waits for the last committed bundle to leave W. After
  a HALT bundle without stores it rises in the cycle after the bundle's W
  cycle, and after a debug halt at C in the cycle after the decision.
- A ground command is applied in the cycle in which it is seen while the
  core is stopped, also while the store buffer still drains. While the core
  runs, a bundle that commits during the replay after a vote counts as
  outside the vote.

The debug CSR port of nd_commit answers one cycle after the request. A
debug write takes the CSR side effects of a committing CSRW, FAULTVEC
included, but adds no bundle flags to FLAGS and does not count in RETIRED.
A request while the core is not stopped gets an error.

Decisions at C
--------------

The commit unit hands these decisions to the pipeline in the cycle in which
the bundle is at C.

==============  ==========================================================
Signal          Meaning
==============  ==========================================================
c_commit        the bundle is valid, clean and not held, and moves to W
c_trap          the bundle takes a trap, R to C are discarded
c_ext_go        the bundle may start its external access, because it has
                no cause to trap and no vote pending
c_wb_en         per arithmetic slot, the slot writes its destination at W
                (meaningful with c_commit)
c_wb_val        the value to write: own result, or the TRF value for a
                split duplicate on a marked operator
redirect        with c_trap (to TVEC), with c_halt (to DPC), with
                c_commit of RTE (to EPC), or of SYNC, CSRW, HALT, a
                ground command or a compare that clears a mark (to the
                next bundle). While halted also with a DPC or debug CSR
                write (to DPC).
redirect_loop   loop state for fetch, both loops loaded on every redirect,
                keep_lines set when the only cause is a clear
vote_start      the bundle mismatches with neither member marked and has
                no other cause, or has a generator mismatch with neither
                copy marked, whatever its own other causes. It neither
                commits nor traps and is voted. A debug halt or
                breakpoint at the bundle still wins.
c_halt          a debug halt is taken, at C or at the boundary after a
                vote. Nothing commits and R to C are discarded.
==============  ==========================================================

c_trap does not wait for c_hold, because a trapping bundle enters no store
and starts no external access. Once c_ext_go has been given, the bundle
waits for the access to complete, and a bus error then traps it.

Interrupt request
-----------------

nd_irq sits in nd_core beside the commit unit. It presents one request to the
trap boundary and learns from the boundary when it was taken:

==========  ==============================================================
Signal      Meaning
==========  ==============================================================
irq_req     a source is above the level and interrupts are enabled, held
            as long as that stays true
irq_src     the number of that source
irq_prio    its priority
irq_ack     the boundary takes the interrupt in this cycle, as a trap with
            cause 0x09
==========  ==============================================================

The boundary at C (nd_except) uses irq_req as one more cause. The boundary
after a vote takes the same request and answers with irq_ack in the cycle in
which it traps. irq_src and irq_prio can change while irq_req stays high,
for example when a higher source arrives, and the values in the cycle of
irq_ack are the ones taken.

A debug halt request goes to the vote boundary together with irq_req, with
the cause CauseNone, and the boundary then halts instead of trapping. The
cause is taken at the commit of the voted bundle.

The commit unit hands the controller its CSR writes at commit (address and
data), RTE at commit, every trap taken and STATUS bit 1, and ORs the
controller's read data into every CSR read. The MPU region registers use the
same CSR port.
