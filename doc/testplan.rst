Top-level test plan
===================

Every top-level test runs one bundle program on nd_top in dv/tb/tb_top.sv
and checks it against the reference model in dv/model, which is written
from these documents alone. The testbench and the tests were written from
the documents, nd_pkg and the port list of nd_top, without reading the RTL
of the units.

Testbench
---------

A test goes through the same steps every time:

#. rst_ni is held low for eight cycles, and a DMA write and an APB read are
   issued in the first cycle after it rises.
#. Both TCMs are written whole through the AXI slave with random valid and
   ready delays (ITCM zero outside the program, DTCM random outside the
   data), and every word is mirrored into the model. External words of the
   image go into the AXI memory model and the model.
#. Injected errors, if any, are applied and fetch_enable_i is raised.
#. In every cycle in which u_core.trace shows a commit or a trap, the model
   is stepped once and the PC, every register, accumulator, pointer and
   store write, the halt flag and the trap fields are compared.
#. The test ends at the HALT bundle, or at a trap with +END_ON_TRAP. The
   whole DTCM is read back through the AXI slave and compared with the
   model, and so is every word of the AXI memory model.

A cycle watchdog (+TIMEOUT, 500,000 cycles by default, counted from time
zero) fails a test that does not end. A trap beyond +MAX_TRAPS (zero by
default) ends the test at once as a failure. Every check counts, and the
test closes with the line ``TEST: N passed, M failed``. Any failure makes
the simulator exit non-zero.

Bus-functional models and monitors:

==================================  =========================================
File                                Role
==================================  =========================================
dv/bfm/nd_axi_dma_bfm.sv            AXI master on s_axi: bursts with random
                                    delays, response ID, rlast and stability
                                    checks
dv/bfm/nd_axi_mem_bfm.sv            memory on m_axi: backpressure, latency,
                                    SLVERR or DECERR ranges, checks of the
                                    interface rules (single beat, ID 0, INCR,
                                    cache 4'b0011, prot[0], strobe, one
                                    transfer outstanding, stable payload)
dv/bfm/nd_apb_bfm.sv                APB3 requester
dv/bfm/nd_irq_bfm.sv                irq_i levels, changed on the falling edge
dv/tb/tb_commit_monitor.sv          trace against the model
dv/tb/tb_fault.sv                   stuck-at or one-cycle flip on a result
                                    bus, told to the model
dv/tb/tb_ecc.sv                     one- or two-bit flips in ITCM, DTCM,
                                    register or accumulator words
dv/tb/tb_fault_inject.sv            flips and stuck-ats on operator and
                                    address-generator results, a timed DMA
                                    write, the store machine check handed to
                                    the model, external access counts
dv/tb/tb_watchdog.sv                cycle limit
==================================  =========================================

The result buses and storage words are reached through the hook paths of
:doc:`arith`, :doc:`fetch`, :doc:`memory` and :doc:`core`. Programs are
loaded only through the AXI slave.

Settings
--------

A test is a program dv/tests/cases/NAME.s and an optional settings file
NAME.args with plusargs. A test NAME-VARIANT without its own program runs
NAME.s with NAME-VARIANT.args. ``@label`` in a settings file stands for the
address of that label.

=================================  ==========================================
Plusarg                            Effect
=================================  ==========================================
+TIMEOUT=N                         watchdog limit in cycles
+MAX_TRAPS=N, +END_ON_TRAP         traps the test expects
+DMA_DELAY=N                       largest random delay of the DMA model
+MEM_READY=P, +MEM_LATENCY=N       ready percentage and largest response
                                   delay of the external memory
+BUS_ERROR_BASE, _LIMIT, _RESP     one external range that answers 2
                                   (SLVERR) or 3 (DECERR)
+TRAFFIC_BASE=A, +TRAFFIC_WORDS=N  random DMA bursts into a DTCM range the
                                   program leaves alone, checked against the
                                   model
+SNOOP=A, +SNOOP_STROBE=S          DMA read of word A right after each
                                   committed store to it, then a DMA write
                                   of the bytes in S
+DOORBELL=A, +DESCRIPTOR=D         DMA read of D when the core writes A on
                                   the AXI master
+APB_TRAFFIC, +IRQ_MASK=M          APB transfers and toggling interrupt
                                   lines during the run
+RESET_AT=N, +RESET_CYCLES=N       rst_ni in mid-run, then the program again
                                   from a fresh image
+STUCK_SLOT, _UNIT, _VALUE         stuck-at on alu, shifter, mac0 or mac1
+FLIP_SLOT, _UNIT, _MATCH, _MASK,  one-cycle flip when the bus equals the
_PC                                match value, model told for bundle PC
+ECC0 to +ECC3=SPACE:ADDR:BITS     error in itcm, dtcm, reg or acc
+INJ0 to +INJ3=MODE,NET,SLOT,      flip, flip2 (two cycles) or stuck on
VALUE,MASK,PC[,N]                  alu, shf, lane0, lane1 (arithmetic slot)
                                   or agu0, agu1 (load-store slot), model
                                   told for execution N of bundle PC, or
                                   not with -
+INJ_WINDOW=START,END              stuck-ats held only from the commit of
                                   START to the commit of END
+INJ_DMA=ADDR,SIZE,STRB,DATA,      one DMA write DELAY cycles after fetch
RESP,DELAY                         starts, answered with RESP
+INJ_STORE_CHECKS=N                store machine checks (MCAUSE 8) the test
                                   expects, each handed to the model at the
                                   bundle that takes it
+INJ_EXT_CHECK, +INJ_EXT_READS=N   every AW on m_axi belongs to a committed
                                   store, N reads on m_axi
+DUMP=FILE                         DTCM as read back, in the image format
=================================  ==========================================

While rst_ni is low we check in every cycle after the first edge that
s_axi_awready, s_axi_wready, s_axi_arready and pready are low and that no
valid output is high. After a reset in mid-run the image is loaded again,
because the store buffer is dropped by the reset (:doc:`memory`).

Tests
-----

The arithmetic, pair and schedule programs (arith\_, pair\_, sched\_) and
the kernels run on the same testbench and are described with their
programs. The fault and review tests at the end of the table use
tb_fault_inject.sv.

.. list-table::
   :header-rows: 1
   :widths: 22 64 14

   * - Test
     - Covers
     - Review
   * - fetch_lengths
     - Bundles of one to seven syllables in ascending, descending and
       shuffled order, so that every length starts at every parcel of a
       line and crosses line boundaries, with a bypass chain through
       every bundle.
     -
   * - branch_btb
     - Backward loops that train the BTB, every branch condition taken
       and not taken, an alternating branch, CALL, CALLR and JR nested,
       targets that cross a fetch line, two branches 2 KiB apart taken in
       turn.
     -
   * - loop_nested
     - Nested loops, both loops ending on one bundle, a branch inside a
       body, a taken branch in the last bundle with the count still
       decremented, a one-bundle body ending in a pair, counts from a
       register, zero and one, the loop CSRs.
     -
   * - ldst_modes
     - Every load size and sign, every store size at every lane, post-
       increment, post-modify, indexed, circular wrap forward and
       backward, zero length, two slots on one word, a load after a
       buffered store.
     - 3
   * - ldst_modes-apb
     - The same with APB transfers (error response until the debug unit
       exists) and every interrupt line toggling while interrupts are
       disabled.
     -
   * - ldst_banks
     - L0 and L1 on one bank in the same and in different rows, strided
       stores that fill the store buffer on one bank, a doubleword load
       partly covered by a buffered store, all under a DMA stream.
     - 4, 10
   * - ldst_banks-quiet
     - The same without DMA.
     -
   * - stbuf_order
     - Descriptor, then doorbell through the AXI master. Halfword stores
       to one word from both slots and in consecutive bundles, with
       narrow DMA writes beside them.
     - 2, 3
   * - stbuf_order-ontop
     - A DMA write right after a committed store lands on top of it.
     - 2
   * - ext_bus
     - External loads and stores of every size, external and DTCM
       accesses mixed, with backpressure and latency.
     -
   * - ext_bus-fast
     - The same with an always-ready memory.
     -
   * - ext_error
     - SLVERR on a load, on a store with post-increment and on a byte
       load, precise at the bundle, good accesses afterwards.
     -
   * - ext_error-decerr
     - The same with DECERR.
     -
   * - exc_causes
     - Illegal syllables (zero, slot 7, a slot twice, a bad opcode beside
       a pair), misaligned load and store, access faults (ITCM, two
       external accesses), TRAP, fetch access and a schedule violation,
       each resumed with RTE.
     -
   * - exc_nested
     - TRAP and RTE in a loop, nested traps up to the depth overflow
       machine check.
     -
   * - ecc_itcm
     - A corrected ITCM word in a loop body, machine check 3 at an
       uncorrectable bundle.
     -
   * - ecc_dtcm
     - Corrected loads of both halves, a corrected half under a halfword
       store, an uncorrectable half cleared by a full store, a load of
       the good half, machine check 6.
     - 8
   * - ecc_regs
     - Corrected register and accumulator reads counted in ECCCOUNT,
       machine check 4 at the first read of an uncorrectable register.
     -
   * - force_mismatch
     - Stuck ALU on A0, voted at the first A0 pair and marked, the rest of
       the program on A1's results.
     -
   * - force_mismatch-split
     - One-cycle flip of a split original, voted at the bundle of the
       duplicate.
     -
   * - force_mismatch-shifter
     - Stuck shifter on A1.
     -
   * - force_mismatch-mac
     - Stuck MAC lane 0 on A1.
     -
   * - faultvec_bypass
     - FAULTVEC marks the ALU of A0, which is stuck. Pairs with the mark
       on either member, same-bundle and split, with back-to-back
       consumers.
     - 6
   * - faultvec_bypass-mac
     - The MAC of A2 marked and its lane 0 stuck, under an accumulator
       chain.
     - 6
   * - faultvec_bypass-clean
     - The same marks without a fault.
     - 6
   * - reset_mid
     - rst_ni in the middle of a loop with DMA, APB and external traffic,
       a DMA write and an APB read in the first cycle after.
     - 9
   * - reset_mid-external
     - The same with slow external memory.
     - 9
   * - reset_mid-load
     - rst_ni during the first fetches.
     - 9
   * - fault_alu, fault_shf, fault_mac
     - Operator faults on the ALU, the shifter and both MAC lanes. The
       first use of each slot is a fixed role (A0 and A1 a same-bundle
       pair, A2 a split original, A3 its duplicate), so the stuck-at
       variants (-stuck_a0 to -stuck_a3, lane 0 and lane 1) hit each role.
       The flip variants hit the original and the duplicate of a
       same-bundle pair, of split pairs at distance one and three, of the
       pair whose compare reads a forwarded result, and of an accumulator
       chain, and (-flip_inplace, -flip_chain) of the split pair from A3
       to A0 and the same-bundle pair from A1 to A2, so every slot is hit
       as an original and as a duplicate. The MAC flips cover lane 0 and
       lane 1 on the original and the duplicate of the same-bundle and the
       split pair. Stuck lane 1 on every slot.
       Every fault is voted, the faulty operator is marked and the healthy
       one never is, and the program ends by reading FAULTVEC, FAULTPERM,
       FLOGSTAT, the buckets, the fault counters and records 0 and 1 of
       the fault log, all compared with the model. The plain runs have no
       fault.
     -
   * - fault_errop
     - FAULTVEC marks the ALU of A1 and A3, the MAC of A2 and the shifter
       of A3. Same-bundle and split pairs with the mark on either member,
       each followed by a consumer in the next bundle, a MAC accumulator
       chain across marked and healthy members, a marked split duplicate,
       and a pair with both members marked (machine check 2). -stuck
       forces all four marked operators, -traffic adds DMA bursts.
     - 6
   * - fault_loop
     - A split pair across the back edge of a hardware loop. Flips of the
       duplicate in the last bundle of the body in the second and in the
       last iteration, and of the original in the third, each voted at
       the last bundle of that iteration, and the loop goes on.
     -
   * - fault_agu
     - Address-generator copies of both load-store slots. A one-cycle flip
       of either copy (address or pointer half) is retried with no effect.
       A two-cycle flip or a stuck-at gives machine check 7 at the load.
     - 11
   * - review_two_mismatch
     - A faulty A0 corrupts the original of one split pair and the
       duplicate of another, whose compares share one bundle. Both pairs
       are voted, A0 is charged twice and its mark is permanent. -stuck,
       -flips (one flip per member) and -traffic.
     - S1
   * - review_store_ecc
     - A byte store and a halfword store drained over DTCM halves with a
       double-bit error write nothing and raise the store machine check
       (MCAUSE 8) at a later bundle, which resumes. A narrow DMA write to
       the bad half gets SLVERR, a load of it machine check 6, the good
       half of the same doubleword takes a byte store, and a full store
       repairs the bad half.
     - S3
   * - review_ext_access
     - Two external accesses in one bundle (two stores, load and store,
       two loads), an external store beside a misaligned access and
       beside a schedule violation: each traps, and no AW or AR reaches
       m_axi for it. -mismatch adds an external store and an external
       load in bundles whose pair mismatches, which are voted and then go
       out once each. Backpressure on m_axi.
     - S5
   * - vote_multi
     - Four split pairs, one duplicate on each slot over the ALU, the
       shifter and MAC lane 0, closed in one bundle. -one, -two and -four
       flip one, two or all four duplicates, -orig the four originals.
       Every pair is voted and recorded in order. +MARK_PC gives the
       commit cycle of the next bundle, and make vote-delay runs -clean
       first and fails a delay over 24 cycles.
     -
   * - vote_reref
     - A0 stuck and marked by a vote. A flip on A1, its reference, in a
       pair with a healthy A2 is voted on A3 and marks A1. The next A0/A1
       pair takes machine check 2.
     -
   * - vote_loop
     - Nested hardware loops whose last bundles hold a pair. Flips in the
       inner loop's first and final iteration and in the outer loop's
       first and final iteration, voted while the loop-back waits.
     -
   * - vote_branch
     - A taken branch that the cold BTB predicts not taken sits one or
       five bundles behind the voted bundle (-near, -far), so it is
       discarded and replayed against its kept prediction.
     - S4
   * - vote_exc
     - A flip in a bundle that takes a misaligned trap is not voted and
       the handler returns past it. Flips in a bundle with an external
       store and in one with an external load are voted, and the AW and AR
       handshakes are counted.
     -
   * - vote_nomaj
     - FAULTVEC marks the ALU of A3. A0 and A2 stuck at different values:
       the third equals neither member, machine check 11 with a VoteMcheck
       record.
     -
   * - vote_noslot
     - FAULTVEC marks the ALU of A2 and A3. A flip on A0 is a transient
       (record, no mark, no bucket). -stuck gives machine check 1.
     -
   * - vote_clear
     - A vote on A0, eight agreeing compares that clear the mark, a second
       vote that is permanent and survives sixteen agreements, FAULTVEC
       written as a ground command, then LEAKPERIOD 256 with a vote on the
       A1 shifter, a bucket read after the leak, a clear and a second
       vote after the bucket has drained, which is not permanent. -tmr
       adds register upsets and DMA traffic.
     -
   * - vote_sticky
     - A0's ALU stuck at zero under AND pairs that mostly agree: voted,
       cleared, voted again and permanent, never a third vote. -tmr
       upsets one copy of every triplicated vote register (marks,
       permanence, buckets, clear runs, VOTECFG, LEAKPERIOD, the leak
       counter) during DMA traffic, with no effect on the trace.
     -
   * - random_vote_N
     - make vote-random: programs from randprog.py, one per line of
       dv/tests/cases/random_vote_seeds.txt, each with one flip or one
       stuck-at that randprog.py --pick chooses from the seed and the
       model's trace. Stuck-at runs set the clear run to 0.
     -
   * - kernel flips and marks
     - make vote-kernel-flip runs the auto-regression loop, the short FIR
       and the FFT stage with one flip at six placements each (ALU,
       shifter and MAC lane 0 pairs, original and duplicate, second loop
       pass) against the fault-free run, limit 24 extra cycles. make
       vote-marked reruns them with each operator they use marked alone
       (24 runs) and requires the fault-free cycle count.
     -
   * - random_N
     - Programs from randprog.py, one per line of
       dv/tests/cases/random_seeds.txt: plain, with external accesses and
       backpressure or DMA traffic, and with FAULTVEC marks whose
       operators are stuck while marked (+INJ_WINDOW).
     -

The review column gives the finding in :doc:`design_review` that the test
answers from the top level: a number for a row of the first review, in
order, and S with a number for a row of the second. Finding 9 is about a
soft reset that the design does not have, so we test the one reset, rst_ni.

Status
------

Every test in this plan passes under the simulator and under Verilator
with seed 1 (make test and make verilator-tests). reset_mid-load failed
until the DMA bus-functional model stopped driving a valid after a reset
that cut its burst short: a one-edge reset left one stale write beat on the
bus, which the AXI slave correctly took as the first beat after reset. The
AXI unit testbench has had a one-edge reset case with bursts in flight on
both channels since then.

The fault and review tests are run and tracked with tb_fault_inject.sv.
Every test that injects a fault also checks that fault_event_o pulsed once
per fault-log record of the model, and that no vote or bucket read fell
next to a leak tick.

With the voting RTL every fault, force, review and vote test of this plan
passes under the simulator with seed 1 (107 runs), as do make vote-delay,
make vote-marked and make vote-kernel-flip. make vote-random passes 11 of
its 12 programs. random_vote_33 fails: a stuck MAC lane 0 on A2 meets a
MAC32 whose accumulator saturates, so the core sees no mismatch, while the
model assumes that every stuck lane spoils a result. Under Verilator only
vote_sticky-tmr, vote_clear-tmr, vote_multi-four, vote_exc and
fault_alu-flip_same_orig were run, and they pass.

Recovery cost, measured with seed 1:

=========================================  ============  ===================
Case                                       Extra cycles  Measured by
=========================================  ============  ===================
commit of bundle k+1, one voted pair       10            make vote-delay
the same, two pairs in one bundle          11            make vote-delay
the same, four pairs in one bundle         13            make vote-delay
auto-regression loop, one flip, 6 places   12 each       make vote-kernel-flip
short FIR, one flip, 6 places              12 each       make vote-kernel-flip
FFT stage, one flip, 6 places              12 each       make vote-kernel-flip
the three kernels, one operator marked     0 (24 runs)   make vote-marked
=========================================  ============  ===================

The limit is 24 cycles for a first detection and the fault-free count for
a marked operator.

Not covered yet
---------------

- Interrupts: the design has no interrupt cause yet, so we only check that
  toggling irq_i with interrupts disabled changes nothing.
- ITCM words written by the DMA after the program started, and the SYNC
  rule for them.
- Random seeds beyond seed 1 for the directed tests, and random initial
  state on every test in the regression.
- Operator flips are matched on a value. Bundles discarded behind a
  redirect at C still compute in E1, and after a hold in D a result net was
  seen to show the held bundle's value one cycle early, in a bubble. Flip
  targets are therefore kept clear of redirects and interlock holds.
- A one-cycle AGU flip has no visible effect, so its variants cannot show
  that the flip met the live syllable. The two-cycle flip on the same
  bundle shows that the value match lands on it.
- A second fault on the healthy member of a pair whose partner is marked.
  The scheme does not detect it, the wrong value is written and the model
  cannot predict it. vote_reref covers the later vote of that member.
- Faults in the few bundles after a clear run clears a mark, and faults
  in a two-pass third execution (MAC32, MUL32, CMULQ).
- Flips are matched on a value, so a target must stay out of the bundles
  that a redirect, a trap or an earlier vote discards, and out of bubbles
  behind a LOOP restart. The vote tests keep eight bundles of padding
  there.
- The leak phase after a LEAKPERIOD write is not given by the
  specification. The model's choice (a counter from reset that keeps
  running) agreed with the core in vote_clear, with and without traffic.
- The kernel flip placements are spread over each kernel, not searched for
  the worst case. All 18 cost the same 12 cycles.

Mutants
-------

dv/scripts/mutants.py drew 30 one-line faults with shuf, 15 on control
lines and 15 on data lines, into dv/mutants/mutants.tsv. The table was
committed before the first run, and its rows are deliberate test bugs that
are only ever applied to a copy of the tree. make mutants runs every row
against the test the table names, and make ci runs the rows of the units
that have joined CI, which today are all six.

In the first run, 25 rows were caught and five survived:

- Rows 9 and 19 sit in the AXI master, whose own testbench had not been
  named. Row 19 fails tb_axi_mst, and row 9 made it hang, so the testbench
  got a cycle watchdog, which now ends that run as a failure.
- Row 14 makes the interlock wait for the src3 register of every syllable.
  The core testbench has no SEL, so the row now names top-arith_alu, whose
  SEL bundles then never issue and the watchdog fires.
- Row 15 keeps the scrubber busy on a stale correction request. The DTCM
  testbench now checks that an idle walk corrects a single-bit error in
  every bank within one pass.
- Row 17 inverts the parity of a sink signal that exists only to mark unused
  fields. make mutant-equiv proves the mutated nd_lsu equivalent to the RTL
  (eqy, SAT strategy, depth 5).
