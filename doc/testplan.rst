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
dv/bfm/nd_apb_bfm.sv                APB3 requester, 0 to 7 idle cycles
                                    before every transfer, drawn from +SEED
dv/tb/tb_debug.sv                   debug script engine (see Debug scripts)
dv/bfm/nd_irq_bfm.sv                irq_i levels, changed on the falling edge,
                                    with the cycle of every edge
dv/tb/tb_commit_monitor.sv          trace against the model
dv/tb/tb_fault.sv                   stuck-at or one-cycle flip on a result
                                    bus, told to the model
dv/tb/tb_ecc.sv                     one- or two-bit flips in ITCM, DTCM,
                                    register or accumulator words
dv/tb/tb_fault_inject.sv            flips and stuck-ats on operator and
                                    address-generator results, a timed DMA
                                    write, the store machine check handed to
                                    the model, external access counts
dv/tb/tb_irq_check.sv               interrupt schedules and the doorbell
                                    word, the request at every boundary,
                                    the source taken and the entry timing
dv/tb/tb_watchdog.sv                cycle limit
==================================  =========================================

The result buses and storage words are reached through the hook paths of
:doc:`arith`, :doc:`fetch`, :doc:`memory` and :doc:`core`. Programs are
written straight into the TCM macros by dv/tb/tb_loader.sv, with check bits
from the SECDED reference in tb_pkg, the same code that the lib unit test
checks nd_secded_enc against. A test with +LOAD=axi loads both TCMs through
the AXI slave instead, which takes 34,000 to 69,000 cycles with the DMA
model's delays. Those are the tests that run DMA traffic, snoops or a reset
beside the program: ldst_banks, stbuf_order, reset_mid, reset_mid-load,
fault_errop-traffic, review_two_mismatch-traffic, probe_sb_full, ecc_dtcm
and random_6. Every test still reads the whole DTCM back through the AXI
slave at the end.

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
+LOAD=axi                          image loaded through the AXI slave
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
+IRQ_ACK=A                         a committed word store to A sets line
                                   W[5:0] to level W[8] after W[31:16]
                                   cycles (hex address)
+IRQ_ATn=LINE,CYCLE,HOLD           raise LINE CYCLE cycles after fetch
                                   starts, drop it after HOLD cycles (0
                                   keeps it until the program drops it)
+IRQ_PCn=LINE,PC,DELAY,STEP,       raise LINE DELAY + j * STEP cycles after
COUNT,HOLD                         the jth commit of PC, for the first
                                   COUNT commits
+IRQ_RANDOM=MASK,RAISES,GAP        raise every line of MASK RAISES times in
                                   random order, at most GAP cycles apart
+IRQ_RESET=MASK                    raise lines in the first cycle after
                                   rst_ni rises
+IRQ_EXPECT=N, +IRQ_NEVER=MASK,    interrupts the core must take, lines it
+IRQ_EPCn=PC, +IRQ_DEPTH=N,        must never take, bundles that must take
+IRQ_MCHECKS=N                     one, the trap depth a handler must
                                   reach, machine checks that must win over
                                   a standing request
+DUMP=FILE                         DTCM as read back, in the image format
+DBG=FILE                          debug script from the cases folder
+HOLD_FETCH                        fetch_enable_i stays low until the debug
                                   script raises it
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
     - The same with APB transfers and every interrupt line toggling
       while interrupts are disabled. The transfers read the debug
       registers and write only where pslverr is due, and every response
       is compared with the model.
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
   * - ecc_writeback
     - Single-bit errors in r10, a3, r11 and r12. r10 is read by four
       arithmetic slots, two stores and the B slot in back-to-back
       bundles, a3 by ACCR, ACCRH and EXTR, r11 and r12 in one bundle.
       Each word counts once in ECCCOUNT and is read clean afterwards. At
       the halt every corrected word holds its value with clean check bits.
     -
   * - ecc_writeback-first
     - The same for words first read by the B slot, by a store and by a
       MAC that accumulates into the corrected accumulator.
     -
   * - ecc_writeback-inflight
     - Single-bit errors in r13, r14, r17 and a6, each rewritten (ALU,
       load, ACCW) just before a read that takes the new value from the
       bypass. The corrected old word must not land over the new one.
     -
   * - ecc_writeback-reg2, ecc_writeback-acc2
     - A corrected word, then machine check 4 (register) or 5
       (accumulator) at the first read of a double-bit error.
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
order, and S with a number for a row of the second. Finding 9, the soft
reset in the middle of a DMA burst, is answered by the tests under Resets.

Interrupts and the MPU
----------------------

The model cannot know when an interrupt arrives, so tb_irq_check.sv keeps
the irq_i bits sampled at every rising edge. The trace lists a bundle one
cycle after it was at C (doc/pipeline.rst, Commit trace), so for each trace
event the checker asks the model which source the bits sampled three edges
before that cycle at C request under the model's CSRs (doc/traps.rst,
Timing). It then checks every trace event against that request:

- A trap with cause 0x09 must carry the requested source in TVAL. The
  model is told, takes the same interrupt, and predicts EPC, ESTATUS,
  STATUS, the level, IRQACT and the return.
- A commit or any other trap while a request stands is an error, except
  for a machine check, a bundle whose external access started before the
  request arrived (an access starts two cycles before its ARVALID or
  AWVALID), and a bundle after fault_event_o (a voted bundle).
- The handler's first bundle must reach C ten cycles after the entry when
  TVEC is aligned to a 32-byte line.
- A machine check 9 while a request stands at trap depth 7 is handed to
  the model as the interrupt that overflowed.

Each run prints the least and the most cycles from the edge that first
sampled the line to the handler's first bundle at C. The specified figure
is 13 when a bundle is at C as the request arrives, so the least may not
be below 13. The MPU needs no help from the testbench, because the model
predicts every check. Programs raise and drop their own lines through the
doorbell word of +IRQ_ACK, and handlers drop their source there before
RTE.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Covers
   * - irq_levels
     - Priorities 7 down to 1 at level 0, priority 0 and a disabled
       source never taken, level 4 holding off priority 4 and taking 5,
       then 4 once the level drops, two equal priorities raised together,
       a source disabled while level 7 holds it off and not taken once
       the level drops, the widths of IRQPRIO and IRQEN.
   * - irq_nest
     - Three deep: priority 2 raises 1 (held off) and 5 (taken), which
       raises 5 (held off) and 7 (taken). The held ones follow as the
       levels drop.
   * - irq_random
     - All 64 sources twice each in random order with nesting handlers,
       under a loop with a split pair open.
   * - irq_storm
     - Three lines of different priorities toggle at random in every
       cycle while a loop with split pairs runs, and the handler clears
       nothing, so requests arrive and are withdrawn at every boundary.
   * - irq_timed
     - Sources raised at set cycles and commits, held or as one-cycle
       pulses, in a two-bundle loop with nesting handlers.
   * - irq_loop
     - An arrival in each cycle of a three-bundle loop body that keeps a
       split pair open at every boundary; takes at the first bundle and
       at the loop end are required.
   * - irq_axi, irq_axi-fast
     - Arrivals in each cycle around an external load and store, with
       stalls and with an always-ready memory. No AW or AR for a bundle
       that takes the interrupt.
   * - irq_reset, irq_reset-again
     - Three lines raised in the first cycle after rst_ni, pending through
       the image load (IRQPEND read) and taken in priority order; again
       after a second reset.
   * - irq_deassert
     - A source high for eight cycles while interrupts are disabled is
       never taken. One-cycle pulses at every offset around an external
       load are taken only where a bundle at C sees them.
   * - irq_depth
     - An interrupt requested at trap depth 7 is machine check 9, with the
       level and IRQACT unchanged.
   * - irq_causes
     - Arrivals in every cycle over SYNC, CSRW, TRAP, a misaligned load
       and an illegal syllable. The interrupt must win at each of them at
       least once, and the bundle runs again after RTE.
   * - irq_halt, irq_halt-later
     - The source rises right after the bundle five ahead of HALT
       commits, so the request reaches C with the HALT bundle, which must
       take the interrupt and halt after RTE. In -later it rises one cycle
       later, after HALT has committed, and the halted core takes none.
   * - irq_user
     - Interrupts in user mode under the MPU, arriving in every cycle of a
       pass; one must land on a store the MPU denies, which wins over the
       access fault and faults after RTE.
   * - irq_mcheck
     - The ALUs of A0 and A1 are both marked, so the last bundle of every
       pass takes machine check 2, and the request arrives one cycle later
       each pass. Where it reaches C with that bundle, the machine check
       must win, and the interrupt follows.
   * - irq_vote
     - A stuck ALU on A0 makes one pair per pass mismatch, and FAULTVEC is
       cleared each pass, so every pass votes. The interrupt arrives in
       every cycle of the vote.
   * - mpu_perms
     - Each permission bit alone, none and all, and a disabled region,
       for fetch, load and store in both modes. User access to the MPU,
       interrupt and fault CSRs is illegal. The widths of the region
       CSRs and MPUCTL.
   * - mpu_boundary
     - Every access size on both sides of a region boundary, the lowest
       region winning over an overlapping one, a region with its limit
       below its base, L0 and L1 faults in one bundle, a bundle that
       crosses into a line without execute permission and one that
       crosses between two allowed lines.
   * - mpu_mismatch
     - A denied store, a denied load and a fetch fault, each in a bundle
       whose pair mismatches on a stuck A0 ALU.
   * - mpu_store
     - Denied DTCM stores of every size after allowed stores to the
       neighbouring granule, one beside an allowed store in the same
       bundle, and denied external loads and stores: the DTCM read back
       matches the model, every AW belongs to a committed store and the
       AR count is that of the allowed loads.
   * - mpu_store-dma
     - The same with DMA bursts into a region that denies the core
       everything, read back and compared with the model.

Debug scripts
-------------

A debug test names a script with +DBG. run_test.sh finds it in the cases
folder and replaces every @label by the label's address. dv/tb/tb_debug.sv
runs the script in a thread of its own, which starts once the image is
loaded and fetch_enable_i has been raised (or left low with +HOLD_FETCH).
The test ends as usual at the HALT bundle, but only after the script has
run to its end.

Every write is handed to the model, which then predicts breakpoint,
watchpoint and step halts and the values of later reads. The commit monitor
hands it every debug halt on the trace (trace.debug) with its PC, and every
bundle that carries a ground command (trace.ground). A halt that the model
predicts and the core does not take, or the other way round, fails the
test. A halt request is taken where the core takes it.

One command a line, # starts a comment. Numbers are decimal or 0x hex, a
sum such as @loop+1, or one of the names DCTRL, DSTATUS, DPC, BP0 to BP3,
WPADDRj, WPMASKj, WPCTRLj, TCMADDR, TCMDATA, FAULTVEC, FAULTPERM, FLOGSTAT,
GROUND, HALT, RESUME, STEP and SOFTRESET.

=======================  ==================================================
Command                  Action
=======================  ==================================================
cycles N [M]             wait N cycles, or a random count from N to M
commits N [M]            wait until N more bundles have committed, or a
                         random count from N to M
at_pc PC                 wait until a bundle at PC commits
halted [MAX]             wait until core_halted_o is high (MAX cycles,
                         4000 by default), then the model must be halted
running                  wait until core_halted_o is low (4000 cycles)
wr ADDR DATA             write, which must not get pslverr
wr_err ADDR DATA         write, which must get pslverr
rd ADDR VALUE [MASK]     read, (prdata AND MASK) must equal VALUE
rd_err ADDR              read, which must get pslverr
rd_model ADDR            read compared with the model, pslverr included
check_state              rd_model of DSTATUS, DPC, every register,
                         accumulator word and pointer and all 256 CSR
                         addresses
poll ADDR VALUE [M] [N]  read until (prdata AND M) equals VALUE, at most
                         N reads (100 by default)
step_until_halt [MAX]    STEP until the HALT bundle: each step must give
                         exactly one commit or trap entry and DSTATUS is
                         compared with the model after it
fetch_enable [LEVEL]     drive fetch_enable_i (high by default)
rst N                    rst_ni low for N cycles, then the image is loaded
                         again as with +RESET_AT
loop N, endloop          run the commands between them N times
end                      the script is done
=======================  ==================================================

In every write and read both the core and the model must agree on
pslverr, so a write that the model refuses fails a ``wr`` even when the
core accepts it. Values in ``rd`` come from the documents. ``rd_model``
leaves open the bits that the model cannot know: CYCLE, CYCLEH,
BANKSTALL and IRQPEND, the fault-log bits of dv/model/README.rst, DCTRL
and the ground waiting bit while the core runs, and the reason and hit
bits of DSTATUS where a halt request met a breakpoint, watchpoint or step
halt on the same bundle. The hit bits are compared for breakpoint and
watchpoint halts only, because the documents give them for those.

Debug tests:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Covers
   * - dbg_control
     - +HOLD_FETCH: the reset state, DCTRL.HALT before fetch_enable_i,
       which then has no effect, state written before the first bundle.
       RESUME, STEP, two commands, core state and CSRs while the core runs
       all get pslverr, as do undefined and read-only CSRs. Requested
       halts, a step, a breakpoint on the HALT bundle and a step over it.
   * - dbg_break
     - Breakpoints 0 to 3 on the four bundles of a hardware loop, hit in
       every iteration. Watchpoints 0 and 1 on loads and stores of L0 and
       L1, on address ranges and single words, and with the kinds swapped
       so that none may match. A breakpoint on the bundle behind a voted
       one, which is replayed.
   * - dbg_pairs
     - Requested halts at random boundaries of a loop that keeps split
       ALU and MAC pairs open, TRFOPEN read while halted, destinations of
       open pairs written between the halves and overwritten by the
       duplicates, an accumulator's guard bits written before a split MAC.
   * - dbg_vote
     - A stuck A0 ALU voted in every pass, and a halt request written
       from before the voted bundle reaches C to after its commit, so that
       it lands before, during and after the vote. Fault state read over
       the fault window each time.
   * - dbg_vote_mcheck
     - A0 and A2 stuck at different values, so the vote of an A0/A1 pair
       finds no majority. DCTRL.HALT is written as the pair reaches C, so
       the request waits through the vote or at least until the handler's
       first bundle reaches C. Machine check 11 is entered first, and the
       core halts before the handler with DPC at TVEC, reason request, no
       hit bits and machine_check_o set.
   * - dbg_ext
     - Requested halts and steps while the AXI master waits on a memory
       that is 30 % ready with up to 12 cycles of latency.
   * - dbg_stores
     - Requested halts while narrow stores on both slots fill the store
       buffer on one bank under DMA traffic, with TCM reads through the
       debug window.
   * - dbg_ground
     - Ground commands that retire and clear operators of every class
       while the core runs, each applied at the bundle that shows
       trace.ground, after which the same-bundle pairs write from the
       other member. Commands and a FAULTVEC write while halted.
   * - dbg_soft
     - +HOLD_FETCH: a core soft reset while the program runs, after a
       ground command. The core stays in the reset state with
       fetch_enable_i low, its state is compared with the model (the
       fault vector kept, the rest reset) and the program runs again over
       the DTCM it left. Then a soft reset while halted, from which the
       core starts at once.
   * - dbg_irq
     - A source raised while the core is halted: a step takes the
       interrupt and halts before the handler with DPC at TVEC, the
       handler is stepped through, and a second request is taken by the
       first bundle after a resume.
   * - debug-step-arf, debug-step-fft
     - make debug-steps: the auto-regression loop and the FFT stage
       stepped bundle by bundle from the reset state. Each step must give
       one commit or trap and the trace is compared with the model at
       every step, and the kernel's output is checked as in the free run.
   * - random_101 to random_104
     - Random programs (one with external accesses, one with FAULTVEC
       marks) halted five times after a random number of commits, with
       the whole state compared, then stepped three times.

With the merged debug design, these tests passed with seed 1 under both
simulators, make debug-steps under the project simulator. The trace of
dbg_vote shows the request landing before the voted bundle reached C in
two passes and during the vote, and so at the boundary after it, in the
rest.

Not covered by these tests:

- Breakpoint and watchpoint writes while the core runs. The model applies
  them to the next bundle it steps, so the tests write them while halted.
- The hit bits of DSTATUS for request and step halts, which the documents
  do not give.
- Where a requested halt lands. The model takes it where the core does
  and checks only that it is the next bundle in program order.
- That a halt met a full store buffer or a stalled AXI master. dbg_stores
  and dbg_ext are built so that most requests do, but no hook shows it.
- The trace line of a debug halt may come one cycle after core_halted_o
  rises, which the engine allows.

Tests of state access, the TCM window, the fault window and ground
commands, whose script values come from the documents or the model:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Covers
   * - dbg_regs
     - At a HALT: every register, accumulator and pointer and the
       predicted CSRs against the model, R0 reading zero after a write,
       writes of registers, of each accumulator part alone, of P, M, B
       and L registers and of SCRATCH, TVEC, EPC, FLAGS, FRM, VOTECFG,
       LEAKPERIOD and FAULTVEC (a ground command), then undefined CSRs
       and writes of read-only CSRs, which must get pslverr. After the
       resume the program uses every written value, circular addressing
       with the written B and L included. While it runs, each of these
       addresses gets pslverr on a read and on a write. A second HALT
       checks the state again and writes values for the last bundles.
   * - dbg_regs-ecc
     - The same with two bad bits in r13 (pslverr, then a write with
       fresh check bits) and one in r14, whose APB read is corrected
       without a write-back or a count, so the program's later read
       counts it in ECCCOUNT.
   * - dbg_tcm
     - TCMADDR and TCMDATA while a loop loads and stores on every DTCM
       bank and DMA bursts run on the same banks: auto-increment, the
       wrap at the top of the DTCM, address bits 1:0, ITCM code of the
       running loop, the hole (pslverr on reads and writes), a corrected
       word, uncorrectable DTCM and ITCM words (pslverr) and a full write
       over the bad half. A read right after the commit of a word,
       doubleword and byte store, and a write right after the commit of a
       word, halfword and byte store, while loads of other rows of the
       same bank keep the store waiting in the buffer. The program then
       loads the written words. Last, the code of a routine it has
       already run is patched and is run again after SYNC.
   * - dbg_fault
     - Two mismatching pairs in one bundle (A0 ALU and A2 MAC lane 0).
       While the program runs on, FAULTVEC, FAULTPERM, FLOGSTAT, the
       buckets, every fault counter and both fault-log records are read
       over APB against the model and against values worked out from
       :doc:`pairs`. The testbench also compares every word read with the
       program's own CSR read of it (``+APB_MATCH``), CYCLE in word 0 and
       the flags of the wrong execution included. Unlisted addresses in
       the window and writes to it get pslverr.
   * - dbg_retire
     - A vote marks the ALU of A0, a ground command clears it while the
       program runs, the ALU of A2 is retired while running and that of
       A3 while halted. A flip then meets an A0 and A1 pair with no
       healthy third ALU, so both members execute again and the vote is
       transient. An external load held on the bus (``+EXT_HOLD``) keeps
       a ground command waiting, so GROUND reads bit 31, DSTATUS bit 17
       is set and a second command gets pslverr. The load's bundle also
       writes FAULTVEC, and the waiting command must land on top of it.
   * - kernel-arf_ground_run, kernel-fir_short_ground_run,
       kernel-fft_ground_run
     - The ALU of A2 (ARF), the MAC of A1 (FIR) or the shifter of A1
       (FFT) is retired over APB in the middle of the timed loop. The
       output must be correct and the run may take at most 24 cycles more
       than the fault-free one.
   * - kernel-arf_ground_break
     - The ALU of A2 is retired in the reset state, which the kernel's own
       FAULTVEC write undoes, and again at a breakpoint on the first
       timed bundle. The run must take exactly the fault-free count.

The kernel runs compare their cycle count with the base kernel's run in
the same build directory, as ``make vote-marked`` does.

With the merged debug design, every test of this list passed with seed 1
under both simulators, and the five dbg tests also passed with seeds 2
to 4 under the project simulator. A ground command in the middle of a
kernel cost 13 cycles in each of the three kernels, and
kernel-arf_ground_break took the fault-free 824 cycles. A store-buffer
probe that was run by hand, and is not part of the testbench, showed that
the six targeted accesses of dbg_tcm found their store still in the
buffer with seeds 1 to 5.

Not covered by these tests:

- That fetch keeps running old code after a debug write to the ITCM and
  before SYNC. The model applies the write at once, so the patched routine
  is only run after SYNC.
- Whether an access found its store still buffered is not checked by the
  testbench, because the documents name no hook for the store buffer.
- An APB access phase in the cycle in which a HALT bundle is at W.


Resets
------

Both resets are exercised by dv/tb/tb_reset.sv, which is bound into tb_top
and works from the ports, the trace and the soft_rst_n hook of
:doc:`interface`. A soft-reset test writes DCTRL.SOFTRESET from its APB
script (+DBG), so that the model follows the halt and the reset. tb_reset
watches the APB port for that write and starts its own traffic from it.

Some checks run in every test:

- While rst_ni is low, m_axi_bready and m_axi_rready are low (tb_top checks
  the other readies and the valid outputs).
- Every soft reset lasts two cycles and follows a SOFTRESET write. It
  begins with the core halted and no master transfer open, and in both
  cycles no m_axi valid, bready or rready is high. machine_check_o is low
  in the first cycle after it.
- Every DSTATUS read shows bit 18 from the SOFTRESET write until the reset
  ends, and every DCTRL read shows bit 3 until the reset begins. A read
  that completes on the first edge after the reset may show either value.

The tests set the rest:

=========================  ==================================================
Plusarg                    Effect
=========================  ==================================================
+RST_FLIGHT=ADDR           16-beat DMA write and read bursts at ADDR, back to
                           back APB reads and the program's external
                           transfers, all open when +RESET_AT pulls rst_ni
+RST_HOLD                  with +HOLD_FETCH, after a reset in mid-run the
                           core must stay halted and commit nothing until
                           the script resumes it or raises fetch_enable_i
+SOFT_DMA=KIND,ADDR[,N]    a 16-beat DMA read or write at ADDR, started
                           after N commits or with the SOFTRESET write. Its
                           address and at least one beat must come before the
                           reset and at least one beat after it, and every
                           beat must be right (read compared with the model,
                           write read back)
+SOFT_EXT                  a master transfer must be open at the SOFTRESET
                           write, and DSTATUS and DCTRL are read while it is
+SOFT_REPEAT               a second SOFTRESET write must land while the
                           first waits on the open master transfer
+SOFT_CUT                  rst_ni must fall while a soft reset waits
+SOFT_APB                  DSTATUS reads back to back from the SOFTRESET
                           write to the end of the reset, at least one of
                           them completing in a reset cycle
+SOFT_FIRST                an APB read and a DMA access in the first cycle
                           after every soft reset
+SOFT_CHECK=ADDR,N         that DMA access reads N doublewords at ADDR and
                           compares them with the model, otherwise it writes
                           a scratch word
+SOFT_HOLD[=N]             fetch_enable_i drops with the SOFTRESET write. The
                           core must then stay halted and commit nothing until
                           the script resumes it, or until fetch_enable_i
                           rises N cycles after the reset. The first-cycle APB
                           read is R1, which must read zero
+SOFT_IMMEDIATE            the core is halted at the write, and the reset
                           must begin within three edges of it
+SOFT_RESETS=N             soft resets in the whole test
=========================  ==================================================

With the soft-reset settings, the first bundle after each reset must be at
address 0. The specification gives no cycle count for "at once", so the
three edges of +SOFT_IMMEDIATE are our allowance for the write's own edge,
the command register and the reset flop.

.. list-table::
   :header-rows: 1
   :widths: 26 60 14

   * - Test
     - Covers
     - Review
   * - reset_mid-flight
     - rst_ni for three cycles while a DMA write burst, a DMA read burst,
       an APB read and an external store are open and all 64 interrupt
       lines toggle, then the DMA write and APB read of the first cycle
       and the program again from a fresh image.
     - 9
   * - reset_mid-hold, reset_mid-hold_enable
     - The script pulls rst_ni after 30 commits. The core then waits in
       the reset state with fetch_enable_i low, DSTATUS and DCTRL are read,
       and the script starts it by an APB resume or by fetch_enable_i.
     -
   * - irq_reset-mid
     - rst_ni while the second of three interrupt handlers runs and the
       third line waits. The lines rise again in the first cycle after it
       and are taken in priority order.
     -
   * - softreset_dma-read, softreset_dma-write
     - A 16-beat DMA read of untouched words, or a 16-beat write, started
       ten commits before the SOFTRESET write, so that the soft reset of
       the running loop falls between its beats. fetch_enable_i stays high,
       so the program runs again from address 0 and ends with the model's
       image. -apb reads DSTATUS without a gap through the two reset cycles.
     - 9
   * - softreset_store
     - Two stores in every bundle keep the store buffer full when the soft
       reset is requested. The first-cycle DMA read of 256 doublewords
       must find every committed store, the core waits in the reset state
       for the script's status reads and check_state, and runs again after
       the resume. -enable starts it by fetch_enable_i instead.
     - 9
   * - softreset_ext
     - An external load or store waits in a slow memory (ready 10%, latency
       up to 60 cycles) at the SOFTRESET write. The reset must not begin
       before the response is taken. -twice writes SOFTRESET again while
       the first waits, and exactly one reset follows. In -cut the script
       pulls rst_ni while the soft reset waits, no soft reset may follow and
       DSTATUS and DCTRL show none pending.
     -
   * - softreset_dma-halted
     - DCTRL.HALT, then SOFTRESET of the halted core, which takes effect at
       once. DSTATUS, DPC, DCTRL and check_state after it, then resume.
     -
   * - softreset_fault
     - A stuck A0 is voted and marked (bucket, fault count, record), then
       a pair of two marked ALUs takes machine check 2. The core is halted
       in the handler, and the fault state (FAULTVEC, FAULTPERM, FLOGSTAT,
       buckets, ALU fault counters, record 0) is read before and after a
       soft reset. The reset clears machine_check_o and the architectural
       state (check_state). After the resume the program finds the flag its
       handler stored and halts.
     -
   * - vote_nomaj-softreset
     - The same around machine check 11 with a no-majority record, and the
       program runs again on top of the kept fault state to the same
       machine check.
     -

We ran these tests on the merged debug design (integration commit d7cbb54)
on 20 December 2026:

==================================================  =========================
Run                                                 Result
==================================================  =========================
every test above, seed 1, project simulator         all passed
the same under Verilator (run_test.sh -v)           all passed
every test above, seeds 2 to 4, project simulator   all passed
==================================================  =========================

No design failure was found. In the runs, a soft reset of the running loop
ended five cycles after the SOFTRESET write, one of a halted core three
cycles after it, and one behind an open external access 38 cycles after it.
The 16-beat read had 7 beats before the reset and the write 12.

Not covered by these tests:

- Whether a committed store was still in the store buffer at the
  SOFTRESET write is not observed, because the documents name no hook for
  the store buffer. softreset_store makes it likely: two entries enter per
  cycle and one drains.
- A soft reset with an interrupt pending or during a vote, and rst_ni
  within the two soft-reset cycles.
- The allowance of three edges for a soft reset of a halted core is our
  reading of "at once".

Status
------

With voting, the FMA, the interrupt controller, the MPU and the register
write-back merged, make test and make verilator-tests were run once with
seed 1 on 20 December 2026 (each test under its simulator of the split).
Every test of this plan passed except three. fma_noslot-flip failed
because the FMA's result net was driven from a procedural block, so a
forced flip outlived its release and reached the re-execution. The net now
has a continuous assignment and the test passes. irq_mcheck still expected
a mismatch to be a machine check, and now raises machine check 2 by marking
both members. random_vote_33 fails and is listed in
dv/tests/cases/known_failures.txt: a stuck MAC lane 0 on A2 meets a MAC32
whose accumulator saturates, so the core rightly sees no mismatch, while
the model assumes that every stuck lane spoils a result.

Before the write-back of corrected register and accumulator words,
ecc_regs, the ecc_writeback tests other than -inflight and probe_ecc_count
failed on their counts or on the stored word left with its error.
reset_mid-load failed until the DMA bus-functional model stopped driving a
valid after a reset that cut its burst short: a one-edge reset left one
stale write beat on the bus, which the AXI slave correctly took as the
first beat after reset. The AXI unit testbench has had a one-edge reset
case with bursts in flight on both channels since then.

The fault and review tests are run and tracked with tb_fault_inject.sv.
Every test that injects a fault also checks that fault_event_o pulsed once
per fault-log record of the model, and that no vote or bucket read fell
next to a leak tick.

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

The handler's first bundle reached C 13 cycles after the sampling edge
whenever a bundle was at C as the request arrived, which is the figure of
doc/traps.rst. With the checker's presentation delay set one cycle short
or long by hand, irq_levels, irq_loop and irq_deassert fail, so the
boundary check does see a one-cycle error.

Not covered yet
---------------

- Interrupts that change close to a rising edge, which the synchronizer
  may see one edge later. The bus-functional model changes irq_i on the
  falling edge only.
- The exemption of a voted bundle from the boundary check relies on
  fault_event_o pulsing no later than the bundle's commit.
- IRQPEND reads are copied from the core into the model, not predicted.
- An active source whose priority is changed before its RTE.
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

FMA
---

The FMA is checked at two levels. The reference model holds its own
software FMA (dv/model/nd_fma.c), which make model-test compares with
Berkeley SoftFloat on 705,392 vectors: all combinations of 22 special
values, directed cases at the tininess and overflow thresholds, at exact
zeros and at halfway points, and 100,000 random fused triples and 30,000
random FADD, FSUB and FMUL pairs per rounding mode, most of them aimed at
the boundaries (dv/model/README.rst). Every result and flag bit must match.
The top-level tests below then compare the core with that model at every
commit, FLAGS included.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Covers
   * - fma_ops
     - Every opcode on 24 operand triples (ties, cancellation, tininess
       after rounding, overflow, zero times infinity with a quiet NaN,
       signalling NaN, infinity minus infinity, signed zeros, subnormal
       products) in RNE, RTZ, RDN and RUP and with each FRM value under the
       dynamic mode. Same-bundle and split pairs rotate over every pair of
       A0 to A2. FLAGS is cleared in the bundle of each pair and read after
       it, and gathers over one triple in the dynamic part. FRM keeps bits
       1:0, and ctl bits 5:3 are ignored. Generated by
       dv/scripts/fmacases.py.
   * - fma_random
     - The seven opcodes in the four static modes on 2,000 triples drawn
       like the model's random vectors, three FMAs every two bundles,
       FLAGS read once per mode. Generated by dv/scripts/fmacases.py.
   * - fma_interlock
     - FMA consumers at distance 1 to 5 in each source position, ALU,
       shifter, MAC and store consumers at distance 1 to 4, loads into an
       FMA, consumers of a split duplicate, an in-place split pair, an
       FMA and a shorter operation writing one register in either order,
       a Horner chain, back-to-back FMAs next to MUL32 and MAC32, and
       branches on FMA results.
   * - fma_holds, fma_holds-slow
     - FMAs in E1 to E4 while an external load or store holds C, while L0
       and L1 collide on a bank, behind a taken branch, a CSRW and a SYNC.
       -slow uses a stalling external memory.
   * - fma_frm
     - An FMA with the dynamic mode in the bundle of a CSRW to FRM uses the
       old mode, the next bundle the new one. FMA flags and the saturation
       flag of an ALU pair gathered from one bundle. FRM and FLAGS from
       user mode, FAULTVEC from user mode traps.
   * - fma_illegal
     - Rounding modes 4, 5 and 6 (beside an ALU pair that must not
       commit), an immediate, an FMA on A3 as a duplicate and as a split
       original, opcode 0x1f, and RefFU naming A3 for an original and a
       duplicate (schedule violation). An FMA pair that would overflow
       beside a misaligned load leaves FLAGS clear. Also a legal pair with
       ctl bits 5:3 set and a split pair held open across a trap.
   * - fma_errop, fma_errop-stuck
     - FAULTVEC marks the FMA of A1. Same-bundle and split pairs with the
       mark on either member, consumers of a marked split duplicate at
       distance 1 to 5, then both members marked (machine check 2).
       -stuck forces the marked FMA's result.
   * - fma_vote-flip_a0, _a1, _a2
     - A one-cycle flip on the result of the FMA of A0, A1 or A2 in a
       same-bundle pair. Under voting the flipped member is marked and the
       bundle commits the right value.
   * - fma_vote-flip_split_orig, -flip_split_dup
     - The same on a split original and on a split duplicate.
   * - fma_vote-flip_busy_orig, -flip_busy_dup
     - A mismatch of an A0 and A1 pair voted on A2 while A2 holds a split
       original in the same bundle and an FMA in each of the three younger
       bundles.
   * - fma_vote-stuck_a0, _a1, _a2
     - The FMA of one slot stuck from the start: voted and marked at its
       first pair, later pairs use the partner.
   * - fma_vote-nomaj
     - The FMA of A0 stuck and a flip of A1 in the same pair, so the third
       execution on A2 equals neither member: machine check 11.
   * - fma_noslot-flip, -stuck
     - The FMA of A2 marked, so an A0 and A1 pair has no third slot. A flip
       is a transient and commits, a stuck-at is machine check 1.
   * - kernel-biquad
     - Four binary32 biquad sections (transposed direct form II, five FMA
       opcodes per section and sample) over 256 samples of subnormal
       noise, full-scale noise and silence. The model comparison is exact
       at every commit, and kernels.py checks the output against NumPy:
       no further from a binary64 run than four times the separately
       rounded binary32 run, per segment.
   * - kernel-biquad_fma0, _fma2
     - The same with the FMA of A0 or A2 marked, in the fault-free cycle
       count.
   * - kernel-fmalat
     - Cycles per iteration of a five-bundle loop whose last bundle reads an
       FMA result at distance 4, 2 or 1, against the same loop without the
       dependence. The interlock must add exactly 0, 2 and 3 cycles per
       iteration. Each loop runs with two counts from the same code, so the
       fixed cost around it cancels.

The fma_vote tests check every result against its fault-free value inside
the program and read FAULTVEC, FAULTPERM, FLOGSTAT, the buckets, the FMA
fault counters and two fault-log records for the model to compare. The
plain runs fma_vote and fma_noslot have no fault and read the same state.

make kernel-fmalat measures 5, 5, 7 and 8 cycles per iteration without the
dependence and at distance 4, 2 and 1. make kernel-biquad measures 7,943
cycles for its 5,120 FMA operations, and make kernel-biquad_fma0 and
kernel-biquad_fma2 keep that count with the FMA of A0 or A2 marked.

Not covered:

- A stuck-at that changes only a flag. The documents name no net that
  carries the FMA flags, so it cannot be forced.
- The 8-bit FMA format of the proof build. The model computes binary32
  only, and the top-level tests run the shipped build.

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

Later changes to the table:

- Row 1 left the table because the fetch timing fixes rewrote its line.
  Row 31 was drawn for fetch in its place.
- The FMA (rows 32 to 36), the interrupt controller (rows 37 to 41), the
  MPU (rows 42 to 46) and the voting unit (rows 47 to 51) got five rows
  each, drawn with ``mutants.py draw --units``, two on control and three on
  data lines, and committed before their first run. Rows whose lines only
  moved are followed to their new place by their text.
- Row 32 left the table because it does not build (it turns the leaf of
  the FMA's recursive zero counter into a second recursion).
- Row 40 widens the interrupt CSR range that decode accepts. unit-irq
  cannot see decode, so the row names unit-core, whose illegal-CSR case
  catches it.
- Row 49 stops the compares of a marked operator from counting toward its
  clear run. unit-commit does not run a clear run, so the row names
  top-vote_clear, which catches it.
- The debug requesters in the TCM arbiters rewrote the lines of rows 15
  and 31, which now apply the same operator to the new text, and moved the
  lines of rows 2 and 4, whose text is not unique in their files, so their
  line numbers were updated. All 16 fetch and load-store rows were caught
  again after that change. The fetch checker now checks each response two
  cycles after its own grant, because the old bound on outstanding
  responses failed on every cycle under row 2 and filled the log.

- The debug unit got rows 52 to 56, drawn with ``mutants.py draw --units
  debug`` and committed before their first run, which unit-debug caught.
- Row 23 left the table because the debug CSR port rewrote its line in
  nd_csr. Row 57 was drawn for the commit unit in its place. It survived its
  first run: it lets a debug CSR request that arrives while the core runs
  take the CSR port from a committing CSRW. The debug unit never sends such
  a request, but the commit unit's port must refuse it, so unit-commit now
  holds a refused debug write beside a committing CSRW, and catches the row.
- Row 7's text stands twice in nd_issue after the debug changes, so its
  line number was updated by hand, and the line numbers of every moved row
  were brought up to date.

In their first runs rows 31, 33 to 39, 41 to 48, 50 to 56 were caught by
their unit tests, rows 40 and 49 by the tests named above, and row 57 by
unit-commit after the case above was added. make ci runs every row of the
table.

Fault miter
-----------

The fault miter checks the repair scheme as a whole on the proof build
(three arithmetic slots, 8-bit data, eight registers). Two copies of the
core run the same program side by side. Copy 0 is fault-free. In copy 1
one operator, a slot and an operator class that the solver picks once,
has its result bus replaced by a free value in every cycle, so it may be
right in one cycle and wrong in the next. The harness is
dv/formal/miter/tb_miter.sv, and SymbiYosys runs it from
dv/formal/miter/miter.sby.

Property
~~~~~~~~

Every bundle that reaches W, and every trap, makes one record of
architectural writes:

- the commit and its PC, or the trap with its cause, MCAUSE, EPC and TVAL
- for each register and each accumulator, whether it is written and the
  value
- the store of each load-store slot with address, data and strobes, and
  its pointer write
- the CSR write with address and data, taken at C and joined to the record
  of its bundle
- HALT

Registers and accumulators are kept by index and not by write port, because
which member of a pair writes back, and so which port carries the write,
changes when an operator is marked. That is not an architectural
difference.

The copy that is ahead puts its records into a queue of 16, and the records
of the other copy are compared with the head in order. We assert that every
compared pair of records is equal and that the queue never overflows. The
faulty copy may instead take a machine check (MCAUSE 1 or 11), which the
requirements allow when the scheme cannot vote. Its machine-check record and
everything after it are not compared. Nothing else is exempt, so a vote
that commits the wrong value, a missed mismatch, a wrong mark or a replay
that loses or repeats a bundle all fail the proof.

The proof form is a set of immediate assertions in tb_miter. The same two
properties are written as concurrent assertions in
dv/formal/miter/tb_miter_checker.sv, which is bound into the harness in
simulation.

Assumptions
~~~~~~~~~~~

The program is a table of eight bundles that the solver picks once. The
bundle at PC p is entry p[3:1]. Both copies therefore see the same program
whatever their timing, and unrelated PCs may share an entry, which is still
a valid program. Every entry is held to the rules of the scheme's compiler
given in :doc:`pairs` (Proof build assumptions):

- every arithmetic syllable is in a same-bundle pair, original and
  duplicate on two slots that name each other in RefFU and agree in every
  other field, so no split pairs are reached
- at most one syllable a slot, the stop bit on the last syllable only
- CSRR and CSRW only on STATUS to FRM, TRFOPEN, VOTECFG, LEAKPERIOD and
  HARTID, so no fault state, counters, loop, interrupt or MPU registers
- no LOOP

Everything else is free: opcodes, registers, immediates, RefReg, loads,
stores, pointer setup, branches, traps, RTE, TRFDROP, SYNC and HALT.
Undefined encodings are allowed too and take their exception in both
copies.

Cuts
~~~~

The harness instantiates nd_core and nd_mem below nd_top, twice. What the
cuts leave out:

- Fetch and the ITCM. The harness feeds D directly from the table, with
  the sequential PC as prediction, so the BTB, the fetch buffer, the
  aligner, hardware loops, fetch ECC errors and fetch faults are not in the
  proof. A redirect restarts the harness's PC one cycle later.
- The DTCM macros. Each of the 16 macros of a copy is a model that keeps
  two written words and reads zero elsewhere, the reset content of the
  behavioural RAM. Runs that write a third word into one macro are left
  out by an assumption inside the model. The banks, the scrubber, the
  store buffer and the load-store pipeline are the RTL.
- The AXI master. External accesses are taken at once and answered with
  zero and OKAY one cycle later, so bus errors and wait states are not in
  the proof.
- The debug unit, the AXI slave and DMA are idle, and soft reset is not
  used.
- The interrupt lines are one free constant shared by both copies, and the
  program cannot enable them. An interrupt that arrives while the faulty
  copy votes is taken at a later bundle than in the fault-free copy, which
  is not a fault effect, so interrupts are not in the proof.
- Every flop and memory word without a reset starts at zero in both copies
  (register, accumulator and pointer files, TRF, stage registers), so
  the copies start from one state.
- The fault replaces the value bus of the operator (u_alu.result,
  u_shifter.result, both MAC lanes' result, the FMA's result). Flags are
  computed from the true result. MAC-class operations that do not go
  through the lanes (ACCR, ACCRH, EXTR, ACCW) are not hit.
- The formal reader lacks $onehot, so the make target reads nd_stbuf.sv
  with that one call spelled out.

The result nets of copy 1 are cut in the proof script (expose -cut), and
each is driven by a multiplexer in the harness that takes the free value on
the chosen operator and the operator's own result elsewhere.

Runs
~~~~

The runs below were made on 20 and 21 December 2026 on a shared machine
with a load of 20 to 34 on eight cores, so the times are long for one core.
Building the model (reading, flattening and the cuts) takes 6 to 10 minutes
of that.

==========================  ========================  =====================
Target                      Result                    Time
==========================  ========================  =====================
make formal-miter           pass, steps 0 to 11       806 s, 523 s CPU
(smtbmc, Yices, depth 12)
make formal-miter-full,     no failure in steps 0 to  step 12 unfinished
proof task (ABC bmc3,       11, depth 30 not reached  after 69 min
depth 30)
make formal-miter-cover     vote in step 10, mark     stopped in step 22
(smtbmc, Yices, depth 40)   and replay in step 17,    after 28 min of
                            errOpc and cleared mark   solving
                            not reached by step 21
==========================  ========================  =====================

The stated depth of 30 is not reached. smtbmc with Yices needed about 2
minutes for step 11 and was stopped in step 12 to try ABC, and ABC bmc3
needed 70 s for frame 11 and did not finish frame 12. Bitwuzla, Boolector
and ABC pdr were not tried. Only the one set of cuts above was tried, so
the second attempt at a smaller model is still open. Candidates are a
smaller stimulus (syllables in slot order at fixed places of the bundle,
four table entries) and one fixed fault site a run.

An earlier cover run under a heavier load reached only the vote by step 16
in 22 minutes. The mark and the replay come in the cycle after the vote
decides, the errOpc cover needs a replayed or later bundle that uses the
marked operator, and a cleared mark needs eight agreeing compares after it.

Note what 12 steps cover. The first bundle reaches C in step 10, and a
voted bundle commits about seven cycles later, so no record of a voted
bundle is compared within the depth. The proof shows that no faulty result
reaches an architectural write unchecked in the first bundles (the
miter_value_unchecked row below fails in step 11), but the outcome of a
vote, the marks and the replay are checked only by the simulation below.

The reach task of make formal-miter-full looks for one trace with all five
events (vote, mark, errOpc of a marked operator, a cleared mark, a replay
after the voted bundle) by BMC and expects to fail. It was built but not run
to the end in this round.

Simulation counterpart
~~~~~~~~~~~~~~~~~~~~~~

make formal-miter-sim runs the same harness under the simulator
(dv/formal/miter/tb_miter_sim.sv), with the concurrent assertions of
tb_miter_checker. The program is random: every bundle holds one
same-bundle pair on two random slots with a random operation, registers and
RefReg, and sometimes an L-slot and a B-slot no-op. The first bundle puts
the faulty operator to work. The faulty operator is random (+FAULT_SLOT,
+FAULT_CLASS) and its result net is forced to a new random value on every
falling edge, through the hook paths of :doc:`interface`. The DTCM is the
behavioural RAM. A run fails on a failed assertion, and also when no write
was compared or no vote happened.

Seeds 1 to 12 were run with 2,000 cycles each (20 December 2026). All
twelve passed, with 1,186 to 1,976 records compared a run. Every run voted
once, marked the operator and replayed the discarded bundles, and ten of
them decoded a syllable with errOpc afterwards. No run cleared a mark,
because a random result almost never agrees eight times in a row. The
records left in the queue at the end (6 to 12) are the fault-free copy's
lead after one vote.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The rows of dv/formal/testbugs.tsv are deliberate test bugs. make
formal-testbug-NAME (dv/scripts/formal_testbugs.py) copies the tree,
applies the row's text change and requires the named proof to end in a
failed assertion. A build error or a time-out does not count.

========================  ===========================  ====================
Row                       Change                       Result
========================  ===========================  ====================
miter_value_unchecked     nd_fdc compares the flags    make formal-miter
                          of a pair but not the        fails in step 11
                          values                       (13 min)
miter_majority_outvoted   nd_vote writes back the      proof not run to its
                          outvoted member's value      end, see below
========================  ===========================  ====================

miter_majority_outvoted needs the first voted bundle to commit, about step
17, which is beyond what the proof reached, so its row runs the miter at
depth 30 with ABC bmc3 and was not run to the end. The same change applied
by hand to a copy of the RTL fails make formal-miter-sim with seeds 1, 2
and 3 (659, 1 and 1 mismatching records).
