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
=====  ================  ============  ==================================

When a bundle has several causes, the one with the lowest rank wins: machine
check, fetch access, illegal syllable, schedule violation, misaligned,
access fault, bus error, trap. Within one cause an exception found before C
wins, then the lowest slot number decides TVAL.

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
syllable. In user mode only FLAGS, CYCLE, CYCLEH and RETIRED may be
accessed, and any other CSR access is illegal. Decode raises all of these,
because the mode seen at D is always current: every mode change restarts
fetch.

Control and status registers
----------------------------

=======  ==========  ====  ==============================================
Address  Name        Mode  Contents
=======  ==========  ====  ==============================================
0x000    STATUS      RW    bit 0 supervisor, bit 1 interrupt enable,
                           bits 6:4 trap depth (read only)
0x001    EPC         RW    return PC, bit 0 reads zero
0x002    CAUSE       RW    cause code of the last trap, bits 7:0
0x003    TVEC        RW    trap vector, bit 0 reads zero
0x004    TVAL        RW    address or code of the last trap
0x005    ESTATUS     RW    STATUS before the last trap, bits 6:4 and 1:0
0x006    MCAUSE      RO    reason of the last machine check
0x007    FLAGS       RW    sticky flags, bit 0 saturation, bits 7:3 FP
0x008    SCRATCH     RW    free for software
0x010    LS0         RW    loop 0 start
0x011    LE0         RW    loop 0 end
0x012    LC0         RW    loop 0 count, bits 15:0
0x013    LS1         RW    loop 1 start
0x014    LE1         RW    loop 1 end
0x015    LC1         RW    loop 1 count, bits 15:0
0x020    FAULTVEC    RW    marks, 4 bits per arithmetic slot, slot n in
                           bits 4n+3:4n, bit 0 ALU, 1 shifter, 2 MAC,
                           3 FMA
0x021    FAULTPERM   RO    permanent marks, same layout
0x022    TRFOPEN     RO    one bit per open TRF entry
0x023    VOTECFG     RW    bits 7:0 bucket weight, 15:8 threshold,
                           23:16 clear run length
0x024    LEAKPERIOD  RW    bits 15:0 cycles per leak unit, 0 no leak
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
- FAULTVEC, FAULTPERM, the buckets, VOTECFG and LEAKPERIOD are held in
  triplicated flops. A FAULTVEC write is a ground command: a 1 sets a
  permanent mark, a 0 clears the mark with its permanence, bucket and
  clear run. It takes effect for the bundles fetched after the restart.
  Voting, buckets and the fault log are described in pairs.rst.
- BUCKETn and FAULTCOUNTn_c are defined for n from 0 to 3 in both builds,
  and read zero for a slot the build lacks.
- CYCLE counts every clock cycle after reset. ECCCOUNT adds up to three
  corrections per cycle (fetch, load-store, core register files).
- The interrupt-enable bit has no effect until the interrupt controller is
  built.

Machine-check codes in MCAUSE: 1 pair mismatch with no healthy third slot
whose two re-executions disagree, 2 both members of a pair marked, 3 uncorrectable fetch, 4 uncorrectable
register read, 5 uncorrectable accumulator read, 6 uncorrectable load,
7 address generation mismatch after the retry, 8 uncorrectable word under a
committed store, 9 trap depth overflow, 10 uncorrectable pointer read, 11 no majority (the
third execution equals neither member).

Run control
-----------

After reset the core is halted until fetch_enable_i is high. HALT commits
with its bundle, restarts fetch at the next bundle and stops the core, which
then stays halted until reset. Resume over APB comes with the debug unit.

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
redirect        with c_trap (to TVEC), or with c_commit of RTE (to EPC),
                SYNC, CSRW or HALT (to the next bundle)
redirect_loop   loop state for fetch, both loops loaded on every redirect
vote_start      the bundle mismatches with neither member marked and has
                no other cause. It neither commits nor traps and is voted.
==============  ==========================================================

c_trap does not wait for c_hold, because a trapping bundle enters no store
and starts no external access. Once c_ext_go has been given, the bundle
waits for the access to complete, and a bus error then traps it.
