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
  value is written. Consumers of that destination wait until the duplicate
  reaches W, so such a pair costs extra cycles.
- Both members marked: machine check (MCAUSE 2) at the bundle of the
  duplicate, and the bundle does not commit.

The sticky FLAGS register collects the flags that go with the written value.

A mismatch with neither member marked raises a machine check (MCAUSE 1) at
the duplicate's bundle while voting is not built. The bundle does not commit
and nothing younger commits. Several mismatching pairs in one bundle give the
same single machine check.

The voting unit, once built, must keep two rules that the plan left open.
Every mismatching pair of a bundle is voted, one third execution per pair in
consecutive cycles, before the bundle commits. A branch replayed after a
vote is checked against the predicted next PC that its replay entry keeps,
not against a new BTB lookup.

When exactly one member is marked and the compare agrees, the expected
mismatch did not appear. The compare reports this with the slot and class of
the marked member, for the voting unit to count when it clears a mark after
a run of agreeing compares. Until the voting unit is built the report is
not connected and a mark stays until FAULTVEC is written.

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
