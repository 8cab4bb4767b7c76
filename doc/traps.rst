Traps and control registers
===========================

A trap is taken at C on a bundle boundary. The core saves the PC to return to
in EPC, STATUS in ESTATUS, the cause in CAUSE and an address or code in TVAL,
sets STATUS to supervisor with interrupts disabled, increments the trap
depth, and continues at TVEC. RTE restores STATUS from ESTATUS, decrements
the trap depth and continues at EPC. Nested traps are allowed, and a handler
that re-enables interrupts saves EPC and ESTATUS first.

=====  ================  ============  ==================================
Code   Cause             EPC           TVAL
=====  ================  ============  ==================================
0x01   illegal syllable  bundle PC     first syllable bits 31:0
0x02   schedule          bundle PC     register or entry, below
0x03   misaligned        bundle PC     effective address
0x04   access fault      bundle PC     effective address
0x05   bus error         bundle PC     effective address
0x06   machine check     bundle PC     MCAUSE code
0x07   trap              fall-through  TRAP code
0x08   fetch access      bundle PC     bundle PC
=====  ================  ============  ==================================

When a bundle has several causes, the one with the lowest rank wins: machine
check, fetch access, illegal syllable, schedule violation, misaligned,
access fault, bus error, trap. Within one cause the lowest slot number
decides TVAL.

A machine check also asserts machine_check_o, which stays high until rst_ni.
A trap entry that would raise the trap depth above 7 is a machine check
(MCAUSE 9) and the trap depth stays at 7.

Control and status registers
----------------------------

CSRR and CSRW may name the CSRs below. Writing a read-only CSR, or naming an
undefined one, is an illegal syllable. In user mode only FLAGS, CYCLE,
CYCLEH and RETIRED may be accessed, and any other CSR access is illegal.

=======  ==========  ====  ==============================================
Address  Name        Mode  Contents
=======  ==========  ====  ==============================================
0x000    STATUS      RW    bit 0 supervisor, bit 1 interrupt enable,
                           bits 6:4 trap depth (read only)
0x001    EPC         RW    return PC
0x002    CAUSE       RW    cause code of the last trap
0x003    TVEC        RW    trap vector, bit 0 reads zero
0x004    TVAL        RW    address or code of the last trap
0x005    ESTATUS     RW    STATUS before the last trap
0x006    MCAUSE      RO    reason of the last machine check
0x007    FLAGS       RW    sticky flags, bit 0 saturation, bits 7:3 FP
0x008    SCRATCH     RW    free for software
0x010    LS0         RW    loop 0 start
0x011    LE0         RW    loop 0 end
0x012    LC0         RW    loop 0 count
0x013    LS1         RW    loop 1 start
0x014    LE1         RW    loop 1 end
0x015    LC1         RW    loop 1 count
0x020    FAULTVEC    RW    4 bits per arithmetic slot, slot n in bits
                           4n+3:4n, bit 0 ALU, 1 shifter, 2 MAC, 3 FMA
0x022    TRFOPEN     RO    one bit per open TRF entry
0x030    CYCLE       RO    cycle counter bits 31:0
0x031    CYCLEH      RO    cycle counter bits 63:32
0x032    RETIRED     RO    committed bundles
0x033    BANKSTALL   RO    cycles stalled on DTCM bank conflicts
0x040    ECCCOUNT    RO    corrected single-bit errors, all memories
0x0ff    HARTID      RO    zero
=======  ==========  ====  ==============================================

After reset STATUS is supervisor with interrupts disabled, TVEC is zero and
every other CSR is zero. CSRW restarts fetch at its fall-through PC, so a
write to a CSR is seen by the next bundle.

Machine-check codes in MCAUSE: 1 pair mismatch (while voting is not built),
2 both members of a pair marked, 3 uncorrectable fetch, 4 uncorrectable
register read, 5 uncorrectable accumulator read, 6 uncorrectable load,
7 address generation mismatch after the retry, 8 uncorrectable word under a
committed store, 9 trap depth overflow, 10 uncorrectable pointer read.
