Design review
=============

The design's plan was reviewed before design work, and each later change
of the architecture was reviewed again, each time by reviewers who had only
the specification and that plan. Every case of the first two reviews and of
the review of the debug unit held for the plan as reviewed, which was then
changed as the fix column says. The later reviews were made on the RTL, and
their fix column gives the change or the reason why none was needed. The
last column names the make targets of the tests and runs that cover the
case (unit-NAME, top-NAME or another target).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A split in-place pair (ADD r5, r5, r1 with the duplicate one bundle
       later) read the original's new r5 in the duplicate, mismatched and
       marked a healthy operator. Same for a split accumulating MAC.
     - high
     - A split original writes only the TRF and the unchecked bit. The
       destination is written by the duplicate, so both halves read the old
       value.
     - top-pair_split (split in-place ADD and split accumulating MAC)
   * - A descriptor store still in the store buffer was overtaken by a
       doorbell store through the AXI master, and a later DMA write was then
       overwritten by the older store.
     - high
     - AXI master accesses, a halt and a soft reset wait for an empty
       store buffer. AXI slave and debug accesses to a buffered word wait
       until it has drained.
     - top-stbuf_order (descriptor and doorbell, a DMA read and a narrow
       DMA write of a stored word right after each store to it),
       top-stbuf_order-ontop (a DMA write right after a committed
       store), top-dbg_stores (halts with the store buffer holding
       stores), top-dbg_tcm (debug accesses right after stores to their
       doubleword), top-softreset_store
   * - Two halfword stores of one bundle to one 32-bit half both read the
       old half, and the second write lost the first.
     - high
     - Every read-modify-write holds its bank from read to write, and the
       store buffer merges stores to one word.
     - top-stbuf_order, top-ldst_modes, unit-dtcm
   * - A full store buffer, a bundle at W with two stores and a frozen load
       to the same bank that won every cycle deadlocked the core.
     - high
     - The store buffer has top priority when it is full, when W needs more
       entries than are free, or when a stalled load waits on it. A stalled
       load withdraws its request.
     - top-ldst_banks, unit-dtcm
   * - A loop with every duplicate one bundle late never has a clean
       boundary, so interrupts and single-step could not be taken.
     - medium
     - Traps are taken at any boundary. TRF entries and unchecked bits carry
       the trap depth, and open pairs complete after the return.
     - top-sched_depth (traps with pairs open, RTE, TRFDROP), top-irq_loop
       (an interrupt at every bundle of a loop with split pairs open),
       top-dbg_pairs (halts and steps at random boundaries of a loop that
       keeps split pairs open), unit-core (steps over random pair
       programs), make formal-reads (no read of a register open at the
       current depth commits, at any depth, by induction).
   * - After A0's ALU was marked, the bypass still forwarded its wrong
       result to a consumer in the next bundle.
     - high
     - errOpc is looked up in D and steers the bypass and the write-back to
       the healthy member. A fault-vector change, over APB as well,
       resynchronizes the pipeline.
     - top-faultvec_bypass, top-faultvec_bypass-mac (an accumulator
       chain), top-fault_errop, top-dbg_ground (ground commands while the
       core runs, each applied at the bundle that carries it)
   * - An interrupt taken after voting returned to a bundle that had already
       committed during the replay.
     - high
     - The return PC is the first uncommitted bundle, and the trap is taken
       right after the voted bundle commits.
     - top-irq_vote (an interrupt raised in each cycle of a voting
       episode, the trace checked for no bundle twice and none lost), make
       formal-retire (depth 22, every bundle tagged at first issue and held
       at exactly one place from the vote's rewind through the replay, and
       the commit of a replayed bundle)
   * - A scrub write-back overwrote a store that drained between the
       scrubber's read and its write.
     - high
     - Scrub and correction write-backs are atomic on their bank, and the
       load path hands the corrected word to the scrubber.
     - unit-dtcm (scrub and correction against a store to the same
       word), top-ecc_dtcm
   * - A soft reset in the middle of a 16-beat DMA read lost a beat and
       dropped committed stores.
     - high
     - The soft reset keeps the TCMs, arbiters, store buffer, scrubber and
       AXI slave, and waits for an empty store buffer and an idle master.
     - top-softreset_dma-read and top-softreset_dma-write (a 16-beat burst
       with beats on both sides of the soft reset and a DMA access in the
       first cycle after it), top-softreset_store
       (stores committed just before it), top-reset_mid-flight (rst_ni in
       mid-traffic)
   * - A load stalled on a partly covering buffered store kept winning the
       bank that the store needed to drain.
     - high
     - As for the deadlock above: the store buffer wins when a stalled load
       waits on it.
     - top-ldst_banks, unit-dtcm
   * - With AGU copies among the injected operators, about 174 of 2,000
       runs were AGU stuck-ats, most ending in a machine check.
     - high
     - The campaign draws from the arithmetic slots' operators. AGU copies
       get directed tests: a flip is retried, a stuck-at is a machine check.
     - top-fault_agu (flip retried, stuck-at machine check), unit-dtcm
   * - A mostly agreeing stuck-at was cleared at the next agreeing compare
       and voted again, and the replayed bundle read the old fault vector.
     - high
     - Replay starts after the fault vector is updated, a mark clears only
       after a run of agreeing compares, and a second vote within the leak
       window makes it permanent.
     - top-vote_sticky, top-vote_sticky-tmr, top-vote_clear, make
       vote-kernel-flip (one flip at six placements of each kernel, within
       24 extra cycles), make vote-marked (kernels with a marked operator
       in the fault-free cycle count), make vote-delay-stuck (one result
       bit of the A0 ALU stuck, mismatching one compare in four of a loop:
       each vote within 24 extra cycles, and the fault-free count with the
       operator retired first)
   * - A proof bounded at depth 30 cannot contain a 24-cycle voting window
       that starts at about step 10.
     - medium
     - Voting exit and exactly-once are proved by induction, or at a stated
       depth that a cover trace shows to hold a full vote and replay.
     - make formal-vote (the 24-cycle bound on the commit unit, proved for
       every depth by k-induction of length 14), make formal-vote-cover
       (the longest vote), make formal-retire-full (depth 22), make
       formal-retire-cover (the commit of a replayed bundle at step 21).
       Exactly-once retirement is bounded, not proved by induction (test
       plan, Proofs).
   * - A fault campaign on the 4,096-sample FIR needs about 2.8 x 10^8
       cycles for 2,000 runs.
     - medium
     - Campaign kernels of a few thousand cycles, run in parallel outside
       make ci, with a fixed-seed subset inside it.
     - make faults (2,000 injections into the auto-regression loop, the
       short FIR, the FFT stage and the biquad, run outside CI in 700 s
       with four jobs), make faults-ci (40 fixed seeds inside make test)
   * - A 32 x 32 product on 16 x 16 lanes read an unsigned low half as
       negative, and its second pass arrived one stage after the interlock
       expected it.
     - medium
     - 17 x 17 lanes with sign control, and 32 x 32 operations with latency 4
       and issue interval 2.
     - unit-aslot (32 x 32 corners), top-arith_mul32 (consumers at
       distance 1 to 4)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One faulty operator mismatched two pairs of one bundle, and the
       sequence voted only one of them, so the other committed the faulty
       result.
     - high
     - Every mismatching pair of the bundle is voted, one third execution
       per pair in consecutive cycles, before the bundle commits.
     - top-vote_multi-two, top-vote_multi-four, top-vote_multi-orig,
       top-review_two_mismatch and its variants, make vote-delay (four
       pairs within the 24-cycle limit), make formal-vote (every mismatching
       pair of a bundle of the proof build stays pending, in flight or
       decided until the bundle commits within 24 cycles, for every depth)
   * - Synthesis could merge the two AGU copies of a slot, which removes
       the address check while every RTL test still passes.
     - high
     - Both AGU copies and their comparator carry keep and keep-hierarchy
       attributes.
     - make synth-mem and make synth (both copies and the comparator
       survive in the netlist of nd_mem and of nd_top), make netlist-mem
       (flip retried and stuck-at machine check on the netlist)
   * - A byte store drained over a word with a double-bit error and wrote
       fresh check bits over the corrupt bytes.
     - high
     - A read-modify-write whose read is uncorrectable suppresses its write.
       A core store then raises an imprecise machine check, and a DMA write
       gets SLVERR.
     - top-review_store_ecc, unit-dtcm
   * - A branch replayed after a vote had lost its prediction, so bundles
       from the wrong path could commit.
     - high
     - Each replay entry keeps the predicted next PC, and the replayed
       branch is checked against it.
     - top-vote_branch, top-vote_branch-near, top-vote_branch-far
   * - An external store went out on the bus although a later check in its
       bundle then failed and the bundle was executed again.
     - high
     - At most one external access per bundle, and it issues only when every
       other check of the bundle has passed.
     - top-review_ext_access, top-review_ext_access-mismatch,
       top-exc_causes (two external accesses)
   * - An interrupt handler with a split pair hit a TRF entry held by the
       interrupted code.
     - medium
     - Handlers use same-bundle pairs, which need no TRF entry.
     - top-sched_depth (handlers with same-bundle pairs while the
       interrupted code holds entries)

Review of the debug unit
------------------------

The debug unit and the core soft reset were planned later, and the design's
plan for them was reviewed in the same way before any RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A buffered store that loads keep from draining would hold a debug
       TCM access, a halt and a soft reset indefinitely.
     - high
     - None needed in the design. The store buffer already must drain when
       a DMA access waits on it or its oldest entry has lost 8 cycles
       (doc/memory.rst), and the rule now names debug accesses.
     - unit-dtcm (debug read of a buffered word while loads keep its bank
       busy), top-dbg_tcm, top-dbg_stores, top-softreset_store
   * - With debug sharing the AXI slave's TCM port through a mux, either
       host could wait 17 cycles, against the 8-cycle guarantee.
     - medium
     - The debug unit has its own requester in the ITCM arbiter and in
       every DTCM bank arbiter, with its own age counter. The bounds
       counted with read-modify-write cycles are in doc/memory.rst and
       doc/fetch.rst.
     - make formal-tcm, unit-dtcm, unit-fetch
   * - An APB access phase still open when rst_ni rises reaches the debug
       unit without its setup phase and could write a reset TCMADDR.
     - medium
     - Such an access phase completes at once with pslverr and no effect.
     - unit-debug, top-reset_mid-flight
   * - A debugger could not hold the core at its first bundle after a soft
       reset, and RESUME during the soft reset had no stated outcome.
     - medium
     - DCTRL.HALT written while a soft reset is pending is kept, RESUME and
       STEP then get pslverr, and the specification states that
       fetch_enable_i must be low to hold the core after rst_ni.
     - unit-debug, top-dbg_control, top-reset_mid-hold,
       top-softreset_dma-halted
   * - A halt request during a vote that ends in a machine check had two
       outcomes.
     - low
     - The machine check is entered first and the core halts before the
       handler's first bundle.
     - top-dbg_vote_mcheck
   * - GROUND could name an operator that does not exist, and the halt
       reason was open when several reasons met at one bundle.
     - low
     - Such a GROUND write gets pslverr, and the reasons rank breakpoint,
       watchpoint, step, request.
     - unit-debug, top-dbg_retire, top-dbg_control

Review of the replay window and the late E1 hold
------------------------------------------------

The replay window and the registered picks of the R, E1 and operand
registers were reviewed in the same way after the RTL was written. We
checked each case on the RTL and ran a top-level test that reaches it.
None of the three occurs in the RTL, and the third was a gap in the
specification only. For the first two we also ran the test on a copy of the
RTL with a fault of the kind described put in, and it failed there. These
faulty copies are deliberate test bugs and are not part of the tree.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A mispredict at E1 in replay moved only the write pointer back by
       one, so an entry younger than the branch kept waiting and D issued
       a wrong-path bundle after the redirect.
     - high
     - None needed in the RTL. A redirect at E1 (mispredict or LOOP) already
       sets both pointers to the entry after the branch, found from the
       read pointer and the valid bit of R, so nothing waits. The case
       with two entries waiting behind the branch cannot arise. A branch
       the vote discards unresolved sat in E1, R or D, and issue stops
       while E1 is held, so at most the bundle in R follows it. A branch
       that resolved before the vote had its wrong path dropped then, and
       fetch needs four cycles to deliver the target. The Core pipeline
       note (Replay buffer) now states the rule, and nd_replay_checker
       asserts that no entry waits after any E1 or C redirect. With the
       bundle in R kept on a drop (deliberate test bug) both variants
       fail, and with the read pointer left in place the new assertion
       fires.
     - top-vote_replay_redirect-branch, top-vote_replay_redirect-loop
   * - A held operand whose producer left W during the hold kept the
       uncorrectable flag of the word read in R, which raised a false
       machine check (MCAUSE 4 or 5).
     - medium
     - None needed in the RTL. The flags are cleared at every held edge
       at which the bypass replaces the operand, which is the first edge
       of the hold, before the producer leaves W. The Core pipeline note
       (Bypass) now states this. With the flags kept through the hold
       (deliberate test bug) the test takes machine check 4 at the first
       consumer.
     - top-ecc_hold (holds of one cycle with the producer in W and of
       three cycles from the producer at C, registers and accumulators)
   * - The rule that empties the replay buffer did not name a debug halt or
       a vote ending in a machine check, so RESUME could have replayed
       waiting entries ahead of the bundle at DPC.
     - low
     - None needed in the RTL. Every halt and every trap, the machine
       check of a vote included, restarts fetch from C and empties the
       buffer. The Core pipeline note (Replay buffer) now names both. A
       breakpoint on a replayed bundle finds the buffer drained when the
       replay issues one entry a cycle, because it is done before the
       first replayed bundle reaches C. A hold of E1 by the load-store
       unit in the replay leaves entries waiting there, and waiting
       entries also meet a halt at the boundary after a vote.
     - top-dbg_break (breakpoint on a replayed bundle), top-dbg_vote
       (halts at the boundary after the vote with entries waiting),
       top-dbg_vote_mcheck and top-vote_nomaj (machine check of a vote
       with entries waiting), top-dbg_replay_hold and
       top-dbg_replay_hold-request (a breakpoint and halt requests at the
       bundle ahead of a load held in E1 in the replay, with entries
       waiting), all under the new assertion

Review of three-way checked address generation
----------------------------------------------

The third load-store slot and the cross-slot address generators were
planned after release 1.0, and the plan was reviewed before any RTL was
written by one reviewer who had the requirements and the whole plan. Each
case below held for the plan as reviewed, which was then changed as the
fix column says. The design replaces the in-slot copy pair with its retry
and machine check, which the first two reviews dealt with, and the keep
attributes now sit on the cross-slot generators.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Bundle k with loads on L0 and L1, and a one-cycle flip on L0's AGU
       while L1's lost bank holds E1. L0 took its data from the wrong row
       in the held cycle, the flip was gone by the compare, and k
       committed the wrong doubleword.
     - high
     - The compare covers the address the access used. A grant or
       store-buffer forward in a held E1 cycle uses that cycle's address,
       a mismatch in any E1 cycle sticks until C, and the values of the
       first differing cycle are kept for the vote.
     - top-gen_review-held_bank0 to -held_bank2 and
       top-gen_review-held_sb0 and -held_sb1 (a one-cycle flip in each
       cycle of a held E1, the load served by the bank and by the store
       buffer)
   * - k holds a load on L0 and a store to the same word on L1. The third
       load waited for k's own store, which drains only after k commits,
       so the vote never ended. Without that wait, a third load that
       skipped the store buffer read the old word under an older buffered
       store.
     - high
     - The third only generates and never touches memory. k is replayed
       after the vote, and its load then follows the store-buffer rules
       like any load.
     - top-gen_review-same_store (a same-bundle store to the loaded
       word), top-gen_review-older_store (an older store to the word still
       buffered under a DMA stream)
   * - Four buffered byte stores to one bank under a DMA stream and a
       partial overlap with k's load. The third load waited for four
       drains, and k committed at about cycle 31.
     - high
     - As above. Voting mode holds only the third generation and the
       vote, and the replayed load waits as in the fault-free run.
     - make vote-delay (gen_delay-load, -store and -ext), make
       vote-delay-long (vote_long-gen), top-gen_review-older_store, make
       formal-vote (a_vote_exit with generator votes, a_gen_no_commit)
   * - A flip on bit 31 of L0's AGU turned a DTCM load into an external
       one beside an external load on L1, and the rule on two external
       accesses trapped before the vote. A wrong address on a word with a
       latent double error gave a machine check.
     - high
     - A bundle with an unmarked generator mismatch takes none of its
       exceptions, machine checks, external accesses or watchpoints. It is
       voted and replayed, and the replay raises them from the majority
       side.
     - top-gen_review-misaligned, -denied, -ext_pair and -ecc (the faulty
       address misaligned, MPU-denied, external beside another external
       access, and on a word with a double error),
       top-gen_vote-watch_faulty
   * - The generators could not be named in the register encodings. GROUND
       had no operator codes left, the next FAULTCOUNT and BUCKET
       addresses were GROUND, FLOGSTAT and FLOGWORD0, slot code 7 meant no
       mark in the log, and a 40-bit log value cannot hold an address and
       a pointer.
     - medium
     - New encodings that reuse no address or code of release 1.0:
       FAULTVEC and FAULTPERM bits 21:16, LSBUCKETl, GENCOUNTk, GROUND
       codes 16 to 21, a generator flag in word 2 of a fault-log record
       and words 8 to 10 for its pointer values (doc/traps.rst,
       doc/interface.rst).
     - top-gen_vote-ground (retire and clear of each of the six
       generators over APB), top-gen_vote-flip_agu2 (FAULTVEC, LSBUCKET,
       GENCOUNT and the log record of an L2 generator vote with its
       pointer words), unit-header, unit-debug
   * - The whole-core miter cannot reach a generator vote. An access needs
       a pointer set-up bundle, so a vote lands after step 20, and the
       best depth of any miter task of release 1.0 is 14.
     - medium
     - The generator task may start both copies from one free
       pointer-file state, and its depth and whether a vote lies inside
       it are stated. The voting-exit and retirement proofs include
       generator votes.
     - make formal-miter (the generator task at depth 12),
       make formal-miter-cover-gen (a generator vote at step 15, beyond
       that depth), make formal-vote and make formal-retire (cover
       c_gen_replay at step 19). The free pointer-file start state was not
       built (README, Known issues)
   * - With L0 and L1 both mismatching, L1's third was L0's faulty AGU.
       With the remaining slot's AGU marked, both copies ran again while
       other generators sat idle.
     - medium
     - A generator of a mismatching pair never serves as a third, and any
       other unmarked generator may serve, the first in the order 0 to 5.
       With none left, k is replayed without a mark, and a second
       mismatch of the same access is machine check 7.
     - top-gen_delay-two, top-gen_delay-three (no eligible third),
       top-gen_vote-ground (the AGU of the remaining slot retired, the
       third from the checker in L0), top-gen_delay-three_stuck (machine
       check 7), make formal-vote (a_gen_third)

Closure review
--------------

Once the proofs, the campaign, coverage, timing and the first layouts were
in the tree, they were read again against the specification. Each gap below
was checked on the tree, and the fix column says what was done about it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The bypass proof failed at step 8: an operand that E1 took from a
       committing same-bundle duplicate at C differed from the value W
       wrote for that slot, with no cause found.
     - high
     - None needed in the RTL, where both values are one net. The harness
       made its undriven slot results free after prep, whose optimizer
       had copied each into about eight nets that then became free apart.
       The harness now makes them free before prep, in the bypass and the
       core harness alike, and the unchanged value check holds.
     - top-pair_bypass (the counterexample's bundles, stage by stage,
       under both simulators), make formal-bypass (BMC 12 in make formal),
       make formal-bypass-full (BMC 14)
   * - The bypass value check compared an operand only with the W value of
       the slot that supplied it, so a source that never writes the
       register (a split original, or a marked member with a healthy
       partner) passed it. The free slot results of the harness could also
       change between stages after they were final.
     - medium
     - None needed in the RTL. The checker follows an operand taken from
       E2 to C with its producer's bundle and compares it with the
       register after that bundle's W, with helper checks that the source
       was final and keeps the value on its way. The harness keeps final
       slot results unchanged and marks operators by ground command before
       the core starts. The check after W is bounded at depth 10 (README,
       Known issues).
     - make formal-bypass (task bypass_reg, BMC 10), make formal-testbugs
       (bypass rows, which fail the check after W at step 9),
       top-pair_split and top-fault_errop-stuck with the test bugs applied
       to a copy
   * - The CI depth of the retirement proof held votes but no commit of a
       replayed bundle, and the PC chain missed a bundle committed twice
       with its own PC as next PC, or a bundle lost with nothing after it.
     - medium
     - Every bundle is tagged at its first issue. The valid stages from
       R to C must sit at the replay positions from the head to the read
       pointer, one each, and retiring tags must increase. Both gaps now
       fail within the bound. CI runs depth 22, which holds the commit of
       a replayed bundle.
     - make formal-retire (depth 22), make formal-retire-cover, make
       formal-testbugs (retire rows)
   * - The voting-exit bound held only for votes that start by step 3.
     - medium
     - Proved for every depth by k-induction of length 14, with sequencer
       invariants that are asserted and proved, none assumed.
     - make formal-vote, make formal-vote-cover, make formal-testbugs
       (vote rows)
   * - The fault miter stopped in step 12 of the 30 required, so no
       voted bundle's writes were compared inside the proof.
     - medium
     - A second cut: a table of four paired bundles, one proof task per
       operator class, one kept word a DTCM macro. The ALU task reaches
       depth 14, and a voted bundle's writes are first compared at step
       18, which the reach task finds. Depth 30 is still not reached
       (README, Known issues).
     - make formal-miter (depth 12), make formal-miter-full, make
       formal-miter-sim, make formal-testbugs (miter rows)
   * - The campaign and the sweep forced the MAC lane products only, not
       what the slot delivers for a MAC-class syllable after the
       accumulator adder, extraction, rounding and saturation.
     - medium
     - The MAC-class result of each slot has its own continuously
       assigned net (one-pass results at E3, MUL32 and MAC32 at E4), which
       the testbench forces as net mac.
     - make faults, make vote-sweep, make vote-sweep-marked,
       top-fault_mac-* and top-vote_long-mul32_*
   * - Interrupt nesting depths 1, 6 and 7 were never reached.
     - low
     - The commit covergroups take their values as arguments of sample().
       A test nests all seven priorities with a vote at depth 7.
     - top-irq_nest7, make coverage
   * - The pointer file carries SECDED, but no test put an error in it.
     - medium
     - Single and double errors are put into pointer words at the top
       level, and the model predicts the correction, the count and
       machine check 10.
     - top-ecc_ptr
   * - No DMA read reached outside both TCMs, so DECERR on the slave's
       read channel was never seen.
     - low
     - DMA reads of the unmapped window, alone, as 16-beat bursts and
       back to back with the next transfer in the following cycle.
     - top-dma_hole
   * - The FIR under DMA traffic did not show how long the DMA and the
       scrubber waited at the banks.
     - low
     - A monitor bound into the bank arbiters counts every conflict and
       wait and fails a run in which a DMA request waits longer than the
       proved bound. A second run streams at the slave's full rate into
       the rows the FIR reads.
     - make kernel-fir-traffic, make kernel-fir-dma-full, make unit-banks
   * - nd_vote missed setup by 1.4 ns because every port took the worst
       share of its bus, so a path through the unit was charged twice.
     - medium
     - Every port bit takes its own time from the synthesized nd_top,
       timed by the router's timer. No timing exception was needed.
     - make pnr-budget, make pnr-vote
   * - Hold at BC missed in nd_debug and nd_dtcm, and the core, fetch,
       the commit unit, nd_mem, the interrupt controller and the MPU had
       no layout.
     - medium
     - Hold is repaired in the flow with minimum input delays from the
       launching register. Every unit is laid out, nd_operands with 8 of
       its 64 registers. With one timing mode for both corners, nd_dtcm
       and nd_operands still missed hold at BC by a few picoseconds on
       paths from port to port, because the BC run took the clock latency
       of WC. From the clock tree on, each corner now has a mode of its
       own with its own latency, and every unit meets setup and hold at
       both corners.
     - make pnr (doc/synthesis.rst, Layout constraints and Layout
       results)
   * - .ci/run took 34 minutes against the half-hour aim.
     - low
     - The voting random programs and the kernel flips are targets of
       their own, and make ci starts the proofs and the longest runs
       first.
     - .ci/run (README, Measured results)
