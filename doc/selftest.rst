Boot self-test
==============

The boot self-test runs every operator of every arithmetic slot and every
address generator against a known signature and marks each operator that
fails in the fault vector. It
ships as a bundle program in ``sw/selftest.s``, a subroutine that the reset
code calls. ``sw/boot.s`` is the reset entry we build it with: it calls the
self-test from PC 0 and halts where the application would start.
``make selftest`` assembles the two into ``build/sw/selftest.img``.

``sw/selftest.s`` is written by ``sw/gen_selftest.py`` (``make
selftest-gen``). The generator writes the program once with zero
signatures, runs it on the reference model and takes each signature from
the model's trace, then writes it again with those constants. A change to
the program's operations must go through the generator.

Method
------

The pair scheme hides a wrong result from software, because a mismatch is
voted and the majority is written. The self-test therefore reads each
operator through a pair whose other member is marked. With the partner
marked, a same-bundle pair writes the unmarked member's result as it is,
and no vote is started (:doc:`pairs`, Marked operators).

The program runs one phase per operator: 4 ALU, 4 shifter, 4 MAC and 3 FMA
phases. A phase for class c on slot n works as follows:

#. FAULTVEC is written with one mark, class c of the partner slot p
   (n + 1 mod 4, or mod 3 for the FMA). FLAGS is cleared.
#. Every operation of the class runs as a same-bundle pair, original on n
   and duplicate on p, so the register or accumulator gets n's result. MAC
   results in an accumulator are read back at once with ACCR and ACCRH.
#. Each result is folded into a 32-bit signature (XOR, then rotate left by
   one), and so is FLAGS at the end of the phase.
#. The signature is compared with the constant of that phase. A difference
   sets bit 4n + c of the failure mask.
#. FAULTVEC is written with zero.

The operands come from fixed corner values and then from a generator
(x = x + 0x9e3779b9, then y = ror(y, 7) xor x), and the same operation list runs
once per operand set.

=======  =======  =====  =================================================
Class    Corners  Sets   Operations
=======  =======  =====  =================================================
ALU      4        6      all 23 opcodes, both SEL cases, immediates
Shifter  4        6      all 11 opcodes, register and immediate amounts,
                         CLS and CLZ of shifted values
MAC      4        14     MUL, MUL2Q and CMULQ under the sign controls,
                         MUL32 plain, Q31 and unsigned, MAC, MAC2S, CMACR,
                         CMACI, MAC32 Q31 and unsigned, ACCW, EXTR in three
                         rounding and saturation modes
FMA      5        6      the seven opcodes in RNE, RTZ, RDN and RUP
=======  =======  =====  =================================================

The FMA corners are infinity times zero, an overflow, a subnormal result, a
quiet NaN and a cancellation. Its generated operands have their exponents
set so that the results stay finite.

Signature folding, operand generation and the compare run as pairs on the
two slots that are neither n nor p (the helpers), on the ALU and shifter.

At the end FAULTVEC is written with its value at entry ORed with the
failure mask, which marks every failing operator permanently, and the
pass/fail word is stored.

Address generators
~~~~~~~~~~~~~~~~~~

After the arithmetic phases, one phase per generator reads that generator
alone. The copies of an access do not vote while one of them is marked,
so a phase marks the other copy of an access that the generator serves,
and the access then uses the generator under test (:doc:`pairs`, Address
generators):

==============  ==============  ======================
Generator       Access          Marked
==============  ==============  ======================
AGU of slot l   l               checker of l + 1 mod 3
CHK of slot l   l - 1 mod 3     AGU of l - 1 mod 3
==============  ==============  ======================

A phase fills a table of 64 words at 0x0003_FD00, each holding its own
address, and clears a 64-byte store area behind it. Then it runs, through
P7 on the access's slot, loads in every size with offset, post-increment
and post-modify, indexed and circular addressing (wrapping up and down),
two updates that toggle every pointer bit, and stores in every size and
mode. Another slot sets P7, M7, B7 and L7 between the accesses. Every
loaded value (a word load returns the address that the generator
produced) and every updated pointer, read back with PGET, is folded into
the signature. After
FAULTVEC is cleared, the store area is read back through another slot and
folded in as well. A difference from the phase's constant sets bit
16 + 2l + g of the failure mask, the generator's FAULTVEC bit.

The generator signatures are computed by sw/gen_selftest.py from the
address arithmetic of :doc:`isa`, not taken from the model, and are
checked against the model's trace where the model runs that far. M7, B7
and L7 are saved before the generator phases and restored after them.

What the program relies on
~~~~~~~~~~~~~~~~~~~~~~~~~~

- A same-bundle pair with one member marked writes the other member's
  result and starts no vote. Its mismatch only restarts the clear run of
  the marked member, and that mark is permanent because a FAULTVEC write
  sets permanence, so it cannot be cleared during the phase.
- A FAULTVEC write applies to the bundles fetched after the CSRW restart.
- One operator is faulty at a time. A faulty helper ALU or shifter is
  voted like any pair. Its third slot is n or p, whichever is lower and
  not marked for the helper's class (n when the helper's class is the one
  under test), so the majority is right and the signature stays correct. The vote marks the helper, and the next FAULTVEC write
  clears that mark again. The helper's own phase then finds the fault.
- No pair ever has both members marked, so the program raises no machine
  check 2. The only marks in a phase are p's and a voted helper's, and
  neither is a member of the other's pairs.
- In a generator phase only the other copy of the access is marked, so no
  access has both generators marked.
- With two faulty operators a helper vote may find no majority (machine
  check 11) or no third slot (machine check 1). The program does not
  handle this, and the trap goes to TVEC.
- The accumulator a5 is cleared at the start of each MAC phase, because it
  accumulates over the phase and would carry a wrong value into the next.

Calling
-------

The self-test is called with ``call r63, selftest`` and returns with ``jr
r63``. It must be called in supervisor mode with interrupts disabled, as
after reset, and with no split pair open on r32 to r63 or a4 to a7. It uses
same-bundle pairs only, so it opens no TRF entry.

The figures of this section and of Tests and Stuck-at coverage below were
taken before the generator phases were added, and have not been measured
again.

Run length: the self-test returns 20,884 cycles after its CALL commits,
in 12,578 bundles (``make selftest-cycles``, fault-free, seed 1: the CALL
commits in cycle 12 and the bundle after the return in cycle 20,896). A
faulty ALU or shifter also spoils helper pairs, which are voted. In the
stuck runs below the bundle after the return committed in cycle 21,058
(ALU of A0), 21,050 (ALU of A2), 20,978 (shifter of A1) and 20,998
(shifter of A3). A stuck MAC lane or FMA is never a helper and costs no
cycle (20,896).

State on return:

==================  ======================================================
State               On return
==================  ======================================================
r32 to r63          overwritten (r63 holds the return address)
a4 to a7            overwritten
P7, M7, B7, L7,     restored to their values at entry
FLAGS
FAULTVEC            value at entry ORed with the failing operators; every
                    mark it sets is permanent in FAULTPERM
buckets, clear      cleared for every operator that is not marked at
runs                return, by the FAULTVEC writes of the phases
fault log, fault    unchanged in a fault-free run. A faulty helper ALU or
counters            shifter is voted, which writes records, charges its
                    bucket and pulses fault_event_o
TRF                 unchanged, no entry opened
DTCM 0x0003_FFFC    the pass/fail word
==================  ======================================================

Pass/fail word, at DTCM address 0x0003_FFFC:

=====  ==================================================================
Bits   Contents
=====  ==================================================================
31     1 when the program ran to its end
30:22  zero
21:16  failing generators, bit 16 + 2l + g, as in FAULTVEC
15:0   failing operators, bit 4n + c for slot n and class c (0 ALU,
       1 shifter, 2 MAC, 3 FMA), as in FAULTVEC
=====  ==================================================================

A fault-free run stores 0x8000_0000.

Tests
-----

The tests run ``sw/selftest.s`` through ``.include`` from their own reset
code. The fault-free runs are compared with the reference model at every
commit. With a stuck operator the model cannot follow, because the
program reads the faulty member on purpose, so those runs use +NO_MODEL
and check the words that the program stored (+EXPECT_WORDn) and the end
at HALT without a trap.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Covers
   * - selftest_boot
     - Fault-free boot: the word 0x8000_0000 and FAULTVEC zero, against
       the model. +MARK_PC times the return.
   * - selftest_boot-alu_a0, -alu_a2
     - ALU of A0 stuck at zero, of A2 at 0x5a5a_5a5a.
   * - selftest_boot-shf_a1, -shf_a3
     - Shifter of A1 stuck at all ones, of A3 at 0x80.
   * - selftest_boot-mac0_a2, -mac1_a0, -mac0_a3
     - MAC lane 0 of A2, lane 1 of A0, lane 0 of A3 stuck.
   * - selftest_boot-fma_a1, -fma_a2
     - FMA of A1 or A2 stuck at the canonical NaN, the only value that the
       FMA checker accepts beside any flags.
   * - selftest_kernel
     - The self-test, then a loop of MAC2S, CMACR, MAC, MUL, ALU,
       shifter and FMA pairs in which every slot is a member for every
       class, against the model.
   * - selftest_kernel-alu_a1, -shf_a0, -mac0_a2, -mac1_a3, -fma_a0
     - The same with one operator stuck: the self-test marks exactly that
       operator, and the kernel stores the words of the fault-free run.

Each stuck run requires the pass/fail word and FAULTVEC to hold exactly the
stuck operator's bit. The kernel words in the settings files are those of
the fault-free run on the model.

Stuck-at coverage of a MAC lane
-------------------------------

``make selftest-coverage`` grades the operands that the program drives into
lane 0 of A0 on the synthesized nd_mac_lane, with kyupy. It synthesizes the
lane alone for the ASAP7 slow corner (515 cells, no flops), runs
selftest_boot with +LANE_TRACE and then ``dv/scripts/selftest_cov.py``. The
target runs outside CI. kyupy is installed with pip, and so is numba, which
kyupy uses when it is present. Without numba kyupy falls back to plain
Python, which was too slow for us to wait for, and with it the target takes
a few minutes.

kyupy does not know the ASAP7 cells, so the script reads the function of
every cell from the Liberty files and builds each cell from kyupy's gates.
It first checks that the netlist gives the exact product on every vector.

- Time frames. The lane has no flop: its inputs come from E1 and its
  product goes into the E2 register. One time frame is therefore exact.
  The stages after the lane are covered by the arithmetic of each
  operation, written in the script from :doc:`arith`: the faulty lane
  output goes into the operation's own sums, rounding, saturation and
  accumulation.
- Vectors. The testbench records the lane inputs in every cycle, and the
  opcode, ctl, mark and operands of every MAC-class syllable that A0
  commits. A syllable counts only when it committed and A0 was not
  marked for the MAC, which is the A0 MAC phase. Its lane inputs in both
  passes are computed from its operands as the slot steers them, and each
  must appear among the recorded lane inputs. The slot's result at C is
  recorded as well, and the script's arithmetic must give that result for
  every committed syllable, marked or not.
- Detection. A fault is detected when it changes the committed value of at
  least one counted syllable (the register result, or the accumulator
  that the program reads back before the next accumulation). The program
  folds every such value into the phase signature. Flags are not counted,
  and neither is the chance that two errors cancel in the signature.
- Fault list. Stuck-at 0 and 1 on every cell pin and port. A net with one
  reader keeps only the fault at its driver, and an inverter or buffer
  input keeps only its output fault. Synthesis tied two inputs of some
  cells to one net (for example A2 and A3 of an AO332). A fault on one of
  these inputs that leaves the cell's function unchanged for every input
  value is redundant, and the script proves this by trying every value of
  the cell's nets.

Result of make selftest-coverage (seed 1):

=============================================  ======================
Figure                                         Value
=============================================  ======================
lane cycles recorded                           20,903
MAC syllables committed by A0                  324 unmarked (counted),
                                               324 marked
distinct lane vectors counted                  270
stuck-at faults on pins and ports              5,218
collapsed faults                               4,056
redundant, proved at the cell                  336
faults that change the lane output             3,720
detected in a folded result                    3,720
fault coverage, all collapsed faults           91.72 %
coverage of the faults that are not redundant  100.00 %
=============================================  ======================

The requirement is 95 % stuck-at coverage. Every fault that is not
redundant is detected, and every one of the 336 undetected faults is one
that the cell-level proof shows no vector can detect. Counted over all
collapsed faults, redundant ones included, the figure is 91.72 %, below
95 %, and no change of the program's operands can raise it. The make
target checks the coverage of the faults that are not redundant against
95 % and prints both figures.
