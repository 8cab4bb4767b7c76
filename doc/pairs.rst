Pair checking
=============

Every arithmetic operation is written twice by the programmer or compiler:
an original (mod = 0) and a duplicate (mod = 1) on a different arithmetic
slot. Both syllables have the same opcode, destination, sources, immediate
and ctl, and the same RefReg. Each names the other's slot in RefFU. Loads,
stores and B-slot syllables are not paired.

The scheme follows *Reduced Triple Modular Redundancy for Built-In
Self-Repair in VLIW Processors*, sections 3 and 4, with the gaps closed as
described here.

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
Because the destination keeps its old value, an in-place operation such as
ADD r5, r5, r1 reads the same r5 in both halves.

The duplicate, in a later bundle, compares its result with TRF[RefReg] at C.
When it commits it writes the destination, frees the entry and clears the
unchecked bit. The value it writes is its own result, or the TRF value when
its own operator is marked.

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

A mismatch with neither member marked raises a machine check (MCAUSE 1) at
the duplicate's bundle while voting is not built. The bundle does not commit
and nothing younger commits.

Schedule violations
-------------------

The hardware enforces that an operation and its duplicate both execute
before any consumer reads the result. Each of the following raises the
schedule-violation exception at the offending bundle, which does not commit.
TVAL holds the register number (bits 5:0), the accumulator number with bit 8
set, or the TRF entry with bit 9 set.

#. A syllable reads or writes a register or accumulator whose unchecked bit
   is set at the current trap depth, unless it is the duplicate that closes
   that bit (mod = 1 with the RefReg that opened it).
#. A split original names a TRF entry that is live at any depth.
#. A duplicate that is not in a same-bundle pair names a free TRF entry, an
   entry opened at another trap depth, or an entry whose writer slot is not
   its RefFU or whose operator class is not its own.
#. A syllable's RefFU names its own slot, a slot the build does not have, or
   a slot without the syllable's operator (the FMA on A3).
#. RTE is executed while a pair of the current trap depth is open.

Reads and writes count for all syllables of the bundle, loads and B-slot
syllables included. The state is checked at C against the committed state
plus the bundle at W, which is exact because commit is in order. The
hardware does not check that the sources of a split pair are unchanged
between its two halves. That is a rule of the programming model, and a
violation of it shows up as a mismatch.

Traps with open pairs
---------------------

Traps are taken at any bundle boundary. Open pairs of the interrupted code
stay in the TRF with their trap depth and unchecked bits and complete after
RTE. A handler reads the register file freely, because the register file
only holds checked values, and its own writes to a register that is
unchecked at a lower depth are not violations. Handlers must use
same-bundle pairs, because RefReg is fixed in the code and the handler
cannot know which entries the interrupted code holds. TRFDROP d, a
supervisor operation, frees the TRF entries and clears the unchecked bits
opened at depth d, for handlers that do not return.
