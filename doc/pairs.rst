Pair checking
=============

Every arithmetic operation is written twice by the programmer or compiler:
an original (mod = 0) and a duplicate (mod = 1) on a different arithmetic
slot. Both syllables have the same opcode, destination, sources, immediate
and ctl, and the same RefReg. Each names the other's slot in RefFU. Loads,
stores and B-slot syllables are not paired.

The scheme follows *Reduced Triple Modular Redundancy for Built-In
Self-Repair in VLIW Processors*, sections 3 and 4, with the gaps closed as
described here. The commit unit (nd_commit) makes every decision below at C.

Same-bundle pairs
-----------------

An original whose bundle holds, on slot RefFU, a duplicate with the same
opcode and RefReg whose RefFU names the original's slot forms a same-bundle
pair. The two results, with their status flags, are compared at C. The
destination is written once, at W, by the duplicate, or by the original when
the duplicate's operator is marked. A same-bundle pair never reads or writes
the temporary register file (TRF), and its RefReg is not checked against the
TRF state. Consumers in later bundles see the result through the bypass
exactly as for an unpaired operation.

Split pairs
-----------

An original without such a partner is the first half of a split pair. When
it commits it writes only TRF[RefReg]: the value, the flags, its slot, its
operator class, a fault bit (set when its own operator is marked) and the
current trap depth. It does not write its destination. Instead it sets the
destination's unchecked bit, tagged with the trap depth and the TRF entry.
No bit is kept for r0. Because the destination keeps its old value, an
in-place operation such as ADD r5, r5, r1 reads the same r5 in both halves.

The duplicate, in a later bundle, compares its result with TRF[RefReg] at C.
When it commits it writes the destination, frees the entry and clears the
unchecked bit. The value it writes is its own result, or the TRF value when
its own operator is marked.

A split duplicate and a split original of the next pair may name the same
entry and destination in one bundle. The duplicate compares against the old
entry, and the entry and the unchecked bit then belong to the new original.
The two syllables must sit on slots that do not name each other in RefFU,
or they form a same-bundle pair instead.

Marked operators
----------------

Each arithmetic slot has a fault vector with one bit per operator class
(ALU, shifter, MAC, FMA), in CSR FAULTVEC. A syllable whose slot is marked
for its class carries errOpc from D onwards. errOpc steers which member
drives the bypass and the write-back, so a marked operator's result never
reaches a consumer:

- Same-bundle pair, one member marked: the other member's result is used.
- Split pair, original marked: the TRF entry gets the fault bit and the
  duplicate's own result is written. Its compare result is ignored.
- Split pair, duplicate marked: the compare result is ignored and the TRF
  value is written. The bypass gives the original's value in place of the
  duplicate's result, at the stages where the duplicate's own result would
  be forwarded, so consumers issue as early as in the fault-free run.
- Both members marked: machine check (MCAUSE 2) at the bundle of the
  duplicate, and the bundle does not commit.

The sticky FLAGS register collects the flags that go with the written value.

For the bypass of a marked split duplicate we use the fact that the
original is older, so from E2 on it stands a fixed number of stages ahead
of its duplicate. When the duplicate leaves E1, nd_dup_fwd finds the
original in E2 to C (the nearest split original on slot RefFU with the
same RefReg) and keeps the distance with the duplicate. While the original
is in flight, its own stage register gives the value. Once it has left C,
or when it committed before, the value (from res_c or the TRF) travels
with the duplicate to C. This costs a 3-bit distance and one
accumulator-wide value per slot and stage: 4 * 43 * 4 = 688 flops in the
full build.

A mismatch with neither member marked is voted (see below). The compare of
a pair with exactly one member marked also feeds the clear run of the marked
operator.

Voting and recovery
-------------------

A mismatch at C in bundle k with neither member marked starts a vote. The
voting unit (nd_vote in the commit unit) runs a third execution of every
mismatching pair, commits k with the majority, marks the operator that was
outvoted and then replays the younger bundles. The pair is named by its
duplicate, because only a duplicate compares. Its original sits on slot
RefFU, in the same bundle or, for a split pair, in the TRF entry.

Cycle by cycle, for one mismatching pair (cycle 0 is the mismatch at C):

=====  ==================================================================
Cycle  Work
=====  ==================================================================
0      k is held at C and does not commit. The unit records which pairs
       mismatch and picks a third slot for each. Fetch and D stop.
1      R to E4 are discarded. The duplicate's syllable and its held
       operands are loaded into the vote issue register.
2      the third slot executes the syllable at E1
3-5    E2, E3, E4 of the third slot
6      vote: the third result is compared with both members. Marks,
       buckets, the fault counter and the fault-log record are written at
       the end of the cycle.
7      fault_event_o is high. k commits with the majority, and the first
       discarded bundle issues again from D.
=====  ==================================================================

Further pairs of k follow back to back, one pair per cycle in ascending
order of the duplicate's slot, and each is voted five cycles after its
issue. A pair that follows a two-pass third execution (MAC32, MUL32,
CMULQ) issues one cycle later, because the lanes of its slot may still be
busy. k commits in the cycle after the last vote. With one pair, bundle k+1
reaches C in cycle 13 and commits 12 cycles later than in the fault-free
run. Every further pair adds one cycle and every two-pass gap another, so
four pairs cost at most 18 cycles by this count. The recovery target is 24
cycles. make vote-delay measured 10 cycles with one mismatching pair, 11
with two and 13 with four, below the count, which is taken as a bound.

During the vote the slots' E2 to E4 registers advance every cycle, while
their C registers and the pipeline records keep bundle k. The third result
is taken from the input of the C register of its slot.

Third slot
~~~~~~~~~~

The third slot is the lowest-numbered arithmetic slot that is neither
member, has the operator class (the FMA only on A0 to A2) and is not marked
for that class in the fault vector of cycle 0. The third execution gets the
duplicate's decoded syllable and the duplicate's source operands as they
were read at E1 (registers, accumulator, immediate). It never reads the
register or accumulator file again.

When no such slot exists, both members execute again on their own slots,
in the same cycle, with the duplicate's held operands.

Operand hold
~~~~~~~~~~~~

Each arithmetic slot has an operand pipeline (nd_ophold) beside it that
copies the E1 operands of its syllable and moves them with the stage
records from E2 to C. It keeps src1, src2 (with the immediate already
substituted) and one accumulator-wide word that holds the accumulator for
the MAC class and src3 otherwise. That is 2 * Xlen + AccW bits a stage,
four stages and one set per slot: 4 * 104 * 4 = 1,664 flops in the full
build and 4 * 32 * 3 = 384 in the proof build. The vote issue register
adds one syllable and one operand set.

Outcomes
~~~~~~~~

Results are compared with their flags. The value written is the majority
value with its flags, and it goes to the destination or accumulator, the
TRF entry is freed, the unchecked bit is cleared and FLAGS collects the
majority flags, as for a pair that agreed. The duplicate writes, also when
the vote marks its own operator, because k was decoded with neither member
marked.

========================================  ==============  ================
Case                                      Outcome         Effect
========================================  ==============  ================
third equals one member                   VoteMarked or   the other member's
                                          VotePermanent   operator is marked,
                                                          k commits
third equals neither member               VoteMcheck      machine check,
                                                          MCAUSE 11
no third slot, re-executions agree        VoteTransient   no mark, k commits
                                                          the re-executed
                                                          value
no third slot, re-executions differ       VoteMcheck      machine check,
                                                          MCAUSE 1
========================================  ==============  ================

A mark charges the operator's bucket, increments its FAULTCOUNT and is
permanent (VotePermanent) when the bucket is then above the threshold.
Every outcome writes one fault-log record, and fault_event_o is high for
one cycle in the cycle after each record is written. Several pairs of one
bundle give their records and pulses in consecutive cycles.

Every pair of k is voted and recorded, even after one of them has failed.
Marks of the pairs with a majority stay. When a pair fails, k takes a
machine check with the MCAUSE of the failing pair with the lowest
duplicate slot, and nothing of k commits.

Other events in the bundle
~~~~~~~~~~~~~~~~~~~~~~~~~~

Any other cause of k outranks the vote: an exception found before C, a
schedule violation, a load-store exception, both members of another pair
marked, TRAP, and an imprecise machine check that is waiting. The trap is
taken and nothing is voted.

An external access of k is released only in the cycle after the last vote
and goes out once. k then waits for it at C as usual. A B-slot redirect of
k (taken branch, RTE, SYNC, CSRW, HALT) is carried out when k commits.

An interrupt is not taken while k is voted, and a mismatch at C wins over an
interrupt request in the same cycle. A trap request (trap_req with its
cause, driven by the interrupt controller's irq_req) that is high in the
cycle in which k commits is taken in the cycle after, with EPC the resolved
next PC of k, and nothing is replayed. A request that was withdrawn before
that cycle is not taken. A source withdrawn in the one cycle between the
commit of k and the boundary is still taken, because the decision is made
at the commit. An imprecise machine check that arrives during the vote
waits for the next bundle at C.

Replay
~~~~~~

The replay buffer keeps every issued bundle that has not committed: its
syllables, PC, sequential and predicted next PC, the fetch-side loop
snapshot and the fetch error bits. After k commits, the discarded bundles
issue again from the buffer through D in program order, one a cycle as the
interlock allows. They look errOpc up in the updated fault vector. Fetch
keeps its own bundle at D frozen and resumes once the buffer is drained.

A replayed bundle resolves its branch against the predicted next PC kept
in its entry. A mispredict in replay redirects fetch, which drops the
frozen bundle, and drops the replay entries younger than the branch. Loop
counters come from the kept snapshot, so an iteration is not counted
twice. The BTB is trained at W, so a branch trains it once.

A mismatch in a replayed bundle starts a new vote in the same way. The
replay then restarts after that bundle.

Buckets and marks
~~~~~~~~~~~~~~~~~

Every operator (slot and class) has an 8-bit saturating bucket, a mark, a
permanence bit and a clear-run counter, all in triplicated flops.

- A VoteMarked charge adds the weight (VOTECFG bits 7:0). When the bucket
  is then above the threshold (bits 15:8) the mark becomes permanent.
- Every LEAKPERIOD cycles every nonzero bucket drops by one. A leak and a
  charge in the same cycle both apply, the leak first. A LEAKPERIOD of 0
  stops the leak.
- The leak counter starts at zero with rst_ni and counts every cycle. The
  leak happens in the cycle in which the counter has reached LEAKPERIOD - 1
  or more, and the counter then starts again at zero. A LEAKPERIOD write
  does not restart the counter, so a shorter period that the counter has
  already passed leaks in the next cycle.
- With the reset values (weight 8, threshold 12, period 1024) a second vote
  against one operator within four leak periods makes its mark permanent.

A compare of a pair with exactly one member marked counts for the marked
operator when its bundle commits. An agreeing compare adds one to the clear
run, a disagreeing one restarts it at zero. When the run reaches the clear
run length (VOTECFG bits 23:16) a mark that is not permanent is cleared and
the run restarts. A length of 0 never clears. An operator counts at most
once per bundle, and a disagreement in any of its compares of the bundle
wins. A permanent mark is only cleared by a FAULTVEC write.

A FAULTVEC write is a ground command: a 1 sets the mark and its permanence,
a 0 clears the mark, its permanence, its bucket and its clear run. It takes
effect for the bundles fetched after the restart. A FAULTVEC write wins
over a clear in the same bundle.

The fault vector changes only at a vote, a FAULTVEC write, a ground command
of the debug unit (see :doc:`debug`) or a clear.

Fault log
~~~~~~~~~

The fault log is a ring of 16 records. A record is written at index
(newest + 1) mod 16. After reset the newest index is 15, so the first
record lands at index 0. FLOGSEL selects the record that FLOGWORD0 to 7
read, and a record that was never written reads zero. Records, counters
and buckets keep their values across the trap of a machine check. Only
rst_ni clears them.

====  ========  ========================================================
Word  Bits      Contents
====  ========  ========================================================
0     31:0      CYCLE in the vote cycle
1     31:0      PC of bundle k
2     2:0       marked slot, 7 if none
2     5:4       operator class
2     9:8       outcome (vote_outcome_e)
2     14:12     original's slot
2     18:16     duplicate's slot
2     22:20     third slot, 7 when both members re-executed
3     31:0      original's value bits 31:0
4     31:0      duplicate's value bits 31:0
5     31:0      third value bits 31:0 (the duplicate's re-execution when
                both re-executed)
6     7:0       guard bits 39:32 of the original's value
6     15:8      guard bits 39:32 of the duplicate's value
6     23:16     guard bits 39:32 of the third value
7     7:0       flags of the original
7     15:8      flags of the duplicate
7     23:16     flags of the third
====  ========  ========================================================

The original's value is the partner's result of a same-bundle pair and the
TRF value of a split pair. In the proof build a value has 8 bits and the
guard bits are its bits 15:8. Unlisted bits read zero.

FLOGSTAT counts records since its last write (saturating at 255) and sets
its overflow bit once more than 16 were written. Any write to FLOGSTAT
clears count and overflow, and the records stay.

Schedule violations
-------------------

The hardware enforces that an operation and its duplicate both execute
before any consumer reads the result. Each of the following raises the
schedule-violation exception at the offending bundle, which does not commit.

#. A syllable reads or writes a register or accumulator whose unchecked bit
   is set at the current trap depth, unless it is the split duplicate that
   closes that bit (mod = 1, not in a same-bundle pair, with the RefReg that
   opened the bit).
#. A split original names a TRF entry that is live at any depth, or the
   same entry as a split original in a lower slot of its bundle, or a
   destination that is unchecked at any depth. An entry or a destination
   that a split duplicate of the same bundle closes counts as free.
#. A split duplicate names a free TRF entry, an entry opened at another trap
   depth, an entry whose writer slot is not its RefFU or whose operator
   class is not its own, or the same entry as a split duplicate in a lower
   slot of its bundle.
#. An arithmetic syllable's RefFU names its own slot, a slot the build does
   not have, or a slot without the syllable's operator (the FMA on A3).
#. RTE is executed while a pair of the current trap depth would stay open
   after its bundle.

Reads and writes count for all syllables of the bundle, loads and B-slot
syllables included. A doubleword load or store accesses reg and reg + 1. The
state is checked at C against the committed state plus the bundle at W,
which is exact because commit is in order. The commit unit updates the TRF
and the unchecked bits on the edge that moves a bundle from C to W, so the
check needs no bypass. The hardware does not check that the sources of a
split pair are unchanged between its two halves. That is a rule of the
programming model, and a violation of it shows up as a mismatch.

TVAL names the first violation of the lowest slot (A0 to A3, L0, L1, B).
Within a syllable the register accesses come first, in the order src1,
src2, src3, accumulator read, destination (L slots: reg, then reg + 1; B
slot: rs, then rd), and then the pair fields. A split original does not
write its destination, so its destination is checked under rule 2 and
reported with the pair fields.

=========================================  ==============================
Violation                                  TVAL
=========================================  ==============================
register rN                                N
accumulator aN                             0x100 + N
pair fields of a syllable (rules 2 to 4)   0x200 + RefReg
RTE with a pair open (rule 5)              0x200 + lowest open entry of
                                           the current depth
=========================================  ==============================

Traps with open pairs
---------------------

Traps are taken at any bundle boundary. Open pairs of the interrupted code
stay in the TRF with their trap depth and unchecked bits and complete after
RTE. A handler reads the register file freely, because the register file
only holds checked values, and its own writes to a register that is
unchecked at a lower depth are not violations.

Handlers use same-bundle pairs only. RefReg is fixed in the code, so a
handler cannot know which entries the interrupted code holds, and rule 2
traps a split original on an entry or a destination of a lower depth.

TRFDROP d frees the TRF entries and clears the unchecked bits opened at
depth d, for handlers that do not return. It is a supervisor operation and
is an illegal syllable in user mode. An entry opened by a split original in
the TRFDROP bundle itself is kept.

Proof build assumptions
-----------------------

The fault miter on the proof build (see :doc:`testplan`, Fault miter)
checks the scheme on programs as the scheme's compiler emits them. The
scheme depends on these rules, so we state them here as the assumptions of
that proof:

- Every arithmetic syllable has its partner in its own bundle. The
  original (mod = 0) and the duplicate (mod = 1) sit on two different
  arithmetic slots that name each other in RefFU, and they agree in every
  other field: opcode, destination, sources, immediate bit, immediate or
  ctl, and RefReg. Split pairs are not part of the proof.
- A bundle holds at most one syllable a slot, and only its last syllable
  carries the stop bit.
- The program does not write FAULTVEC, because a ground command from the
  program can retire the healthy member of a pair, and the scheme then
  cannot see a fault on the other member (see Marked operators).
- The program does not read the fault state (FAULTVEC, FAULTPERM, the
  buckets, the fault log and the fault counters) or the cycle and event
  counters. Their values after a vote differ from those of a fault-free run
  by design, and a program that branches on them is not expected to write
  the same values.

The proof narrows the control registers further than these rules, to the
registers from STATUS to FRM, TRFOPEN, VOTECFG, LEAKPERIOD and HARTID, and
leaves out LOOP. Those limits belong to the proof's cuts and are listed
with it.
