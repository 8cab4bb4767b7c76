Core pipeline
=============

nd_core takes one bundle per cycle from fetch and carries it from D to W.
It holds the decoders, the issue interlock, the register and accumulator
files, the operand bypass, the B slot, the replay buffer and the stage
records, and it wires up the four arithmetic slots (nd_aslot), the commit
unit (nd_commit) and the load-store interface. The stages and the hold and
flush rules are those of :doc:`pipeline`. These notes record what a
programmer or integrator sees of the core and the points that the other
documents leave open.

Decode
------

D is the output of fetch. Each syllable is routed to the slot its slot
field names, and one decoder per slot turns it into the aop_t, lop_t or
bop_t of nd_pkg. A bundle is illegal in any of the cases below. It then
carries the illegal-syllable exception to C with TVAL set to bits 31:0 of
its first syllable in memory order, and none of its syllables reads,
writes or redirects anything.

- Two syllables name the same slot, or one names an arithmetic slot that
  the build does not have. Slot code 7 is load-store slot L2.
- The last syllable that fetch delivered has no stop bit (seven syllables
  without a stop bit).
- An opcode is not defined for its class (0x1f among the FMA opcodes), an
  FMA syllable names A3 or a rounding mode of 4 to 6.
- An immediate on an opcode outside the ALU and shifter classes, or LUI
  without one.
- A register field that is read or written names a register the build does
  not have (r8 and up in the proof build).
- A load-store field that the opcode does not use is not zero: bits 19:16,
  uns on a store or on a word or doubleword load, circ with amode 0 or 3,
  mod with amode 0 or 1, offset with amode 2 or 3, bits 26:0 of PSET and
  PGET, bit 32 of PSETI and bits 37:0 of LNOP.
- A doubleword load or store names an odd register.
- Two of L0, L1 and L2 update one pointer-file register (a post-increment
  or post-modify of the same pointer, or PSET and PSETI of the same kind
  and index).
- A BR with cond AL names a register other than r0, or cond is 7.
- Two syllables write the same register or accumulator. The member of a
  same-bundle pair that does not write back, and a split original, count as
  no write. Two writes of r0 are allowed because both are discarded.
- CSRR or CSRW names an undefined CSR, CSRW names a read-only CSR, a
  user-mode bundle accesses a CSR other than FLAGS, FRM, CYCLE, CYCLEH and
  RETIRED, or a user-mode bundle holds RTE or TRFDROP. The mode seen in D is exact because
  every mode change restarts fetch.

A bundle that fetch marks with an uncorrectable ITCM word carries a machine
check (MCAUSE 3), and one outside the ITCM carries the fetch-access
exception, both ahead of any decode cause.

D also compares the bundle's PC with the four breakpoints and keeps the
matches (break_hit) in the stage record, so the commit unit finds them at C
and a replayed bundle matches again. A bundle with an exception keeps its
matches as well.

EXTR reads its shift amount from the src2 field, so decode does not treat
that field as a register. Accumulating MAC-class opcodes and ACCW read the
accumulator named in dst unless CtlZero is set, and ACCR, ACCRH and EXTR read
the one named in src1. An ACCW with CtlZero can therefore reload an
accumulator whose stored word is uncorrectable. The B-slot decoder fills offset, csr and the loop fields from the
syllable whatever the opcode, so the commit unit finds the TRAP code in
offset[15:0] and the TRFDROP depth in offset[2:0].

Pairs and errOpc
----------------

D finds the same-bundle pairs of :doc:`pairs` and looks up errOpc from the
slot's fault vector and the opcode's operator class. It then picks the
member that writes the destination (wb_owner), which is also the only member
that drives the bypass.

=============================  ============================================
Case                           Writes the destination and drives the bypass
=============================  ============================================
same-bundle pair               the duplicate, or the original when only the
                               duplicate is marked
split original                 neither (it writes the TRF only)
split duplicate                the duplicate
split duplicate, marked        the duplicate at W only, with the TRF value
=============================  ============================================

Interlock
---------

D holds a bundle until every register and accumulator it reads will be in
the bypass when it reaches E1. We check this per stage rather than with
counters. A producer in stage S (R = 1, E1 = 2, E2 = 3, E3 = 4) blocks a
consumer in D when its latency is greater than S. Holds only ever insert
bubbles between two bundles, so a bundle that may issue stays safe however
long it waits afterwards. The latencies are those of :doc:`pipeline`.

- A B-slot read (BR, JR, CALLR, LOOP by register, CSRW) waits while any
  producer of its register is in R to E3. It then issues five bundles behind
  the producer and takes the value from W, after the producer has
  committed.
- CMULQ, MAC32 and MUL32 keep both MAC lanes for a second cycle. A MAC-class
  syllable for the same slot waits while one of them is in R.
- r0 never blocks.
- D also holds when the replay buffer is full, when the commit unit has
  stopped the core (run low) and while a hold at E1 or C is on.

Register files
--------------

Both files are flops with SECDED per word. A word is corrected on every
read in R, so the bypass mux is the only logic between the operand register
and the slot at E1. Reset clears every word to zero, which is a valid
codeword, so a register that was never written reads zero without an error.

=====================  ==========================  ==========================
File                   Read ports                  Write ports (at W)
=====================  ==========================  ==========================
registers (64 x 32)    3 per arithmetic slot, a    1 per arithmetic slot, a
                       pair per load-store slot,   pair per load-store slot,
                       1 for B                     1 for B
accumulators (8 x 40)  1 per arithmetic slot       1 per arithmetic slot
=====================  ==========================  ==========================

A read of a register that W writes in the same cycle returns the written
value (write-through) and skips the check. r0 reads zero. The error flags of
each word read in R travel with the operand to E1, and an operand that E1
takes from the bypass drops them, because its stored word is not used. An
uncorrectable operand that E1 does use raises a machine check on its bundle,
with MCAUSE 4 for a register and MCAUSE 5 for an accumulator, and TVAL holds
the MCAUSE code.

A single-bit error is corrected in the read path, and the stored word is
then repaired in the style of the TCM scrubber:

- Every corrected operand that a live bundle in E1 takes from a file marks
  its register or accumulator for a re-check. The marks of one cycle are
  collected in a pending mask per file, so no report is lost.
- Each file re-checks one marked word per cycle, the lowest index first. It
  reads the word again, and when it still holds a single-bit error it writes
  the corrected word back with fresh check bits. This is the cycle after E1
  unless several words wait.
- A W-stage write to the same word in that cycle wins, and the write-back is
  dropped. The error is still counted, because it was found.
- A word that the re-check finds clean (already written back, or replaced
  by W) is neither written nor counted. A word with a double-bit error is
  left for the next reader, which raises the machine check.

ECCCOUNT counts each corrected word once, when the re-check finds its error.
Every further read of the word before the write-back is corrected and marked
again, but the re-check then finds it clean. The two files give at most two
corrections per cycle. They queue and are counted one per cycle, so
ECCCOUNT shows a correction two cycles after its re-check at the earliest.
A CSRR of ECCCOUNT in the bundle that took the operand or in any later one
therefore sees the count, and a CSRR in an older bundle can see it too. Words read by a bundle in E1 that is
discarded later are repaired and counted as well. A bad word that is never
used at E1 (replaced by the bypass, not read, or written first) is neither
repaired nor counted.

For error injection the testbench can flip bits in the stored words. Both
paths are given from nd_top, and word N holds rN or aN.

=============================================  ============================
Storage                                        Word layout
=============================================  ============================
u_core.u_operands.u_regfile.words_q[N]         data 31:0, check 38:32
u_core.u_operands.u_accfile.words_q[N]         data 39:0, check 46:40
=============================================  ============================

The check bits are those of nd_secded_enc (Hamming bits, overall parity in
the top bit). In the proof build the widths shrink with Xlen.

Debug access
------------

nd_dbg_state serves the state requests of the debug interface
(:doc:`debug`, Core state while halted). It takes a request in its first cycle and raises
state_done from a register in the next. A request while the core is not
halted, or one that names no register, gets state_err and changes nothing.

================  ==========================================================
Space             Path
================  ==========================================================
DbgReg            B-slot read port and B write port of the register file
DbgAccLow,        A0 read and write ports of the accumulator file
DbgAccHigh
DbgPtr            pointer file in nd_mem, over dbg_ptr_* of nd_lsu_if
DbgCsr            commit unit, over dbg_csr_* of nd_commit_if
================  ==========================================================

A halted core has no bundle in R or W, so the borrowed ports are free. The
read flags of a debug read are kept out of the operand path, so a corrected
word is neither written back nor counted in ECCCOUNT. A write stores fresh
check bits. A write of one part of an accumulator reads the word, merges the
new part and writes it in the following cycle, because a write in the same
cycle would loop through the file's write-through. When the other part has
two bad bits the write is refused with state_err.

Soft reset
----------

The pipeline registers, the replay buffer, the register and accumulator
files, the arithmetic slots, the interrupt controller, the MPU regions and
nd_dbg_state reset on core_rst_ni, which is low while rst_ni is low and
during a soft reset. The files then read zero as after rst_ni. The commit
unit divides its own state between the two resets and keeps the fault state
of the vote unit on rst_ni.

Bypass
------

The E1 operands come from the register read in R, replaced by the youngest
matching result among E2, E3, E4, C and W. Decode keeps two writes of one
register out of a bundle, so at most one source per stage matches. Arithmetic
results are offered from E2 on, loads and PGET from E4 on, and B-slot writes
from W only. The immediate is substituted for src2 in R, before the operand
register.

To keep the compare out of E1, the matches against E2 to C are found in R,
against the bundles one stage further back (E1 to E4), and registered as a
one-hot select with the operand. The W write ports are matched a cycle
ahead as well. The writes of the bundle in C, which commits into W at the
next edge, are compared both with the operands read in R and with those
already in E1, and the E1 hold only picks one of the two registered
selects. A bound checker (nd_operands_checker) asserts that this select
equals a compare at E1 for every live bundle. Accumulator operands are
compared at E1 against every source.

While E1 is held, the operands take their own bypassed value every cycle,
and the registered select follows its producer when E2 to C move on. A
producer that leaves W during the hold is then no longer needed in the
bypass. The read-error flags of an operand are cleared at every held edge
at which the bypass replaces it, so the flags of the word read in R are
gone before the select falls back to the operand's own register. A bad
word that was overwritten therefore raises no machine check however long
the hold lasts (top-ecc_hold).

The E1 hold is decided late in the cycle, so it selects no operand register
input. Each operand has two registers that load every cycle, one with the
value read in R and one with the bypassed value at E1, and so have the early
and W selects and the accumulator operands. A registered copy of the load,
one per operand, picks the pair at E1. The R and E1 records are built the
same way (see Timing).

A load through the AXI master has no data at E4 (the load-store unit keeps
rdy_e4 low for it). When the youngest producer of an E1 operand is such a
load, the core holds E1 itself and E2 takes a bubble. The load then waits at
C for its response, and the consumer leaves E1 in the cycle in which the load
commits, taking the data from C. This is the only hold at E1 that the core
raises, and the load-store unit sees it through en_e1.

B slot
------

Branches and loop setup resolve at E1. The resolved next PC is compared
with the PC that fetch followed (pred_npc), and a mismatch restarts fetch at
the resolved PC and discards D and R. LOOP always restarts fetch at its
fall-through PC and hands fetch the new bounds together with the bundle's
loop counters, the new count in place. A count of zero, from the syllable
or from rs[15:0], is stored as one. CALL and CALLR write the fall-through
PC, and CSRR writes the value the commit unit reads at C. Every committed
BR, JR, CALL and CALLR trains the BTB at W with its PC, its target and
whether it was taken. A bundle without a branch still redirects fetch when
fetch followed a predicted target, which removes a stale BTB hit.

Stage control
-------------

The stage enables follow the three holds. en_e2, en_e3, en_e4 and en_c are
high whenever C is not held, also while E1 is held, and in that case the
core marks the bundle that enters E2 as a bubble. en_e1 is high exactly when
the bundle in E1 moves on and E1 takes the one in R. The
arithmetic slots get e1_valid high only in the cycle in which their syllable
leaves E1 for E2, so a syllable held in E1 is seen once. A trap at C
discards the bundle at C even while the load-store unit holds C.

Replay buffer
-------------

The replay buffer has eight entries. Each keeps the raw syllables, the
syllable count, the PC, the loop counters after the bundle and the
predicted next PC (435 bits, 3,480 in all). An entry is written when its
bundle issues and freed when it commits.

A redirect at E1 (a mispredict or a LOOP) drops every entry younger than
the branch. Both pointers move to the entry after the branch, found as the
read pointer, less one when R holds a bundle, so no entry waits afterwards.
Outside replay this removes the bundle in R. In replay a branch that the vote discarded before it resolved
has at most one entry behind it, the bundle in R, because the branch sat
in E1, R or D at the vote and a held E1 stops issue.

Every redirect or trap from C empties the buffer. These include a debug
halt (breakpoint, watchpoint, step or request, also at the boundary after a
vote) and the machine check of a vote without a majority, so RESUME or the
handler starts with nothing left to replay. nd_replay_checker asserts that
no entry waits in the cycle after a redirect at E1 or C.

D reads the entry at the read pointer from a window of two registers, so the
eight-way read mux stays out of decode and the interlock. Every cycle the
window's head reloads the entry at the read pointer and the other register
the entry after it, and a replay only flips the head. The rewind to the
bundle after C moves the read pointer without a replay, which leaves the
window a cycle behind. It happens only while the vote runs, several cycles
before D reads. D takes its bundle from the buffer whenever an entry waits
for its replay, which is only while the vote freezes fetch, and the empty
flag that decides this is kept in its own flop. nd_replay_checker asserts
the flag against the pointers and the window against the entry on every
replay.

Commit trace
------------

The trace follows :doc:`pipeline` (Commit trace). A bundle appears in the
cycle in which it is at W. A trap appears one cycle after the commit unit
took it, in the W slot its bundle would have used, so a trace cycle never
holds both a commit and a trap. fault_event_o is driven low because voting
is not built.

Timing
------

The known long paths of the core are the operand path and the holds. SECDED
correction stays in R, and the W-stage matches are found a cycle ahead, so
only the one-hot data mux of the bypass is left in front of the slots at
E1. The slots steer their lane operands by the registered E1 valid, so the
load-store unit's late E1 stall only decides what E2 takes.

The E1 hold settles after the load-store unit's bank and address checks,
too late to select the input of the R and E1 records and the operand
registers, some 2,700 flops. The core therefore loads three records every
cycle, the bundle from D, the last R record and the last E1 record, and
registered copies of the hold pick R and E1 from them. Each copy selects a
group of 64 bits, and the keep attribute stops synthesis from merging the
copies. The operand path does the same per operand (see Bypass). The
hold still selects the read-error flags of the operands (two per operand),
the valid bits and the load-store unit's E1 registers.

The issue decision in D only moves the head of fetch's bundle queue and the
replay pointers. D reads fetch's queue or the replay window, both registers,
chosen by the replay buffer's registered empty flag. The figures of the last
run are in :doc:`synthesis`.

Verification
------------

The smoke test in dv/unit/core (tb_core) runs on nd_top with every unit's
checker bound. It loads hand-assembled programs into the ITCM through the AXI
slave, runs each to HALT under a cycle watchdog and compares the register and
accumulator writes of the commit trace with values worked out by hand from
:doc:`isa` and :doc:`arith`. The pipeline checker (nd_core_checker, bound
with nd_core_bind) asserts in-order commit against the resolved next PC, the
replay buffer count and oldest entry, the effect of every hold and flush,
and that each operand taken at E1 comes from a producer whose result is
final. Every program also checks the number of committed bundles.

=====================  =====================================================
Program                What it exercises
=====================  =====================================================
alu_pairs              same-bundle pairs, E2 bypass, a read of the old value
                       in the bundle that writes it
branch_loop            countdown with BR, B-slot read held until W
call_return            CALL link, JR back
hw_loop                LOOP with a one-bundle body
mac_interlock          MUL, ACCW, MAC and ACCR latencies, accumulator bypass
long_mul               MAC32 latency and the two-pass hold on the slot
split_pair             in-place split pair written once at the duplicate's W
bypass_depth           every bypass distance, youngest writer wins
load_store             word, byte, halfword and doubleword loads and stores,
                       post-increment, PGET, load-use interlock
btb_loop               twelve trips, so the BTB predicts and misses at exit
bank_conflict          two loads to one DTCM bank, E1 held by the
                       load-store unit, consumers behind it
b_results              CSRW and CSRR through SCRATCH, CALL link consumed
                       after the redirect
reg_ecc                an uncorrectable register read traps with MCAUSE 4,
                       a correctable one is counted once in ECCCOUNT
external               loads and stores through the AXI master with
                       consumers right behind the loads
ecc_bypass             bad register and accumulator words that are replaced
                       or not read raise nothing, a corrected read is counted
                       before the next bundle's CSRR
ecc_writeback          corrected register and accumulator words are written
                       back and counted once, with several in one bundle and
                       both files correcting in one cycle
random_pairs_N         40 bundles of one or two random pairs (ADD, SUB, XOR,
                       AND, OR with registers or immediates, MUL) over eight
                       registers, seeds 11 to 13, against a sequential
                       evaluation in the testbench
illegal_opcode         undefined opcode traps with TVAL, EPC and CAUSE seen
                       by the handler, nothing of the bundle committed
illegal_two_writers    two pairs writing one register, as above
illegal_csr            CSRR of an undefined CSR, as above
state_access           debug reads of every register, accumulator part and a
                       few pointers after HALT against the commit trace,
                       writes and read-back, R0, refused indices, corrected
                       and double errors, refused accumulator part write
state_running          debug writes while a loop runs get state_err and
                       leave the register and pointer unchanged
debug_step             a halt request held from reset keeps the core before
                       its first bundle, then every bundle of a countdown
                       is stepped, one commit and one debug entry a step
debug_break            a breakpoint on a loop body halts each trip and
                       RESUME runs past it
debug_vote             a halt requested during a vote is taken after the
                       voted bundle, whose entry comes one cycle earlier
debug_ground           a ground command while running lands with exactly
                       one bundle, and a clear while halted in one cycle
debug_random_N         random halt requests, steps and two breakpoints over
                       a random pair program (seeds 21 to 23), whose
                       registers must end as in a free run, one commit a
                       step
=====================  =====================================================

It prints the number of passed and failed checks and exits with an error on
any failure. It does not yet cover interrupts, an uncorrectable accumulator
read or a trap while the load-store unit holds C.

The debug_* programs and the state-access tests force the signals of
nd_debug_if in nd_top instead of writing the APB registers. tb_core does
not reach watchpoints, the CSR space of the debug bus or the soft reset.
dv/unit/commit (tb_commit) covers the run control, both hit kinds, the
debug CSR port and the soft reset of the commit unit at its interface.

tb_core_regfile (make unit-core_regfile) drives nd_regfile alone. It checks
that a marked word with a single-bit error is written back and counted
once, that a clean or already repaired word is neither written nor counted,
that two marks in one cycle give two write-backs and two counts, that a W
write in the write-back cycle wins and the error is still counted, and that
a double-bit error is left as it is. The accumulator file shares the logic
but has no test of its own.
