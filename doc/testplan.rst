Top-level test plan
===================

Every top-level test runs one bundle program on nd_top in dv/tb/tb_top.sv
and checks it against the reference model in dv/model, which is written
from these documents alone. The testbench and the tests were written from
the documents, nd_pkg and the port list of nd_top, without reading the RTL
of the units.

Make targets
------------

Every target runs from the top of the tree and writes under build/. SEED
(1 by default) seeds the testbenches, and JOBS, FAULT_CI_JOBS, MITER_JOBS
and PNR_CORES set how many jobs or cores a target takes. A pattern target
(NAME, SEED, KERNEL, UNIT, ID) has one row. The run times are the ones
stated elsewhere in this plan or in the README, most of them taken on a
machine shared with other work. An empty cell means that none is stated.

.. list-table::
   :header-rows: 1
   :widths: 22 52 12 14

   * - Target
     - What it runs
     - In make ci
     - Run time
   * - make ci
     - lint, elab, test, coverage, formal and mutants. The Verilator
       build, the proofs, faults-ci, debug-steps, vote-kernel-flip,
       vote-random, known-rtl, kernel-fir, vkernel-fir, vkernel-fft256
       and the mutants start first, because they run longest. .ci/run
       installs the Python packages, then runs make tools-check and
       ``make -j"$(nproc)" ci``.
     - the target itself
     - 1,273 s through .ci/run on eight cores with nothing else running
       (README)
   * - make all
     - lint, elab and test
     - no
     -
   * - make tools-check
     - fails when Verilator, verilator_coverage, slang, the Verible
       formatter, sby, eqy, yosys, the simulator or synthesis is missing
     - no, .ci/run runs it first
     -
   * - make lint
     - Verilator -Wall with rtl/lint_waivers.vlt and slang, each on the
       shipped and the proof build (lint-verilator-shipped,
       lint-verilator-proof, lint-slang-shipped, lint-slang-proof), and
       the Verible format check of every .sv and .svh file (lint-format)
     - yes
     -
   * - make lint-verilator, make lint-slang
     - Verilator -Wall with rtl/lint_waivers.vlt, or slang, on the shipped
       and on the proof build (lint-verilator-shipped and
       lint-verilator-proof, lint-slang-shipped and lint-slang-proof)
     - yes, through make lint
     -
   * - make elab
     - the elaboration check of synthesis on nd_top, shipped and proof
       build: no latch, loop, undriven or multiply driven net
     - yes
     -
   * - make test
     - top-tests, unit, model-test, agu-rtl, known-rtl, vote-delay,
       vote-delay-stuck, vote-random, vote-marked, vote-kernel-flip,
       debug-steps, faults-ci and formal-miter-sim
     - yes
     -
   * - make top-tests
     - the project simulator's share of the top-level tests, kernels and
       random programs: the names whose CRC-32 is a multiple of SPLIT (2
       by default, SPLIT=1 gives it every test). A kernel variant goes
       with its base kernel.
     - yes
     -
   * - make verilator-tests
     - every top-level test, kernel and random program under Verilator,
       with the bound checkers and coverage built in
     - yes
     -
   * - make verilator-build
     - the one Verilator build that every Verilator run shares
     - yes
     -
   * - make top-NAME
     - one top-level test under the project simulator, the program
       dv/tests/cases/NAME.s with its settings file, or for a name
       NAME-VARIANT the program NAME.s with NAME-VARIANT.args. A test
       listed in dv/tests/cases/known_failures.txt reports its failure
       without failing the target.
     - its share
     -
   * - make vtop-NAME
     - the same under Verilator
     - every test
     -
   * - make random-SEED, make vrandom-SEED
     - the random program of that line of dv/tests/cases/random_seeds.txt
       (randprog.py, the assembler, @label replaced by its address) under
       the project simulator or Verilator
     - its share, every seed under Verilator
     -
   * - make top-random
     - every random program under the project simulator
     - its share
     -
   * - make random-sweep SWEEP="FIRST LAST"
     - the random programs of seeds FIRST to LAST, which need no line in
       the lists, each with the generator options and plusargs of
       SWEEP_OPTIONS, under the project simulator or, with SWEEP_SIM=v,
       under Verilator
     - no
     -
   * - make kernel-NAME, make vkernel-NAME
     - one kernel of dv/scripts/kernels.py, run and checked against its
       reference, with its cycle count. A variant must take the cycle
       count of its base kernel, or at most KERNEL_LIMIT cycles more (24
       for the ground-command runs). The names are those of KERNEL_TESTS,
       the vote-marked variants and fir_traffic and fir_dma_full.
     - its share, vote-marked, kernel-fir, every vkernel-NAME of
       KERNEL_TESTS
     -
   * - make kernels, make vkernels
     - the 18 kernels of KERNEL_TESTS on one simulator
     - vkernels only
     -
   * - make unit
     - every unit testbench under the project simulator, one for each
       dv/unit/*/tb.f and dv/unit/*/tb_*.f (21), and unit-fetch-seeds
     - yes
     -
   * - make unit-NAME
     - one unit testbench: dv/unit/NAME/tb.f, or dv/unit/DIR/tb_NAME.f
       for a name DIR_REST (aslot_proof, axi_mst, core_regfile,
       csr_proof, debug_proof, fma_proof, irq_proof). gen.py of the
       folder, where there is one, writes its inputs first.
     - yes
     -
   * - make unit-header
     - the C register header against the RTL (Register header)
     - yes
     -
   * - make unit-csr_proof
     - nd_top of the proof build over APB. VOTECFG, LEAKPERIOD, FAULTVEC,
       STATUS and ESTATUS are written by CSRW and by the debug unit, and
       votes, clear runs, leak periods, FAULTPERM, the buckets and
       interrupts then show that the bits above bit 7 and the interrupt
       level kept their values.
     - yes
     - 5 s
   * - make unit-fetch-seeds, make unit-fetch-seed-N
     - the fetch testbench with seeds 1 to 20, each in its own folder
     - yes
     -
   * - make vunit-NAME
     - one unit testbench under Verilator with its checkers, cover points
       and line coverage
     - vunit-fma only
     -
   * - make model-build, make model-test
     - the reference model's programs, and the model's own tests, the
       FMA against SoftFloat among them (FMA)
     - yes
     -
   * - make coverage
     - verilator-tests and vunit-fma, merged by dv/scripts/cover_merge.py
       with dv/coverage_exclusions.txt. Fails below 90 % of lines or
       branches and on an unreached bin without a listed reason.
     - yes
     - 2,430 s with two jobs (Coverage)
   * - make debug-steps, make debug-step-KERNEL
     - arf and fft stepped bundle by bundle over the debug port from
       reset
     - yes
     -
   * - make vote-delay
     - vote_multi-clean, then vote_multi-one, -two, -four and -orig
       against its commit cycle, and gen_delay, then gen_delay-load,
       -store, -ext, -two and -three against its own. Fails a delay over
       24 cycles.
     - yes
     -
   * - make vote-delay-long
     - vote_long-clean, then vote_long-fma, -mul32, -mul32_result,
       -mul32_flip, -four, -gen and -gen_fma in the same way
     - no, vote-sweep runs it
     -
   * - make vote-delay-stuck
     - vote_stuck_bit-clean, then vote_stuck_bit and vote_stuck_bit-marked
       against its commit cycles. Fails a vote over 24 extra cycles, and
       for -marked any commit away from its fault-free cycle. Then the
       span of gen_vote-stuck_agu0 to -stuck_chk2 against gen_vote, and of
       fault_agu-stuck_l0 to -stuck_l2 against fault_agu, each in the
       fault-free count.
     - yes
     -
   * - make vote-marked
     - fir_short, arf and fft with each operator they use marked alone (24
       kernel runs) in the fault-free cycle count, then make
       vote-marked-gen
     - yes
     -
   * - make vote-marked-gen
     - fir_short and fft3 with each address generator they use marked
       alone (10 kernel runs) in the fault-free cycle count
     - yes, through make vote-marked
     -
   * - make vote-random, make vote-random-SEED
     - the 15 programs of dv/tests/cases/random_vote_seeds.txt, each with
       the flip or stuck-at that randprog.py --pick chooses
     - yes
     -
   * - make vote-kernel-flip, make vote-kernel-flip-KERNEL
     - arf, fir_short and fft with one flip at each of six placements, at
       most 24 cycles over the fault-free run
     - yes
     -
   * - make vote-sweep
     - vote-delay-long, then one flip on every operator result net in
       every cycle of one loop pass of arf, fir_short, fft and biquad
       (2,280 runs, faults.py --sweep flip) under Verilator with JOBS jobs
     - no
     - 1,866 s with three jobs
   * - make vote-sweep-marked
     - the same placements with the flipped operator marked beforehand,
       in the fault-free cycle count (faults.py --sweep marked)
     - no
     - 1,593 s with three jobs
   * - make faults
     - the fault campaign: 2,000 seeded single injections into arf,
       fir_short, fft and biquad under Verilator (FAULT_SIM) with JOBS
       jobs, all cores by default. Fails on an escape or under 99.9 %
       bit-identical.
     - no
     - 700 s with four jobs
   * - make faults-ci
     - 40 fixed seeds of the campaign with two jobs (FAULT_CI_JOBS)
     - yes
     - 27 s
   * - make kernel-fir-traffic
     - fir and fir_traffic, one 10 Msample/s beam streamed in and out
       through the AXI slave, under Verilator (TRAFFIC_SIM=project for the
       project simulator), against the quiet run, with the bank monitor's
       counts
     - no
     -
   * - make kernel-fir-dma-full
     - the same with the DMA at the slave's full rate over the rows the
       FIR reads (fir_dma_full)
     - no
     -
   * - make formal
     - formal-tcm, formal-retire, formal-commit, formal-miter and
       formal-bypass side by side
     - yes
     - formal-retire took 19 min of the clean CI run (README)
   * - make formal-tcm
     - the TCM arbiters with free requesters: order and wait properties
       by k-induction of length 16, covers of the longest waits to depth
       24, smtbmc Yices
     - yes
     -
   * - make formal-retire
     - exactly-once retirement on tb_core, BMC 20, ABC bmc3 (22 in make
       formal-retire-full)
     - yes
     -
   * - make formal-retire-full
     - the same task at its stated depth, also 22
     - no
     - 18 min 52 s (Proofs, Depths and results)
   * - make formal-retire-cover
     - c_vote_replay, cover 22, smtbmc Yices
     - no
     - 1 min 35 s
   * - make formal-core-full
     - formal-retire-full and formal-retire-cover in one call of the proof
       tool, two jobs
     - no
     -
   * - make formal-commit
     - the vote, vote_cover, reads and reads_cover tasks in one call, four
       jobs
     - yes
     -
   * - make formal-vote
     - a_vote_exit, a_vote_bundle and the a_seq_* helpers on tb_commit,
       k-induction of length 14, smtbmc Bitwuzla
     - yes
     - 1 min 14 s
   * - make formal-vote-cover
     - the vote covers, cover 16, smtbmc Yices
     - yes
     - 18 s
   * - make formal-reads
     - a_read_checked and a_shadow_state, k-induction of length 5, smtbmc
       Bitwuzla
     - yes
     - 18 s
   * - make formal-reads-cover
     - c_read_trapped and c_read_closer, cover 8, smtbmc Yices
     - yes
     - 9 s
   * - make formal-bypass
     - f_bypass_writer, f_bypass_commit and f_bypass_late on the bypass
       harness, BMC 12, smtbmc Bitwuzla
     - yes
     - see Operand bypass
   * - make formal-bypass-full
     - the same at BMC 14
     - no
     - see Operand bypass
   * - make formal-bypass-cover
     - the bypass covers, cover 14, smtbmc Yices
     - no
     -
   * - make formal-miter
     - the narrow miter tasks ci_alu, ci_shf, ci_mac and ci_fma at depth
       12 (MITER_CI_DEPTH), smtbmc Yices, four jobs (MITER_JOBS), a
       time-out of 7,200 s a task
     - yes
     - 22 min 12 s with two jobs (Fault miter, Runs)
   * - make formal-miter-setup
     - the miter's folder under build/formal/miter: a copy of nd_stbuf.sv
       with $onehot spelled out, which the formal reader lacks, and
       miter.sby with the depths, engines, time-out and paths filled in.
       Every miter proof target runs it first.
     - yes, through make formal-miter
     -
   * - make formal-miter-full
     - full_alu, full_shf, full_mac and full_fma at depth 30 with ABC
       bmc3, and the reach task (depth 24, a failure expected), a time-out
       of 7,200 s a task
     - no
     - times out (Fault miter, Runs)
   * - make formal-miter-wide
     - wide_alu, wide_shf, wide_mac and wide_fma, the whole program table
       at depth 12, smtbmc Yices
     - no
     - never run
   * - make formal-miter-cover
     - the six miter covers, each on its own, cover 40
     - no
     - never run
   * - make formal-miter-sim
     - the miter harness under the project simulator, a random program and
       one operator forced to random values, seed SEED
     - yes
     -
   * - make formal-full
     - formal-tcm, formal-core-full, formal-commit, formal-miter-full and
       formal-bypass-full
     - no
     -
   * - make formal-testbugs
     - every row of dv/formal/testbugs.tsv (15) on a copy of the tree,
       which must fail its proof on an assertion
     - no
     -
   * - make mutants, make mutant-ID
     - every row of dv/mutants/mutants.tsv (53) on a copy of the tree
       against the test it names
     - yes
     -
   * - make mutants-ci
     - the rows of the units in MUTANT_UNITS, today all eleven
     - no, make ci runs every row
     -
   * - make synth
     - nd_top with the RAM macros at the ASAP7 slow corner, built for
       2,700 ps and timed at 3,125 ps, with the address-generator check
       of the netlist and the report by unit
     - no
     -
   * - make synth-mem, make synth-fma, make synth-debug
     - nd_mem with the address-generator check, one nd_fma, and nd_debug
       with the top-level port delays, each alone
     - no
     -
   * - make netlist-mem
     - synth-mem, then the address-generator test on the nd_mem netlist
       with the ASAP7 cell models
     - no
     -
   * - make agu-rtl
     - the address-generator test of nd_mem on the RTL: a flip and a
       stuck-at on each of the six generators, voted on a third and
       replayed
     - yes
     -
   * - make netlist-top
     - synth and known-rtl, then the nd_top netlist from X with every
       output checked, and fir_short loaded through the AXI slave, whose
       output and cycle count must equal those of known-rtl
     - no
     -
   * - make known-rtl
     - the same two runs on the RTL
     - yes
     -
   * - make pnr
     - pnr-UNIT and then pnr-eqv-UNIT for each of the 24 layout units
     - no
     -
   * - make pnr-budget
     - nd_top with the layout units kept, and the time of each of their
       port bits, written to pnr/budgets.tcl
     - no
     -
   * - make pnr-syn-UNIT
     - nd_UNIT alone with pnr/unit.sdc, with its synthesis stages
     - no
     -
   * - make pnr-UNIT
     - pnr-syn-UNIT, then the stock OpenROAD flow to the end with
       PNR_CORES cores (3 by default) and pnr/check_layout.py on its
       reports
     - no
     -
   * - make pnr-eqv-UNIT
     - the routed netlist of nd_UNIT against its RTL in the equivalence
       checker
     - no
     -
   * - make pnr-done-UNIT
     - pnr-UNIT, then pnr-eqv-UNIT in a make of its own. make pnr runs it
       for every layout unit.
     - no
     -
   * - make selftest
     - sw/boot.s assembled into build/sw/selftest.img
     - no
     -
   * - make selftest-gen
     - the self-test written again with the reference model's signatures
     - no
     -
   * - make selftest-cycles
     - selftest_boot from reset, and its length
     - no
     -
   * - make synth-lane
     - one MAC lane alone, a flat netlist
     - no
     -
   * - make selftest-coverage
     - synth-lane, selftest_boot with +LANE_TRACE, and the stuck-at
       coverage of lane 0 of A0 under its operands with kyupy
     - no
     - a few minutes with numba (:doc:`selftest`)
   * - make clean
     - removes build/
     - no
     -

Runs for release 1.1.1
----------------------

Release 1.1.1 corrects release 1.1: the restart of fetch after a clear
(commits adbe49c, a6c0f18, and 1c83766 and 5e68c2f for the saved loop
lines), CSRW in the proof build (3f648bb, 6345d27), rst_ni timed at the
top, and the budgets of every instance of a repeated unit. Every run below
was made with seed 1, on the machine shared with other work, so their
times are no measure of a quiet machine.

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - Run
     - Commit
     - Result
   * - make ci through .ci/run, in a fresh clone with an empty HOME
     - 9e0da09
     - passed in 1,067 s and 110 CPU-minutes on eight cores, with
       synthesis and the layout run beside it. Lines 98.8 %, branches
       97.3 %, 149 of 153 cover bins, 431 coverage runs, no known
       failure, 71 of 73 mutants caught and 2 waived, every proof of make
       formal passed, make vote-kernel-flip 21 or 22 extra cycles in all
       18 runs
   * - make ci through .ci/run, in a fresh clone with an empty HOME and
       nothing else running
     - 6d829c8
     - passed in 878 s and 112 CPU-minutes, with the figures of the run
       on commit 9e0da09
   * - make ci through .ci/run, on the tree with the restart of a clear
       but before the saved loop lines were kept
     - 6dc9d9d
     - failed in make vote-kernel-flip: 14 of 18 runs 25 cycles over the
       fault-free count (the vote 12 and the clear's restart 13), against
       the limit of 24. Keeping the saved loop lines across that restart
       mended it
   * - make faults JOBS=3, make vote-sweep JOBS=3 and make
       vote-sweep-marked JOBS=3, side by side after the CI run
     - 9e0da09
     - all passed. The campaign: 2,000 bit-identical, 1,091 voted, 907 on
       generators (668 live, 315 voted, 239 masked), 1,132 s. The sweep:
       2,480 runs, every operator placement at most 22 extra cycles and
       every generator placement at most 23, 1,157 s, with make
       vote-delay-long first (10, 10, 10, 10 and 11 cycles, 13 and 13 for
       the generator votes). The marked sweep: the fault-free count in all
       2,480 runs and in the 49 marked fault-free runs, 1,229 s
   * - make netlist-top, with make synth before it
     - 9e0da09
     - passed, 391,009 cells, worst slack +151.2 ps at 3,125 ps with
       rst_ni timed (+695.0 ps on its worst path), the generator check
       passed, and 64 FIR outputs right in 2,123 cycles as on the RTL,
       142 s
   * - make pnr-budget, then make -k -j3 pnr PNR_CORES=2
     - 9e0da09, budgets committed as 5eeff26
     - all 24 units meet every check and their routed netlists are equal
       to their RTL, 15.6 minutes (doc/synthesis.rst, Layout results)
   * - make pnr-budget and every make pnr-done-UNIT
     - 0e92e32 and c7ff450
     - 23 units met every check, nd_lsu missed setup by 75.7 ps at WC
   * - make selftest-cycles
     - 9e0da09
     - passed, the bundle after the self-test commits in cycle 24,611
   * - make unit-csr_proof, before the CSRW mend and after it
     - b57c1bf with the bench, and 49eb294
     - 18 checks failed before (FAULTPERM 0x10 after one vote, among
       others), none after (453 passed)
   * - the clear_run and clear_gen tests under both simulators, before
       the restart of a clear and after it
     - b57c1bf with the tests, and a6c0f18
     - before, the clear_run tests took machine check 2 or wrote from the
       wrong slot, and the clear_gen variants and clear_gen_loop used the
       faulty generator's address without a vote. clear_gen,
       clear_gen_replay and clear_gen_write passed before as well, the
       last by design (a FAULTVEC write in the clearing bundle). All pass
       after
   * - make formal-commit, formal-retire and formal-bypass, and on the
       CSRW mend make formal-miter and formal-miter-sim as well
     - a6c0f18 and 49eb294
     - all pass. The ALU task of formal-miter stopped once with a crash
       of the proof front end and passed when run again

Not run for release 1.1.1:

- make formal-full, make formal-miter-wide and make formal-testbugs.
- make synth-mem, make netlist-mem, make selftest-coverage, make
  kernel-fir-traffic, make kernel-fir-dma-full and make random-sweep.

Runs for release 1.1
--------------------

Every run below was made with seed 1. The clean CI run was made on commit
c131d87. The release differs from it in documents, and in the layout
constraints and the layout part of the Makefile (commit bbd6ef9), which
CI does not use. The other runs were made on the
commits named, on the machine shared with other work unless the row says
otherwise, so their times are no measure of a quiet machine.

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - Run
     - Commit
     - Result
   * - make ci through .ci/run
     - c131d87
     - passed in a fresh clone with an empty HOME and nothing else running,
       1,392 s and 176 CPU-minutes on eight cores. Lines 98.8 %, branches
       97.3 %, 149 of 153 cover bins, 416 coverage runs, no known failure,
       71 of 73 mutants caught and 2 waived, every proof of make formal
       passed (the retirement proof in 5 minutes, the bypass proof in 17,
       the five miter tasks side by side in 8)
   * - make faults JOBS=3, make vote-sweep JOBS=3 and make
       vote-sweep-marked JOBS=3, side by side after the CI run
     - c131d87
     - all passed. The campaign: 2,000 bit-identical, 1,091 voted, 907 on
       generators (668 live, 315 voted, 239 masked), 1,341 s. The sweep:
       2,480 runs, every operator placement at most 12 extra cycles and
       every generator placement at most 13, 1,388 s, with make
       vote-delay-long first (10, 10, 10, 10 and 11 cycles, 13 and 13 for
       the generator votes). The marked sweep: the fault-free count in all
       2,480 runs and in the 49 marked fault-free runs, 1,448 s
   * - make netlist-top, with make synth before it
     - c131d87
     - passed, 388,404 cells, worst slack +105.5 ps at 3,125 ps, the
       generator check passed, and 64 FIR outputs right in 2,123 cycles as
       on the RTL, 220 s
   * - make selftest-cycles
     - c131d87
     - passed, the bundle after the self-test commits in cycle 24,611
   * - make formal-core-full, alone after the runs above
     - c131d87
     - passed, exactly-once retirement holds to depth 22 (984 s), and
       the covers reached c_gen_replay at step 19 and c_vote_replay at
       step 21 (331 s)
   * - make pnr-done-operands PNR_CORES=3, second attempt
     - bbd6ef9
     - passed, setup +125.7 ps at WC and +229.6 ps at BC, hold +62.3 ps
       and +24.9 ps, no DRC violation, routed netlist equivalent, 440 s
   * - make synth
     - 5277c2a
     - 388,404 cells, 54,460 registers, worst slack +105.5 ps at 3,125 ps.
       A first build on the tree before the timing fix missed by 167.3 ps
       over 95 endpoints (:doc:`synthesis`)
   * - make pnr-budget, then make pnr-done-UNIT for 15 units
     - c57ab34 and eb5ab51
     - 14 units meet every check and their routed netlists are equal to
       their RTL. nd_operands missed setup at WC by 209.4 ps in this first
       attempt
   * - make formal-retire, formal-vote, formal-reads, formal-tcm,
       formal-bypass, each alone
     - the proofs branch of this tree
     - all pass (Proofs, Depths and results)
   * - make formal-testbugs, by row
     - the same
     - the 14 retirement, vote, read and generator rows fail as they
       should, the two bypass and two operator miter rows were not run
   * - make formal-miter, formal-miter-full (generator task),
       formal-miter-cover-gen, formal-miter-sim with generator faults
     - the miter branch of this tree
     - Fault miter, Generator task
   * - make mutants
     - the mutants branch of this tree, and in CI
     - 71 of 73 caught, rows 66 and 73 waived
   * - faults.py --sweep flip and --sweep marked with --part generators,
       project simulator, three jobs
     - the campaign branch of this tree
     - all 200 placements bit-identical, voted once and at most 13 extra
       cycles, and with the generator marked the fault-free count in all
       200 (Fault campaign and recovery sweep, Generator faults)
   * - make faults-ci
     - the same
     - 40 bit-identical, 23 voted, 16 on generators
   * - make vote-delay-stuck, and every gen_modes, gen_delay, fault_agu
       and gen_vote test under both simulators
     - the tbfix branch of this tree
     - all pass. The new GROUND landing check of gen_modes-ground ran under
       the project simulator only before the CI run

Not run for release 1.1, or not to its target:

- make formal-bypass-full, make formal-miter-wide and the two bypass and two
  operator miter rows of make formal-testbugs.
- The fault miter at depth 30. Every task stops at 12.
- The layouts of the nine units whose ports did not change, make
  synth-mem, make netlist-mem and make selftest-coverage (the MAC lane is
  unchanged).
- make kernel-fir-traffic, make kernel-fir-dma-full and make random-sweep.

Runs for release 1.0
--------------------

Every run below was made with seed 1 and is recorded with its commit and
result. The release commit is 43922ba. Commit 2c67fb1 has the same syn/,
pnr/ and synthesized RTL, and its rtl/ differs only in the bypass checker,
which is not synthesized. The row of make ci stands for every target that
make ci runs.

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - Run
     - Commit
     - Result
   * - make ci through .ci/run
     - 43922ba
     - passed in a fresh clone with an empty HOME, 2,334 s with make faults
       and proofs beside it. Lines 98.7 %, branches 97.1 %, 127 of 131 cover
       bins, 349 coverage runs, 53 mutants caught and 1 proved equivalent,
       every proof of make formal passed
   * - make pnr
     - 2c67fb1
     - passed, 24 units routed with no DRC violation, setup and hold met at
       WC and BC in every unit, every routed netlist equivalent to its RTL,
       1,802 s with make -j5 pnr PNR_CORES=1
   * - make faults
     - 43922ba
     - passed, 2,000 injections bit-identical (1,473 voted, 410 on the MAC
       result), 0 machine checks, 0 escapes, 1,133 s with 4 jobs. Also
       passed on 2c67fb1 with the same figures
   * - make selftest-coverage
     - 2c67fb1
     - passed, 100.00 % of 3,720 testable faults, 91.72 % of 4,056, 96 s
   * - make synth
     - 2c67fb1
     - passed, 329,684 cells, worst slack +62.4 ps at 3,125 ps, the
       address-generator check passed, 122 s
   * - make netlist-top
     - 2c67fb1
     - passed, 64 FIR outputs right in 2,123 cycles as on the RTL, 149 s
   * - make formal-full
     - not run
     - make formal-miter-full is known to time out (below). make
       formal-bypass-full passed in 19 min on the tree of the bypass check
       after W before its merge, not on the release commit
   * - make formal-miter-wide
     - not run
     - never run (below)
   * - make vote-sweep
     - not run
     - last run on 3465e62
   * - make vote-sweep-marked
     - not run
     - last run on 3465e62
   * - make kernel-fir-dma-full
     - 43922ba
     - passed, 3.878 useful MACs a cycle, 3,331 core/DMA conflicts, DMA wait
       2,818 cycles, longest 1, 312 s
   * - make formal-testbugs
     - 2c67fb1 and 43922ba
     - all 15 rows killed. The 13 retirement, vote, read and miter rows ran
       on 2c67fb1, the 2 bypass rows on 43922ba, which fail f_bypass_writer
       at step 5 and f_bypass_reg at step 9
   * - make kernel-fir-traffic
     - 43922ba
     - passed, 3.878 useful MACs a cycle, 162 core/DMA and 836 core/scrubber
       conflicts, DMA wait 148 cycles, longest 1, 795 s
   * - make selftest-cycles
     - 43922ba
     - passed, 20,884 cycles from the CALL, 49 s
   * - make formal-bypass-cover
     - not run
     - a run made before the check after W was merged was stopped at
       step 10 (Check after W)
   * - make formal-miter-cover
     - not run
     - never run (below)

Not run for the release, or not to its target:

- The fault miter at depth 30. make formal-miter-full timed out in step
  14 on the ALU task after 75 minutes and in step 13 on the shifter task,
  the MAC task reached depth 13 alone, and the FMA task has not been run
  past the CI depth of 12 (Fault miter, Runs). make formal-full therefore
  fails on its miter time-outs.
- make formal-miter-wide has never been run. In the engine trial the wide
  ALU task had not finished step 11 after 5 minutes. Loads, stores,
  branches and CSR accesses under a fault are otherwise checked only in
  make formal-miter-sim.
- make formal-miter-cover has never been run, so the cover of a cleared
  mark is not reached in the proof.
- make formal-bypass-cover is not part of make formal-full and was not
  run to its end. A run stopped at step 10 reached every cover but a
  marked split duplicate followed to W (Check after W), and that case
  rests on simulation.
- Exactly-once retirement is bounded at depth 22 (depth 20 in CI since
  the third load-store slot). The core harness is too large for
  induction.
- A layout of the whole design. make pnr lays out 24 units, nd_operands
  with 8 of its 64 registers. With a timing mode for each corner, every
  unit meets setup and hold at WC and at BC (:doc:`synthesis`, Layout
  results). The read mux of the full register file
  and the logic between the sub-units of nd_core, nd_commit and nd_mem are
  not laid out (README, Known issues).
- make selftest-coverage grades lane 0 of A0 only, and its 95 % target
  holds over the faults that can be detected (README, Known issues).
- make netlist-mem, make synth-mem, make synth-fma, make synth-debug and
  make pnr-budget are not among the runs above. make synth repeats the
  address-generator check of make synth-mem on the nd_top netlist, and
  make pnr lays out with the committed pnr/budgets.tcl.
- Directed tests at seeds other than 1 (Not covered yet), every test
  under the project simulator (SPLIT=1), and the campaign under the
  project simulator (faults.py --sim project).
- Only the FMA unit testbench runs under Verilator, and the other unit
  testbenches run under the project simulator only (README, Known
  issues).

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
   whole DTCM is compared with the model, and so is every word of the AXI
   memory model. The DTCM is read from its macros, with every check bit
   verified, unless the test loads through the AXI slave or its +ECCn
   settings leave errors in the DTCM. Those tests read it back through the
   slave, which answers a word with an uncorrectable half with an error.
   +READBACK=axi or backdoor chooses either way for one test.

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
                                    delays, pairs of reads with the second
                                    AR right after the first, response ID,
                                    rlast and stability checks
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
                                    register, accumulator or pointer-file
                                    words, before fetch or after a commit
dv/tb/tb_fault_inject.sv            flips and stuck-ats on operator and
                                    address-generator results, a timed DMA
                                    write, the store machine check handed to
                                    the model, external access counts
dv/tb/tb_irq_check.sv               interrupt schedules and the doorbell
                                    word, the request at every boundary,
                                    the source taken and the entry timing,
                                    the order of entries and returns
dv/tb/tb_replay_watch.sv            tagged bundles followed through E1 over a
                                    vote and its replay, replay entries
                                    still waiting at a debug halt
dv/tb/tb_dma_hole.sv                DMA reads of the unmapped window beside
                                    mapped reads, checked against the model
dv/tb/tb_meet_dma.sv                DMA and debug accesses timed against a
                                    load, the commit of a store, a buffered
                                    store, a debug write and fetch
dv/tb/tb_meet_soft.sv               soft resets over every beat of DMA
                                    bursts with a master transfer held open
dv/tb/tb_halt_ext.sv                halt requests that find an AXI master
                                    transfer open, followed to the halt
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
+ECC0 to +ECC9=SPACE:ADDR:BITS     error in itcm, dtcm, reg, acc or ptr
[:PC]                              (ADDR 8 * kind + register for ptr),
                                   before fetch, or after the first commit
                                   of PC
+LOAD=axi                          image loaded through the AXI slave
+INJ0 to +INJ3=MODE,NET,SLOT,      flip, flip2 (two cycles) or stuck on
VALUE,MASK,PC[,N]                  alu, shf, lane0, lane1, mac, fma, fmaflags
                                   (arithmetic slot) or agu0, agu1
                                   (load-store slot), model told for
                                   execution N of bundle PC, or not with -.
                                   fmaflags is matched on the FMA result
                                   and forces only the bits of MASK. hold
                                   keeps only the bits of MASK at VALUE,
                                   and the model is told on alu and shf.
                                   A flip on alu or shf waits for VALUE in
                                   a cycle in which a syllable of that
                                   class leaves E1 (e1_valid)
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
+IRQ_ORDER=LIST                    handler entries (eN for source N) and
                                   returns (rN) in order, read from the
                                   model's IRQACT after every step
+DMA_HOLE=DELAY,ADDR               pairs of DMA reads, one of them in
                                   0x1_0000 to 0x1_FFFF, from DELAY cycles
                                   after fetch starts, mapped beats from the
                                   ITCM and from DTCM doubleword ADDR up
+DUMP=FILE                         DTCM as read back, in the image format
+DBG=FILE                          debug script from the cases folder
+HOLD_FETCH                        fetch_enable_i stays low until the debug
                                   script raises it
+NO_MODEL                          the trace is followed but not compared
                                   with the model, and neither is the DTCM
                                   at the end (see :doc:`selftest`)
+EXPECT_WORDn=ADDR,VALUE           word ADDR (n 0 to 15) must have been
                                   stored last with VALUE, from the trace
+LANE_TRACE=FILE, +LANE_SLOT=N,    lane inputs in every cycle and the
+LANE_INDEX=L                      operands of every committed MAC-class
                                   syllable of the slot, for make
                                   selftest-coverage
+DBG_STORES=T,H                    at least T debug TCM accesses wait for a
                                   buffered store to their doubleword, and
                                   at least H DCTRL.HALT writes find the
                                   store buffer holding a store
+APB_GAP=N                         at most N idle cycles before an APB
                                   transfer (7 by default)
+HALT_EXT=N                        at least N DCTRL.HALT or SOFTRESET writes
                                   find a master transfer open while the
                                   core runs. From each write's setup phase
                                   to the halt on the trace, the transfer
                                   must get exactly one response, no new
                                   request may start, and exactly one
                                   bundle may commit or trap
+REPLAY_TAGS=SLOT,BASE,            ALU results BASE + n of that slot tag
+REPLAY_WAITING=N                  bundle n in E1, and at least N debug
                                   halts at C in a replay must find replay
                                   entries still waiting
+CYCLE_LOG=FILE                    PC and cycle of every commit, counted
                                   from the first commit
+CYCLE_BASE=FILE, +CYCLE_SAME      the same commits as in FILE, each vote
                                   within +MARK_LIMIT extra cycles (24),
                                   or with +CYCLE_SAME the cycles of FILE
                                   at every commit and no vote
+MEET_LOAD=ADDR,TRIGGER,LOAD,REG   after the jth commit of TRIGGER, a DMA
[,debug]                           write of doubleword ADDR j % 16 cycles
                                   later, or with debug a TCMDATA write of
                                   its low word. The doubleword load at
                                   LOAD into REG and REG + 1 must return the
                                   old or the new doubleword while the write
                                   is in flight, and the new one once it is
                                   answered. Both outcomes must be seen
+MEET_STBUF=ADDR,TRIGGER,N         after the jth commit of TRIGGER, a store
                                   to ADDR, a DMA read (j even) or write (j
                                   odd, bytes 5:4 alone in every other one)
                                   of ADDR j % 8 cycles later. The read must
                                   see the store and the program's later
                                   load the write on top. At least N
                                   accesses must wait in the bank arbiter.
[,STORE,SPAN,MEETS[,debug]]        With STORE, TRIGGER is a bundle some
                                   cycles ahead of the store at STORE, and
                                   access j starts (j / 4) % SPAN cycles
                                   after the line of TRIGGER in the trace. In
                                   turn it is a DMA read, full write, read
                                   and write of bytes 5:2, or with debug a
                                   TCMDATA read and write of the low word.
                                   Its first cycle at the DTCM arbiter is
                                   counted from the commit of the store. An
                                   access that arrives in the commit cycle or
                                   before it may see the old or the new word
                                   and may land under or over the store, each
                                   whole. A later read must see the store and
                                   a later write land on top. Every kind must
                                   arrive MEETS times in the commit cycle and
                                   MEETS times in the cycle the store enters
                                   the buffer, and writes in the commit cycle
                                   must land both ways
+MEET_DEBUG=ADDR,PASSES            a TCMDATA write of the low word of ADDR
                                   and a DMA write of ADDR, the DMA from six
                                   cycles ahead to six behind, with four
                                   strobe patterns. Each write must land
                                   whole, both orders must be seen, and the
                                   bank arbiter must keep the rule of
                                   :doc:`interface` (Requests on one
                                   resource)
+MEET_ITCM=PATCH,TRIGGER,SYNC      after the jth commit of TRIGGER, a DMA
                                   write j cycles later gives both syllables
                                   of the bundle at PATCH the immediate
                                   0x100 + j. It must be answered before the
                                   SYNC bundle at SYNC commits, and the
                                   model runs the new bundle after it
=================================  ==========================================

While rst_ni is low we check in every cycle after the first edge that
s_axi_awready, s_axi_wready, s_axi_arready and pready are low and that no
valid output is high. After a reset in mid-run the image is loaded again,
because the store buffer is dropped by the reset (:doc:`memory`).

Tests
-----

The kernels run on the same testbench and are described with their
programs. The fault and review tests at the end of the table use
tb_fault_inject.sv.

.. list-table::
   :header-rows: 1
   :widths: 22 64 14

   * - Test
     - Covers
     - Review
   * - arith_alu
     - Every two-operand ALU opcode (ADD, SUB, their saturating and lane
       forms, AND, ANDN, OR, XOR, MIN, MAX and the compares) on corner
       operands, then ABS, ABSS, SEL and LUI, and the immediate forms at
       the limits of the 18-bit immediate, as same-bundle pairs on rotating
       slots.
     -
   * - arith_alu-dma_decerr
     - The same with a doubleword DMA write to 0x1_8000, in the unmapped
       window, 30 cycles after fetch starts, which must get DECERR.
     -
   * - arith_shift
     - SLL, SRL, SRA and ROR on 32 bits and on lanes, the saturating SLLS
       and SLLS2, by register and by immediate amounts, then CLZ and CLS.
     -
   * - arith_mac
     - MUL, MUL2Q, MUL32 and CMULQ on corner operands with the unsigned
       and Q31 controls, then MAC, MAC2S, MAC32, CMACR and CMACI into the
       accumulators with the zero and negate controls, ACCW and 40-bit
       saturation, and EXTR with each rounding and saturation setting,
       read back with ACCR and ACCRH.
     -
   * - arith_mul32
     - MUL32 on unsigned low halves and with Q31, consumers at distance
       one to four, back-to-back MAC32 on one slot beside MAC and CMULQ,
       and a split MAC32 pair whose duplicate comes four bundles late.
     - 15
   * - arith_flags
     - The sticky saturation flag: set by a saturating pair and kept, a
       CSRW to FLAGS ORed with the flags of its own bundle, a split
       original that sets nothing until its duplicate commits, and each
       saturating opcode alone (SUBS, ADDS2, SUBS2, SLLS, SLLS2, CMULQ,
       MUL32 with Q31, MAC32 and EXTR).
     -
   * - pair_split
     - Split pairs at distance one to three, an in-place split ALU pair and
       an in-place split accumulating MAC, overlapping pairs, same-bundle
       pairs feeding the next bundle, an entry reused right after its
       close, a pair across a loop back edge, and every slot order, same
       bundle and split.
     - 1
   * - pair_bypass
     - A duplicate in A0 that commits at C while a reader in E1 takes its
       result, with a load-use bubble in E3. The same pair read one to five
       bundles behind, behind load-use bubbles, as store data and by the B
       slot, and with the original and then the duplicate marked (Proofs,
       Operand bypass).
     -
   * - sched_rules
     - Each schedule rule broken once per operand kind: rule 1 on
       arithmetic, accumulator, load-store and B-slot operands, rule 2 on
       a live entry, rule 3 on a duplicate without a matching entry and
       rule 4 on RefFU naming its own slot. Also the lowest slot deciding
       TVAL, two writes of one register (illegal syllable) and the legal
       close and reopen of an entry in one bundle. Each trap resumes past
       its case (35 traps).
     -
   * - sched_depth
     - Pairs open across traps: a handler that reads and writes a register
       unchecked at depth 0, a duplicate in a handler for an entry of depth
       0, RTE with a pair open at its own depth, and TRFDROP of the
       interrupted depth.
     - 5, S6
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
   * - stbuf_dma
     - DMA reads and writes, full and narrow, of a word whose store has
       just committed, swept over eight cycles while loads of other rows
       keep the store in the buffer. The read sees the store and the
       write lands on top (+MEET_STBUF).
     -
   * - stbuf_meet
     - DMA reads, full writes and writes of bytes 5:2 of a word that reach
       the DTCM arbiter from four cycles before the commit of a store to
       the word to five after it, the commit cycle and the cycle the store
       enters the buffer among them. The loads behind the store use
       another bank in the first 40 passes and the store's bank in the
       last 40, so the bank is free or busy at the commit. An access from
       the entry on sees the store or lands on top, an earlier one gives
       either order, each whole (+MEET_STBUF with STORE).
     -
   * - stbuf_meet-debug
     - The same with TCMDATA reads and writes of the stored word, from five
       cycles before the commit to four after it.
     -
   * - dma_load
     - A DMA write of a doubleword swept over a core load of it. The load
       returns the old or the new doubleword whole (+MEET_LOAD).
     -
   * - dma_load-debug
     - The same with a TCMDATA write of the low word.
     -
   * - dma_itcm
     - DMA writes of a bundle ahead of fetch, swept over the fetch of its
       line. The new bundle runs after SYNC (+MEET_ITCM).
     -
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
   * - dma_hole
     - DMA reads of the window 0x1_0000 to 0x1_FFFF while a load and store
       loop runs: one beat, 16 beats, four narrow beats from an unaligned
       start, an alias with address bits 31:18 set, and the last
       doubleword of the window. Each read is paired with another whose AR
       comes in the cycle after the first handshake, a mapped ITCM or DTCM
       read or a second window read, in both orders, so a window read
       also arrives while an eight-beat DTCM burst is in flight. Every
       window beat must answer DECERR with zero data, every mapped beat
       OKAY with the model's word, and rid and rlast must match. A burst
       that starts mapped and runs into the window would cross a 4 KiB
       boundary, which AXI forbids, so none is made.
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
   * - ecc_ptr
     - Pointer-file errors. P2 and M3 with one bad bit before fetch are
       read as zero, and M6 with one bad bit right before a post-modify
       load gives the right address. Each counts once in ECCCOUNT, read
       some bundles after the error, and the word holds a clean codeword
       at the end. M2, L4 and P7 with two bad bits before fetch, and P1
       and L3 with two bad bits in mid-run, give machine check 10 at the
       first use (post-modify, PGET, an offset load, a circular update),
       and the handler rewrites the word and returns. P7 is written by
       PSETI before its first use and B5 is never used, so neither traps.
     -
   * - ecc_hold
     - Double-bit errors in r5, r9, a3 and a5, each overwritten by a
       producer and then read in R by a consumer that is still too close
       to see the new value there. The load-store unit holds the consumer
       in E1 while the producer passes W: for one cycle with the producer
       in W (two loads on one bank), or for three cycles from the producer
       at C (a load three bundles behind a store to its word). The consumer
       must take the producer's value and raise no machine check.
     - R2
   * - probe_bslot
     - CSRW right after each producer class (a pair, MUL32, a DTCM and an
       external load, PGET, a split pair) with the value read back, then
       JR, CALL, a conditional branch and a loop count on fresh values,
       with the ALU of A1 marked.
     -
   * - probe_ecc_bypass
     - Double-bit errors in r5 and a3, each overwritten before any read
       and then read while the new value is still in flight, so no machine
       check may follow (ACCW under CtlZero does not read a3).
     -
   * - probe_ecc_count
     - A single-bit error in r5 read only on the wrong path behind a taken
       branch, which must not count in ECCCOUNT, then one used read, which
       counts once.
     -
   * - probe_ecc_dtcm
     - Single and double errors in one DTCM table: corrected loads, a word
       store over a double error read from memory and from the store
       buffer, a byte store merged into a word with a single error, and a
       load of the clean half beside a double error.
     -
   * - probe_ecc_itcm
     - A double-bit error in the ITCM word of the first loop-body bundle,
       which takes machine check 3. The handler logs MCAUSE and EPC.
     -
   * - probe_erropc
     - The ALU of A0 stuck and marked before its first use. Same-bundle
       pairs in both orders, split originals and duplicates on A0, and a
       store and a branch on a same-bundle result, each with its consumer
       0 to 5 bundles behind, with no hold, behind an external load and
       behind a bank conflict.
     -
   * - probe_erropc_mac
     - Both MAC lanes of A0 stuck and the MAC of A0 marked before use: an
       accumulator chain with the original marked, split accumulating pairs
       with the duplicate marked and consumers at once, a split MUL32 with
       an external load between its halves, and MAC32, CMULQ and MUL32 on
       the marked slot with healthy partners.
     -
   * - probe_ext_dtcm
     - An external load followed by a DTCM load, with circular and
       post-modify addressing, in a two-bundle loop body and without the
       loop.
     -
   * - probe_ext_trap
     - SLVERR on an external load and on a store, then external stores in
       a bundle with a schedule violation, in a TRAP bundle, behind a
       misaligned load and beside a second external access, each of which
       traps. Last, a store and a load of one external word.
     -
   * - probe_ext_wait
     - A DTCM load in the bundle that waits in E1 for an external load,
       with one and with both load-store slots on the DTCM.
     -
   * - probe_extuse
     - Consumers of an external load at distance 3, 4 and 5, a store of an
       externally loaded word and a branch on one. It has no settings
       file.
     -
   * - probe_holds
     - MUL32, CMULQ, MUL and ADD pairs with an external load, an external
       store or a bank conflict holding the pipeline before the operation
       or before its consumer, 0 to 5 bundles away, and split MUL32 pairs
       across each kind of hold.
     -
   * - probe_loop_branch
     - An exit branch in the last bundle of a loop body, taken in the
       fourth pass, with a cold and with a trained BTB, a TRF entry closed
       and reopened in one bundle ahead of a one-bundle loop, a nested
       one-bundle inner loop with a branch out of the outer body, and CALL
       in the last bundle of a body. It has no settings file.
     -
   * - probe_mark_trap
     - A split pair open over a TRAP whose handler marks the duplicate's
       ALU, and one whose handler marks the original's ALU. FAULTVEC is
       read at the end.
     -
   * - probe_ptr_flush
     - Post-increments behind a trap at C, behind SYNC and behind CSRW,
       each with a reader right behind it, a post-increment on the wrong
       path of a taken branch, and a circular update behind a TRAP while
       its base and length change.
     -
   * - probe_sb_full
     - Stores on both load-store slots in every bundle, the sub-word ones
       with a read-modify-write, loads of the same bank and external stores
       between them, under DMA bursts with no delay, loaded through the AXI
       slave.
     -
   * - probe_trap_holds
     - A misaligned load, a TRAP and two external accesses in one bundle,
       each trapping at C while a bank conflict or an external wait holds
       the bundle behind it in E1, 0 to 4 bundles apart (30 traps).
     -
   * - probe_trap_loop
     - TRAP as the last and as the first bundle of a loop body, a
       misaligned load in the last bundle whose handler fixes the pointer,
       SYNC and CSRW in the last bundle, a CSRW to LC0 inside a body, a
       loop by register with a zero count, and nested traps up to the
       depth machine check.
     -
   * - probe_user
     - User mode entered by RTE at depth 0. FLAGS and RETIRED are read and
       FLAGS written, then STATUS, SCRATCH, RTE, TRFDROP and HARTID each
       give an illegal syllable, and TRAP follows. The handler logs CAUSE,
       EPC, TVAL and ESTATUS.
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
       split pair. Stuck lane 1 on every slot. The -flip_result and
       -stuck_a2_result, -stuck_a3_result variants force the MAC result
       net (mac): a flip of the original and of the duplicate of the
       accumulator chain and of an ACCRH original, and a stuck-at on A2
       and A3.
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
   * - fault_loop-flip_dup,
       -flip_last, -flip_orig
     - One flip each: the duplicate in the second iteration and in the last,
       and the original in the third.
     -
   * - fault_agu
     - Loads and stores on the three load-store slots with no fault, the
       base of the span of make vote-delay-stuck. Its fault variants are
       described under Three-way checked address generation.
     - 11
   * - fault_agu-flip_l0 to -flip_l2, -flip2_l0, -flip2_l1,
       -stuck_l0 to -stuck_l2
     - One fault each on an address generator, voted and replayed (Three-way
       checked address generation).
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
   * - vote_long, vote_long-clean
     - Four split pairs (FMA, MUL32, shifter and ALU) closed in one bundle
       that also holds an external store, without a fault. -clean gives
       make vote-delay-long the commit cycle of the next bundle.
     -
   * - vote_long-fma, -mul32,
       -mul32_result, -mul32_flip,
       -four
     - Only the FMA pair mismatches, or only the MUL32 pair (lane 0 stuck,
       or the MAC result of A2 stuck or flipped in E4), or all four pairs.
       The store waits for the vote, and make vote-delay-long fails a
       delay over 24 cycles (Recovery sweep).
     -
   * - vote_multi-three
     - Three of the four duplicates flipped (the ALU of A0, MAC lane 0 of A2
       and the shifter of A1). make vote-delay does not run it.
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
   * - vote_loop-inner_first,
       -inner_last, -outer_first,
       -outer_last
     - One flip each: the duplicate of the inner pair in its first iteration,
       the original of the inner pair in the last iteration of the last outer
       one, the original of the outer pair in its first iteration and its
       duplicate in the last.
     -
   * - vote_branch
     - A taken branch that the cold BTB predicts not taken sits one or
       five bundles behind the voted bundle (-near, -far), so it is
       discarded and replayed against its kept prediction.
     - S4
   * - vote_branch_taken
     - The voted pair shares its bundle with the taken branch, so the
       redirect waits for the vote.
     -
   * - vote_replay_redirect
     - A branch that the cold BTB predicts not taken (-branch) or a LOOP
       (-loop) four bundles behind the voted bundle. It sits in E1 at the
       vote and is discarded unresolved, with its wrong-path bundle in R.
       In the replay it redirects at E1 with that bundle in R, which must
       be dropped from the replay buffer with nothing left to replay.
     - R1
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
   * - clear_run_pair
     - FAULTVEC retires the ALU of A3. A vote on an A1 and A0 pair whose
       immediates differ marks A1, and eight agreeing A1 and A0 pairs clear
       the mark. The A1 and A3 pair in the next bundle must commit with
       A1's result and no machine check. FAULTVEC is read in that bundle
       and after it.
     -
   * - clear_run_gap1, clear_run_gap2
     - The same with one or two bundles between the clear and the pair.
     -
   * - clear_run_loop
     - The same clear run in a hardware loop. The last bundle of the body
       clears the mark in the last pass, and the pair follows the loop.
     -
   * - clear_run_split
     - The same with a split pair: the original on A3 in the clearing
       bundle and the duplicate on A1 in the next.
     -
   * - clear_run_port
     - The same clear followed at once by an A0 and A1 pair, whose
       duplicate on the cleared A1 must write.
     -
   * - clear_run_mac
     - FAULTVEC retires the MAC of A1. A vote on an A3 and A0 MAC pair that
       reads different sources marks A3, and eight accumulating pairs clear
       it. The A3 and A1 MAC pair right after must write a3 from A3 with no
       machine check.
     -
   * - vote_sticky
     - A0's ALU stuck at zero under AND pairs that mostly agree: voted,
       cleared, voted again and permanent, never a third vote. -tmr
       upsets one copy of every triplicated vote register (marks,
       permanence, buckets, clear runs, VOTECFG, LEAKPERIOD, the leak
       counter) during DMA traffic, with no effect on the trace.
     -
   * - vote_stuck_bit
     - Bit 4 of A0's ALU result stuck at zero in a loop of 64 passes,
       whose A0 and A1 pair mismatches in four passes of every sixteen:
       voted, cleared by the agreeing run after it, voted again and
       permanent. -marked retires the operator over APB before fetch, and
       -clean has no fault. make vote-delay-stuck measures each vote.
     - 12
   * - vote_ground
     - GROUND retiring A2's ALU, the third slot, one cycle later in each
       pass, from before the voted bundle reaches C to after the replay.
     -
   * - vote_ground-marked
     - GROUND clearing and retiring the ALU that the vote marks, and one
       applied in the halt after the vote.
     -
   * - vote_faultvec
     - FAULTVEC written in the voted bundle and in two replayed bundles, on
       top of the vote's mark.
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
   * - selftest_boot, selftest_kernel
     - The boot self-test fault-free and with a stuck operator of each
       class, and a kernel after it (:doc:`selftest`).
     -
   * - selftest_boot-alu_a0, -alu_a2,
       -fma_a1, -fma_a2, -mac0_a2,
       -mac0_a3, -mac1_a0, -shf_a1,
       -shf_a3
     - The boot self-test with the named operator stuck (ALU, FMA, MAC lane
       0 or 1, shifter) on the named slot, not compared with the model. The
       pass word must name the failing operator.
     -
   * - selftest_kernel-alu_a1,
       -fma_a0, -mac0_a2, -mac1_a3,
       -shf_a0
     - The same before a kernel, whose output words must equal those of the
       fault-free run while the marked operator's partners carry its pairs.
     -
   * - random_N
     - Programs from randprog.py, one per line of
       dv/tests/cases/random_seeds.txt: plain, with external accesses and
       backpressure or DMA traffic, and with FAULTVEC marks whose
       operators are stuck while marked (+INJ_WINDOW).
     -

The review column gives the finding in :doc:`design_review` that the test
answers from the top level: a number for a row of the first review, in
order, S with a number for a row of the second, and R with a number for a
row of the review of the replay window and the late E1 hold. Finding 9,
the soft reset in the middle of a DMA burst, is answered by the tests under
Resets.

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

With +IRQ_ORDER the checker also lists every handler entry and return, as
they appear in the model's IRQACT after each step of the trace, and
compares the list with the one given. An RTE clears the bit of the source
whose handler returns, because a level holds one source at a time.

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
   * - irq_nest7
     - Seven deep: sources at priorities 1 to 7, each raised by the
       handler one level below with interrupts enabled again, so every
       entry preempts at trap depths 1 to 7. At depth 7 a pair is flipped
       on A1 and voted, and IRQACT, STATUS, FLOGSTAT and FAULTVEC are read.
       A second priority-1 source raised there is held off by every level
       on the way down and taken once the last RTE reaches level 0.
       +IRQ_ORDER checks the eight entries and eight returns in order.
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
   * - irq_vote_mcheck
     - A vote without majority in every pass, the request arriving one
       cycle later each pass: machine check 11 first, then the interrupt.
   * - irq_vote_mcheck-ground
     - The same with GROUND written during each vote, carried by the
       handler's first bundle.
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
GROUND, HALT, RESUME, STEP and SOFTRESET. I stands for the pass of the
innermost loop, counted from 0, so ``cycles I`` moves a write one cycle
later in each pass.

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
in_soft_reset [MAX]      wait until a falling edge finds soft_rst_n low
                         (MAX cycles, 4000 by default)
in_vote [MAX]            wait until a falling edge finds the vote sequencer
                         of :doc:`interface` (Verification hooks) busy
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
irq LINE LEVEL           drive irq_i bit LINE at the next falling edge
ground_check A B C D     from here on, check where each GROUND write lands
                         (below), and at the end require at least A, B, C
                         and D writes in the four phases
halt_check [V] [I]       from here on, check where each DCTRL.HALT write
[every]                  lands (below), and at the end require at least V
                         writes during a vote and I halts taken over an
                         interrupt request. With every, the writes during
                         votes must meet every cycle of the shortest vote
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
halt on the same bundle. The hit bits are compared for every halt: the
matches of the halted bundle, and none for a halt at the boundary after a
vote, a HALT bundle or the reset state.

After ground_check, a GROUND write that the core takes while it runs must
be carried by the first bundle that reaches C in or after the cycle that
follows its setup cycle and commits outside a vote. A bundle that commits
after fault_event_o is a voted one. If the core halts first, the trace
shows no ground and the command is applied in the halt. Each write is
counted by phase: it lands before the next vote, it waits through a vote
that began after it, it is written while the vote sequencer is busy, or it
is written within six commits after a voted bundle (the replay). The
summary line lists the counts, and writes applied in a halt apart.

After halt_check, a DCTRL.HALT write that the core takes while it runs
must halt the core before the first bundle or trap entry that reaches C in
or after the cycle that follows its setup cycle. Two kinds of bundle may
commit first. A voted bundle k that reached C before that cycle is voted
and commits, and the halt must come at the next boundary, or before the
first handler bundle when the vote ends in a machine check. k reached C
in the cycle before the vote sequencer leaves idle (:doc:`pairs`, Voting
and recovery). After a generator vote k does not commit from that attempt,
so the halt comes at the boundary before the replayed k. It counts as a
halt in the vote, and the vote is timed to the commit of the replayed k.
A bundle whose external access had started by the
setup cycle commits first as well, and nothing else may commit before the
halt. An access starts two cycles before ARVALID or AWVALID rises
(:doc:`traps`, Boundary). A write whose setup cycle lies between k at C and its commit counts
as written during the vote. A halt counts as taken over an interrupt when the
model picks a source from the lines presented at C in its cycle.

A breakpoint or watchpoint write while the core runs applies to the bundles
that reach D or E1 after it (:doc:`debug`). The model cannot tell which
bundles were past D at the write, so the testbench tells it of every such
write, and for the next eight model steps a bundle may halt on the old or
the new registers. The model then predicts no halt where the two differ,
accepts a halt that either gives, and leaves the reason and hit bits of
that halt open. Outside the eight steps the new registers are exact. D to
C holds at most six bundles.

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
       the fault window each time. halt_check checks each landing.
   * - dbg_vote_mcheck
     - A0 and A2 stuck at different values, so the vote of an A0/A1 pair
       finds no majority. DCTRL.HALT is written as the pair reaches C, so
       the request waits through the vote or at least until the handler's
       first bundle reaches C. Machine check 11 is entered first, and the
       core halts before the handler with DPC at TVEC, reason request, no
       hit bits and machine_check_o set.
   * - dbg_ext
     - Requested halts and steps while the AXI master waits on a memory
       that is 30 % ready with up to 12 cycles of latency, under
       halt_check.
   * - dbg_ext-stall
     - The dbg_ext program and script with a memory that is 10 % ready with
       up to 60 cycles of latency. At least 6 of the 11 requests must meet
       an open transfer (+HALT_EXT). Every AW must belong to a committed
       store and the reads on m_axi must number the program's 300.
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
   * - dbg_running
     - A loop of 300 passes. A breakpoint written while it runs, a
       watchpoint on the store of a pass some 60 passes ahead written
       while it runs, then a breakpoint on the last bundle, each followed
       by the halt, DSTATUS, DPC and state read.
   * - dbg_replay_hold
     - Sixteen passes of a vote on an A0 and A1 pair, the duplicate on A1
       stuck. Before the vote the load two bundles behind the voted one
       reads the stuck address from the bypass and passes E1. In the
       replay it reads the voted address, which the store of the bundle
       ahead is writing, so the load-store unit holds it in E1. A
       breakpoint on that bundle ahead halts it at C in every pass with
       replay entries still waiting (tb_replay_watch.sv), and RESUME must
       commit it and the rest in program order.
   * - dbg_replay_hold-request
     - The same program with DCTRL.HALT written one cycle later in each
       pass, from the vote's first cycle on, so that the request is taken
       at the boundary after the vote, at the bundle ahead of the held
       load with entries waiting, and after the replay.
   * - dbg_vote-softreset
     - The dbg_vote program with SOFTRESET written while a vote runs
       (in_vote, +SOFT_VOTE checks the write's setup cycle). The core halts
       after the voted bundle, the soft reset follows, and the program
       runs again on the kept fault state.
   * - dbg_irq
     - A source raised while the core is halted: a step takes the
       interrupt and halts before the handler with DPC at TVEC, the
       handler is stepped through, and a second request is taken by the
       first bundle after a resume.
   * - dbg_meet
     - DCTRL.HALT with a breakpoint and with a watchpoint at one bundle, a
       breakpoint and a watchpoint on a voted bundle, a STEP of it, a
       watchpoint on the replayed bundle after it.
   * - dbg_meet-irq
     - An interrupt with DCTRL.HALT, a breakpoint or a watchpoint at one
       bundle, with DCTRL.HALT after a vote, and raised during a step.
       halt_check requires one request during a vote and one halt over a
       standing interrupt.
   * - dbg_vote_halt
     - A stuck A0 ALU voted in every pass and DCTRL.HALT written one cycle
       later in each of 30 passes, from before the voted bundle reaches C
       to after the replay. halt_check requires every cycle of the vote
       to be met and each halt to land as the rows of :doc:`interface`
       give it.
   * - dbg_irq_halt
     - DCTRL.HALT at a fixed time in each pass and source 2 raised one
       cycle later in each of 22 passes, under halt_check. The halt wins
       where both meet at one bundle, and the interrupt is taken after
       the resume.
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

- A breakpoint or watchpoint write that lands while its bundle is between
  D and C. The model accepts a halt there or none, as above.
- Where a requested halt lands, outside the tests that use halt_check.
  The model takes it where the core does and checks only that it is the
  next bundle in program order. Requests that meet a master transfer are
  followed by tb_halt_ext.sv in dbg_ext-stall, which had 10 of its 11
  requests on an open transfer with seed 1.
- A halt over buffered stores is counted (+DBG_STORES below). dbg_stores
  must have at least one, and had 6 of its 13 requests with seed 1.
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
   * - dbg_tcm_dma
     - A TCMDATA write and a DMA write of one word swept over each other
       with four strobe patterns, under loads and stores on the same bank.
       Both land whole, in either order (+MEET_DEBUG).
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
probe that was run by hand showed that the six targeted accesses of dbg_tcm
found their store still in the buffer with seeds 1 to 5. tb_debug.sv now
counts these waits on the u_mem.dbg_wait_sb hook, and dbg_tcm requires all
six (+DBG_STORES=6,0, met with seed 1).

Not covered by these tests:

- That fetch keeps running old code after a debug write to the ITCM and
  before SYNC. The model applies the write at once, so the patched routine
  is only run after SYNC.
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
+SOFT_DMA=KIND,ADDR[,N]    a 16-beat DMA read, write or narrow write (bytes
                           0 and 4 of every beat) at ADDR, started after N
                           commits or with the SOFTRESET write. Its address
                           and at least one beat must come before the reset
                           and at least one beat after it, and every beat
                           must be right (read compared with the model,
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
                           after every soft reset. An access that rst_ni cuts
                           is counted and not judged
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
+SOFT_DMA_IN_RESET         the +SOFT_DMA burst starts in the first
                           soft-reset cycle, and its address must be taken
                           in a soft-reset cycle
+SOFT_VOTE                 every SOFTRESET write must have its setup cycle
                           while the vote sequencer is busy
+SOFT_IRQ                  an interrupt line must be high as every soft
                           reset begins
+SOFT_RST_IN               rst_ni must fall in a soft-reset cycle
+SOFT_RST_AT=N             tb_reset pulls rst_ni for three cycles so that the
                           first edge to see it low ends cycle N of the soft
                           reset (1 or 2), or with 3 the first cycle after it,
                           and the program runs again from a fresh image. That
                           edge is checked against soft_rst_n at it and at the
                           two edges before
+SOFT_STORES               the store buffer must hold a store at every
                           SOFTRESET write (u_mem.sb_empty_o low)
+SOFT_ECC[=N]              ECCCOUNT after the last soft reset must lie within
                           the bounds of :doc:`interface` (Reset), sampled
                           once no correction has been made for 64 cycles.
                           With N, at least N corrections must be made in
                           soft-reset cycles
+MEET_SOFT=ADDR,LEAD,LAG   for every offset from -LEAD to LAG, a soft reset
                           requested while the program's external store or
                           load is held on m_axi, and a 16-beat DMA read or
                           write at ADDR started that many cycles after the
                           access is let go. Every beat must be right, and
                           the resets must fall after each of beats 1 to 15
                           of both kinds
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
   * - softreset_dma
     - The loop of the softreset_dma tests alone, with no script and no soft
       reset.
     -
   * - softreset_dma-apb
     - The softreset_dma program with DSTATUS read back to back from the
       SOFTRESET write to the end of the reset, at least one read completing
       in a reset cycle (+SOFT_APB).
     -
   * - softreset_dma-read_in_reset, softreset_dma-write_in_reset
     - A 16-beat DMA read or write started in the first soft-reset cycle,
       its address taken in a reset cycle, every beat right.
     -
   * - softreset_dma-rst_in
     - The script waits for the first soft-reset cycle (in_soft_reset) and
       pulls rst_ni at the next falling edge, in the second. No soft reset
       completes, DSTATUS and DCTRL show none pending, and the program runs
       again from a fresh image.
     -
   * - softreset_dma-rst_first, softreset_dma-rst_after
     - The same with rst_ni falling in the first soft-reset cycle
       (+SOFT_RST_AT=1), or in the first cycle after the soft reset
       (+SOFT_RST_AT=3), where it meets the APB read and the DMA write of
       +SOFT_FIRST. In -after the soft reset is complete, in -first none
       is. The first cycle after rst_ni carries the DMA write and the DCTRL
       read of every reset, which must read zero.
     -
   * - irq_reset-soft
     - Soft reset while sources 0, 8 and 63 are high and not yet enabled.
       The program runs again from address 0, finds them pending and takes
       them in priority order.
     -
   * - irq_soft
     - The handler of source 3 (priority 3) enables interrupts again and
       raises source 9 (priority 1), which its level holds off, so the soft
       reset comes with source 9 enabled and pending. The core waits in the
       reset state (+SOFT_HOLD), where STATUS reads 1, IRQACT, IRQEN and
       IRQPRIO read zero, IRQPEND shows both lines and no interrupt is
       taken, and check_state compares the rest. After the resume the
       program finds its run count in the DTCM, waits for the lines in
       IRQPEND, enables them and takes 12, 3 and 9 in priority order
       (+IRQ_ORDER, the reset listed as returns).
     -
   * - irq_soft-nested
     - The same with the soft reset in the handler of source 12 (priority
       6), which preempted that of source 3, so at trap depth 2 with source
       9 pending. ESTATUS reads zero after the reset as well.
     -
   * - softreset_dma-ecc_itcm, softreset_dma-ecc_dtcm
     - The read burst over four ITCM or DTCM words with single errors.
       tb_reset counts the corrections where they are made (the hooks of
       :doc:`interface`) and checks ECCCOUNT against N and N + R.
     -
   * - softreset_dma-ecc_in_reset
     - A 16-beat DMA read at the full rate over ten DTCM doublewords with
       single errors, timed with no APB gap so that a correction is made in
       a soft-reset cycle (+SOFT_ECC=1). That correction must not reach
       ECCCOUNT, which must equal the corrections made after the reset.
     -
   * - softreset_dma-ecc_itcm_in_reset
     - A narrow 16-beat DMA write at the full rate over ten ITCM
       doublewords with single errors. Each beat is a read-modify-write
       that repairs its word, and one repair falls in a soft-reset cycle,
       so R is 1 and ECCCOUNT may lie one above the count made after the
       reset.
     -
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
   * - softreset_bursts
     - A soft reset requested while an external store or load is held on
       the bus, with a 16-beat DMA read or write started 16 cycles ahead
       to 16 behind the access's release, so that the reset falls after
       every beat of both kinds (+MEET_SOFT).
     - 9
   * - softreset_ext-halt, softreset_ext-halt_late
     - DCTRL.HALT and SOFTRESET written while one external access waits,
       the halt first in -halt and the reset first in -halt_late
       (+HALT_EXT=1). The access completes once, its bundle commits and the
       core halts at the next one before the reset. A halt written first
       is taken by that halt, so the core runs again on fetch_enable_i. One
       written while the soft reset waits is kept, so the core leaves the
       reset halted with reason request, DPC 0 and DCTRL zero, stays there
       with fetch_enable_i high, and runs after the resume.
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

The tests for rst_ni in the first soft-reset cycle and in the cycle after
it, for interrupts standing at the soft reset, for halts behind a stalled
master and for corrections inside the reset (softreset_dma-rst_first to
softreset_ext-halt_late above and dbg_ext-stall) passed with seed 1 under
both simulators, and every other test of this section and of Debug scripts
passed again beside them. softreset_dma-ecc_in_reset and
softreset_dma-ecc_itcm_in_reset also passed with seeds 2 and 3 under the
project simulator. softreset_ext-halt_late first failed against the model,
which dropped a DCTRL.HALT written while the soft reset waited and ran on
after the reset, where :doc:`interface` keeps the request. The model now
keeps it (dv/model/README.rst), and no design failure was found. The
requests of dbg_ext-stall met an open transfer 10 times in 11 under the
project simulator and 8 times under Verilator, with waits of up to 64
cycles, and the DTCM correction and the ITCM repair each fell once in the
reset cycles, with ECCCOUNT at the lower bound in both.

Not covered by these tests:

- A DMA valid raised in the cycle in which rst_ni falls. The DMA model
  holds its valid low once it sees rst_ni low, as AXI asks of a master,
  and in softreset_dma-rst_after rst_ni fell first, so only psel was high
  at that edge.
- An interrupt request that meets the soft reset's halt at the same
  bundle. In irq_soft the pending source is held off by the level, so the
  halt meets no request.
- Which side of the bound ECCCOUNT takes. In
  softreset_dma-ecc_itcm_in_reset the repair made in the reset was not
  counted, which the bound allows, and a count of one more would pass as
  well. A DMA read of a bad ITCM word only hints its line to the scrubber,
  and in our tries those repairs came after the reset, so the test uses
  the read-modify-write of a narrow write.
- The allowance of three edges for a soft reset of a halted core is our
  reading of "at once".

Requests that meet
------------------

The rows of :doc:`interface` (Requests on one resource and Requests
meeting on one resource) are brought about by the tests below. k is the
voted bundle.

Requests on one resource:

==============================================  ==============================
Row                                             Tests
==============================================  ==============================
two stores of one bundle to one byte            ldst_modes
three stores of one bundle to one byte          ldst_three
load and store of one bundle to one byte        ldst_modes, ldst_three
load after a buffered store                     ldst_modes, ldst_banks
core load and DMA write of one word             dma_load
core load and debug write of one word           dma_load-debug
core load and debug read of one word            dbg_tcm, and make unit-banks
                                                for the bank
DMA read or write of a word with a buffered     stbuf_dma, stbuf_order-ontop
store
DMA read or write as a store to the word        stbuf_meet
enters the buffer
DMA write as a store to the word commits        stbuf_meet
debug read or write with a buffered store       dbg_tcm, dbg_stores
debug read or write as a store to the word      stbuf_meet-debug
enters the buffer
debug write as a store to the word commits      stbuf_meet-debug
narrow DMA write and a byte store to one word   stbuf_order, stbuf_dma
debug and DMA on one DTCM bank                  dbg_tcm_dma
debug write and DMA write of one word           dbg_tcm_dma
fetch and DMA on the ITCM                       dma_itcm
fetch and a debug access on the ITCM            dbg_tcm
DMA or debug write to ITCM code already         dma_itcm (DMA), dbg_tcm
fetched                                         (debug)
==============================================  ==============================

Requests meeting on one resource:

==============================================  ==============================
Row                                             Tests
==============================================  ==============================
GROUND while halted or running                  dbg_ground, dbg_retire
GROUND and a FAULTVEC write in one bundle       dbg_retire
GROUND waiting when k reaches C, or written     vote_ground,
during the third executions                     vote_ground-marked (halt
                                                after k),
                                                irq_vote_mcheck-ground
                                                (handler)
GROUND written during the replay                vote_ground
GROUND naming the operator the vote marks       vote_ground-marked
GROUND or FAULTVEC applied before k             vote_ground (k still voted),
                                                faultvec_bypass (k not
                                                voted, FAULTVEC only)
FAULTVEC write in k or in a younger bundle      vote_faultvec
interrupt at k, in the vote or the replay       irq_vote
interrupt when the vote ends in a machine       irq_vote_mcheck
check
interrupt and DCTRL.HALT at one bundle          dbg_meet-irq, dbg_irq_halt
interrupt and DCTRL.HALT after a vote           dbg_meet-irq
interrupt and a breakpoint or watchpoint at     dbg_meet-irq
one bundle
interrupt at a STEP or while halted             dbg_irq
interrupt raised during a step                  dbg_meet-irq
DCTRL.HALT at k, in the vote or the replay      dbg_vote, dbg_vote_halt
DCTRL.HALT when the vote ends in a machine      dbg_vote_mcheck
check
DCTRL.HALT and a breakpoint or watchpoint at    dbg_meet
one bundle
breakpoint or watchpoint on k                   dbg_meet
breakpoint or watchpoint on a younger bundle    dbg_break, dbg_meet
STEP of k                                       dbg_meet
SOFTRESET with a DMA write or read burst open   softreset_dma-write,
                                                softreset_dma-read,
                                                softreset_bursts
AXI slave request in a soft reset cycle         softreset_dma-read_in_reset,
                                                softreset_dma-write_in_reset
SOFTRESET with a master transfer outstanding    softreset_ext,
                                                softreset_ext-halt,
                                                softreset_bursts,
                                                softreset_ext-cut (no
                                                response before rst_ni)
SOFTRESET with stores in the store buffer       softreset_store
first master transfer after the soft reset      softreset_ext,
                                                softreset_bursts
APB transfer while a soft reset is pending      softreset_ext, softreset_dma-apb
                                                (halted-only registers
                                                not reached, below)
first APB transfer after the soft reset         softreset_dma-apb,
                                                softreset_store
SOFTRESET during a vote                         dbg_vote-softreset
DCTRL.HALT while a soft reset is pending        softreset_ext-halt_late
SOFTRESET while one is pending                  softreset_ext-twice
rst_ni while a soft reset is pending or runs    softreset_ext-cut,
                                                softreset_dma-rst_in
==============================================  ==============================

Requests meeting a generator vote (Three-way checked address generation,
below):

==============================================  ==============================
Row                                             Tests
==============================================  ==============================
interrupt at k, in the votes or the replay      gen_modes-irq
interrupt when a generator vote ends in a       gen_delay-nomaj
machine check
DCTRL.HALT at k or in the votes                 gen_modes-halt,
                                                gen_delay-nomaj_halt,
                                                gen_delay-nomaj_mcheck_halt
breakpoint on k                                 gen_modes-break
watchpoint matched by k                         gen_vote-watch_faulty,
                                                gen_vote-watch_majority
STEP of k                                       gen_modes-step
DCTRL.SOFTRESET during the votes                gen_modes-softreset
GROUND waiting at k or written in the votes,    gen_modes-ground
and GROUND naming the generator the vote marks
==============================================  ==============================

vote_ground, vote_ground-marked, vote_faultvec, irq_vote_mcheck,
irq_vote_mcheck-ground, dbg_meet, dbg_meet-irq, dbg_vote_halt,
dbg_irq_halt, dma_load, dma_load-debug, stbuf_dma, stbuf_meet,
stbuf_meet-debug, dma_itcm, dbg_tcm_dma and softreset_bursts passed with
seed 1 under both simulators (make
top-NAME and make vtop-NAME), and so did the debug, soft-reset and
interrupt tests beside them that share tb_debug.sv. With the project
simulator the runs gave:

- vote_ground: of 34 GROUND writes, 7 landed before the vote, 9 waited
  through it, 12 were written in the third executions and 6 in the replay.
- dbg_vote_halt: 30 halt requests, 7 of them during a vote, one on each of
  its 7 cycles. dbg_vote had 10 of 21 during a vote.
- dbg_irq_halt: 22 halts, one of them over a standing interrupt.
- dma_load: of the loads that met a write, 22 saw the old doubleword and 3
  the new one. With -debug 19 and 9.
- stbuf_dma: 16 reads and 16 writes, 28 of them held behind the store.
- stbuf_meet: 80 passes reached the arbiter from 4 cycles before the
  commit to 5 after it, 8 of them in the commit cycle and 8 in the entry
  cycle (4 reads, 2 full and 2 narrow writes each). Of the 20 writes that
  came in the commit cycle or before it, 12 landed under the store and 8
  on top, 2 of each in the commit cycle. 44 accesses were held by the
  store. Both simulators gave the same cycles.
- stbuf_meet-debug: 80 passes from 5 cycles before the commit to 4 after
  it, 8 in each of the two cycles (4 reads and 4 writes). Of the 24 writes
  in the commit cycle or before it, 16 landed under the store and 8 on
  top, 2 of each in the commit cycle. 40 accesses were held by the store.
- In a copy of the testbench, stbuf_meet failed 20 checks when the store
  was expected on top of a later write, 4 when the sweep was cut to 3
  cycles so that it ended before the commit, and 1 when the commit was
  taken as the cycle of the store's trace line.
- dma_itcm: 32 writes answered in 9 to 10 cycles, each patched bundle run
  after SYNC.
- dbg_tcm_dma: 52 passes. The DMA write landed on top of the debug write
  in 21 and under it in 18. In the others both orders give one value.
- softreset_bursts: 66 soft resets, one after each beat of both kinds.

Not covered by these tests:

- Which word a DMA or debug read takes in the cycle in which a store to
  the word commits. :doc:`interface` leaves the order free there, and
  stbuf_meet accepts the old or the new word, whole. The read saw the old
  word when the bank was free in that cycle and the store when loads held
  the bank.
- stbuf_meet and stbuf_meet-debug time an access by its first cycle at the
  DTCM arbiter, not by its handshake on the AXI slave or the APB port.
- A halted-only register, RESUME or STEP while the core is halted and a
  soft reset is still pending. A soft reset of a halted core follows within
  three edges, and the model applies it at the write, so no test reads in
  between.
- Where a GROUND write lands in the cycles of a vote is counted by phase
  only. vote_ground meets every cycle because it moves the write one
  cycle a pass, but ground_check does not require it.
- The aging rule of the bank arbiter between debug and DMA. In
  dbg_tcm_dma the two met on one bank in 4 cycles, and debug lost at most
  4 in a row, so the debug grant after 8 lost cycles is not reached at
  the top level.
- The next STEP or RESUME taking an interrupt raised during a step.
  dbg_meet-irq follows every step with a RESUME.
- A halt request written in the cycle before an external access starts.
  The boundary of the exemption in halt_check is not met by dbg_ext or
  dbg_meet with seed 1.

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
both members. random_vote_33 failed at the time: a stuck MAC lane 0 on
A2 meets a MAC32 whose accumulator saturates, so the core rightly sees no
mismatch, while the model assumed that every stuck lane spoils a result.
The model now follows a stuck lane through the opcode (dv/model/README.rst,
Faults), and random_vote_33 passes in make vote-random.

irq_nest7, ecc_ptr and dma_hole passed with seeds 1 to 5 under both
simulators (make top-NAME and make vtop-NAME for seed 1, run_test.sh -n
SEED for the rest). After the change of the commit covergroups, the 42
interrupt, ECC and DMA error tests of this plan, the three new ones among
them, were run again under Verilator with seed 1 and passed. Each of four
deliberate test bugs, made in a copy of the testbench, failed its test: the
model told of a single bad bit in place of each uncorrectable pointer word
(74 failed checks), the flip at depth 7 kept from the model (14), the
window reads expected as mapped reads (26) and two returns swapped in
+IRQ_ORDER (1). None of these runs found a difference between the RTL and
the specification.

Before the write-back of corrected register and accumulator words,
ecc_regs, the ecc_writeback tests other than -inflight and probe_ecc_count
failed on their counts or on the stored word left with its error.
reset_mid-load failed until the DMA bus-functional model stopped driving a
valid after a reset that cut its burst short: a one-edge reset left one
stale write beat on the bus, which the AXI slave correctly took as the
first beat after reset. The AXI unit testbench has had a one-edge reset
case with bursts in flight on both channels since then.

After the replay window and the late E1 hold, vote_replay_redirect (with
-branch and -loop), ecc_hold and every vote\_, ecc\_ and dbg_break,
dbg_vote and dbg_vote_mcheck test were run with seed 1 under the project
simulator with the checkers bound (make top-NAME), and the vote\_ and ecc\_
tests also under Verilator (make vtop-NAME). All passed. dbg_vote,
dbg_vote_mcheck and vote_nomaj reach a halt or a trap with replay entries
still waiting.

dbg_replay_hold and dbg_replay_hold-request reach a halt at C in a replay
whose entries wait behind a load that the load-store unit holds in E1. A
hold caused by the program's own accesses also holds the same bundle before
the vote and stops issue there, so the replay never falls behind the first
issue. The load therefore reads another address before the vote, taken
from the stuck duplicate's value in the bypass. tb_replay_watch.sv reads
the A2 ALU result, a tag that each bundle writes, and the vote sequencer
state, both hooks of :doc:`interface`, and reports the bundle issued last
before the vote and the bundle held in E1 at each halt. With seed 1, under
the project simulator and Verilator alike, each of the 16 breakpoint halts
found the load's bundle held in E1 for 4 cycles and bundle 4 issued before
the vote, so at least one entry waiting (two by the pipeline, because the
bundle in R at the vote is not seen). Of the 16 requests, 6 were taken at
the boundary after the vote, 6 at the bundle ahead of the held load with
entries waiting and 4 later in the replay.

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
auto-regression loop, one flip, 6 places   21 or 22      make vote-kernel-flip
short FIR, one flip, 6 places              22 each       make vote-kernel-flip
FFT stage, one flip, 6 places              21 or 22      make vote-kernel-flip
the three kernels, one operator marked     0 (24 runs)   make vote-marked
bit 4 of the A0 ALU stuck at zero, each    12, 12        make vote-delay-stuck
of the two votes of a 64-pass loop
the same, the clear between the votes      9             make vote-delay-stuck
the same with the A0 ALU retired first     0             make vote-delay-stuck
=========================================  ============  ===================

A kernel flip costs the vote (12 cycles) and the restart of the clear that
follows about eight compares later (9 or 10 cycles). The limit is 24 cycles
for a first detection and the fault-free count for a marked operator.

The handler's first bundle reached C 13 cycles after the sampling edge
whenever a bundle was at C as the request arrived, which is the figure of
doc/traps.rst. With the checker's presentation delay set one cycle short
or long by hand, irq_levels, irq_loop and irq_deassert fail, so the
boundary check does see a one-cycle error.

Before release we ran random programs of 442 seeds outside both lists on
commit 2c67fb1, 553 runs in all, a quarter of the seeds under both
simulators. 67 of the programs had 1,000 bundles and the rest 300. The
programs outside vote-random ran with testbench seeds drawn from 1 to 999,
the voting ones with seed 1. make vote-random-SEED runs on the project
simulator only, so its Verilator runs took the same image and fault to
run_test.sh -v. The FAULTVEC programs had up to four marks, each marked
operator stuck while marked, and 20 of them also used the AXI master.

=====================================  =====  =========  =========  ======
Kind                                   Seeds  Simulator  Verilator  Failed
=====================================  =====  =========  =========  ======
plain                                  120    83         70         0
external, MEM_READY 10 to 90           70     45         44         0
external, DMA traffic, +LOAD=axi       40     25         23         0
FAULTVEC marks, stuck while marked     70     46         42         0
+DBG=dbg_random.dbg                    60     38         38         0
one stuck-at (vote-random stuck)       60     33         42         0
one flip (vote-random flip)            22     15         9          10
one flip, on commit 62a0da6            60     60         60         0
=====================================  =====  =========  =========  ======

The 10 failed flips, of 8 seeds, had hit the ALU or shifter net one to six
cycles before their bundle left E1, for example on the copy of the bundle
after a LOOP setup that the redirect discards (6054). The core
rightly saw no mismatch while the model had been told of one. With the
match tied to e1_valid, seed 6010 failed the same way on a MAC-class
syllable of the slot, so the match now also needs the class. With both,
on the testbench of commit 62a0da6, the 60 flip seeds passed under both
simulators, random_vote_6003, 6054 and 6010 among them. None of these
runs found a difference between the RTL and the specification.

Not covered yet
---------------

- Interrupts that change close to a rising edge, which the synchronizer
  may see one edge later. The bus-functional model changes irq_i on the
  falling edge only.
- The exemption of a voted bundle from the boundary check relies on
  fault_event_o pulsing no later than the bundle's commit.
- IRQPEND reads are copied from the core into the model, not predicted.
- An active source whose priority is changed before its RTE.
- Random seeds beyond seed 1 for the directed tests. Every test starts
  from a random state under Verilator (see Coverage), and the project
  simulator's share starts from one as well.
- A second fault on the healthy member of a pair whose partner is marked.
  The scheme does not detect it, the wrong value is written and the model
  cannot predict it. vote_reref covers the later vote of that member.
- Faults in a two-pass third execution (MAC32, MUL32, CMULQ). A fault
  in the bundle right after a clear is covered by the clear_run and
  clear_gen tests, for one operator or generator each.
- Flips are matched on a value. On the ALU and shifter nets the match
  also needs a syllable of that class leaving E1, so a bubble, a bundle
  held in E1 or the copy that a redirect at E1 discards no longer takes
  the flip. A bundle that leaves E1 and is then discarded at C, by a trap
  or an earlier vote, still can, and the lane, MAC and FMA nets are
  matched on the value alone. Flip targets are therefore kept out of the
  bundles that a trap or vote discards, and the vote tests keep eight
  bundles of padding there.
- The leak phase after a LEAKPERIOD write is not given by the
  specification. The model's choice (a counter from reset that keeps
  running) agreed with the core in vote_clear, with and without traffic.
- The kernel flip placements are spread over each kernel, not searched for
  the worst case. Each costs its vote and the restart of the clear that
  follows (21 or 22 cycles in all).

Three-way checked address generation
------------------------------------

These tests cover the third load-store slot and the cross-slot generators
(:doc:`memory`, Address generation, and :doc:`pairs`, Generator votes).
They run under both simulators with the expected values from the model.
tb_fault_inject.sv forces a flip, a stuck value or a held bit on the
result net of one generator (u_agu.result or u_chk.result of a slot), and
the vote tests check fault_event_o against the model's records as the
arithmetic ones do.

.. list-table::
   :header-rows: 1
   :widths: 24 54 8 14

   * - Test
     - Covers
     - Review
     - Status
   * - ldst_l2
     - L2 in every load size and sign, every store size at every lane,
       offset, post-increment, post-modify and indexed addressing, PSET,
       PSETI, PGET and LNOP, the circular wrap in both directions, and a
       post-increment chain through L0, L1 and L2 in which every pointer
       read is forwarded from another slot.
     -
     - written
   * - ldst_three, ldst_three-dma
     - Three loads of one bundle to one row, to one bank with three rows
       (each loser held once, the winner last in the next bundle) and to
       three banks. Three stores to one byte (L2's byte kept), to one word
       and to three banks, a load and a store of one bundle to one byte,
       and the store buffer filled by three-store bundles. -dma adds a
       DMA write and a read stream beside them.
     -
     - written
   * - exc_causes
     - L0 and L2, then L1 and L2, writing one pointer (illegal), and two
       and three external accesses in one bundle (access exception, TVAL
       of the lowest slot).
     -
     - changed
   * - fault_agu-flip_l0 to -flip_l2, -flip2_l0, -flip2_l1
     - One-cycle flips of the AGU of each slot and two-cycle flips of the
       checkers of L0 and L1, on address and pointer bits: voted, marked
       and replayed.
     -
     - changed
   * - fault_agu-stuck_l0 to -stuck_l2
     - The AGU of each slot stuck: voted and marked, cleared in an
       agreeing section, voted again and permanent, then the span in the
       fault-free count (make vote-delay-stuck). Eight no-operation
       bundles place the second vote before the span, because a cleared
       mark reaches only the bundles decoded after the second agreeing
       bundle commits.
     -
     - changed
   * - gen_vote-flip_agu0 to -flip_agu2, -flip_chk0 to -flip_chk2
     - A one-cycle flip of each of the six generators: vote, replay from
       k, the mark cleared after four agreeing compares. The program reads
       FAULTVEC, FAULTPERM, LSBUCKETl, GENCOUNTk and the first two log
       records with words 8 to 10, L2's among them.
     - 20
     - written
   * - gen_vote-stuck_agu0 to -stuck_chk2
     - One bit of each generator held at zero: voted, cleared by the
       agreeing run, voted again and permanent, then the span in the
       fault-free count (make vote-delay-stuck).
     -
     - written
   * - gen_vote-ground
     - Every generator retired and cleared over APB before fetch, the AGU
       of L2 retired for the run, and votes on access L0 that therefore
       take their third from the checker in L0.
     - 20, 22
     - written
   * - gen_vote-consumer
     - Post-increment loads after the AGU of L0 became permanent read the
       pointer that the bundle before wrote, which must be the checker's.
     -
     - written
   * - gen_vote-loop_last
     - A flip in the store that ends the last pass of a hardware loop.
     -
     - written
   * - gen_vote-watch_faulty, gen_vote-watch_majority
     - A load watchpoint on the faulty address (the match is dropped) and
       on the right address (the replay halts).
     - 19
     - written
   * - gen_review-held_bank0 to -held_bank2, -held_sb0, -held_sb1
     - A flip in each E1 cycle of a held bundle, the load served by the
       bank and by the store buffer.
     - 16
     - written
   * - gen_review-same_store, gen_review-older_store
     - A vote on a load whose word the same bundle stores, and on a load
       whose word an older store still holds in the buffer under a DMA
       write stream.
     - 17, 18
     - written
   * - gen_review-misaligned, -denied, -ext_pair, -ecc
     - A flipped copy that is misaligned, denied by the MPU, external
       beside L1's external load (one read on m_axi, never at the faulty
       address) and on a word with a double error: no trap from the voted
       attempt.
     - 19
     - written
   * - gen_modes-irq, -halt, -step, -softreset
     - An interrupt, DCTRL.HALT, single steps and a soft reset arriving in
       every cycle of a generator vote, every bundle committed once.
     -
     - written
   * - gen_delay-load, -store, -ext, -two, -three
     - make vote-delay: a generator vote on a load, a store and an
       external store of one bundle, two votes in one episode, and three
       mismatching accesses with no eligible third (a transient record and
       a replay that commits). The external store never goes out at the
       faulty address.
     - 18, 22
     - written
   * - vote_long-gen, vote_long-gen_fma
     - make vote-delay-long: a generator vote with an external store held
       behind it, and a generator and an FMA pair voted in one episode and
       replayed from k.
     -
     - written
   * - kernel fft3, make vote-marked-gen
     - The FFT stage with three accesses a bundle, and fir_short and fft3
       with one generator marked at a time, in their fault-free counts.
     -
     - written
   * - random programs
     - L2 in the drawn programs, and generator flips and held bits among
       the voting seeds of CI.
     -
     - changed
   * - gen_delay-three_stuck
     - Three mismatching accesses with no eligible third and a fault that
       stays, so the replayed k takes machine check 7.
     - 22
     - written
   * - gen_delay-nomaj
     - A generator vote with no majority (machine check 11), with an
       interrupt request waiting.
     -
     - written
   * - gen_delay-nomaj_halt
     - All three accesses mismatch with no third left, and DCTRL.HALT is
       written during the votes. The core halts before the replayed k
       with DPC k, reason request, FAULTVEC 0 and three records, and after
       resume k is voted again.
     -
     - written
   * - gen_delay-nomaj_mcheck_halt
     - Machine check 11 with a halt request waiting: the machine check is
       entered and the core halts before the handler with DPC the trap
       vector and reason request.
     -
     - written
   * - cov_gen_nomaj-l0, -l1, -l2
     - A generator vote with no majority on each access: one bit held in
       the access's AGU and another in its preferred third, so the three
       copies differ and the bundle takes machine check 11.
     -
     - written
   * - gen_vote-both_marked
     - Both generators of one access marked by FAULTVEC: machine check 2
       at the first LD or ST of that access, without a mismatch and with
       one (gen_vote-both_marked_diff).
     -
     - written
   * - clear_gen-load_l0, clear_gen-store_l1
     - A generator outvoted (the AGU of L0, the checker in L2) and cleared
       by eight agreeing compares, then a load and a store of the same
       access in the very next bundle that mismatch. The clear must be in
       effect there, so each is voted and uses the right address. The
       mismatch comes from a held bit of the other copy, so it survives a
       bundle that is discarded and runs again.
     -
     - written
   * - clear_gen_write
     - A FAULTVEC write in the bundle whose compare clears a generator. The
       cleared AGU of L2 beside its newly retired checker proceeds, and the
       AGU of L1, kept by the write beside its newly retired checker,
       takes machine check 2 at the next store.
     -
     - written
   * - clear_gen_replay-buffer, clear_gen_replay-arith
     - A generator clear in a bundle whose successors issue from the
       replay buffer: the replay of the voted bundle itself with a clear
       run of 1, and a bundle that commits with the majority of an ALU
       vote. The next load mismatches and must be voted.
     -
     - written
   * - clear_gen_loop
     - A generator mark that clears at the last bundle of a hardware loop
       pass. The loads of the next pass mismatch and the first must be
       voted.
     -
     - written
   * - gen_modes-ground
     - GROUND written in every cycle of a generator vote, and GROUND naming
       the generator that the vote marks, with a code of 22 (pslverr).
     - 20
     - written. The landing check follows the generator rows of
       :doc:`interface` (Requests meeting on one resource): the first
       commit after a generator vote is the replayed k, which carries a
       waiting command
   * - gen_modes-break
     - A breakpoint on a bundle with a generator mismatch: the core halts
       before it and nothing is voted, then the vote after resume.
     -
     - written

The unit testbenches of the changed units were extended beside these:
unit-dtcm and unit-banks (three load requesters, shared rows and the turn
order, three stores a bundle), unit-core (L2, store order over three
slots, generator marks in D and illegal L2 bundles), the commit-unit
testbench (generator votes), unit-debug and unit-header (the new
registers and codes), and make agu-rtl (a flip and a stuck-at on each of
the six generators of nd_mem, voted on a third and replayed).

Runs on the integration commits, seed 1, before this tree was merged:

- The project simulator ran the first 262 top-level tests in name order
  and every test named above, and its share of the lists in the clean
  CI run below. Verilator ran every test named above. Every one passed
  except the known failures.
- make unit-dtcm, unit-banks, unit-core, unit-core_regfile, unit-commit,
  unit-vote, unit-debug, unit-debug_proof and unit-header passed, and so
  did make agu-rtl, vote-delay, vote-delay-long, vote-marked (with
  vote-marked-gen), model-test and the voting random seeds with generator
  faults.
- make formal-tcm, formal-commit, formal-bypass and formal-miter passed,
  and the retirement proof with the branch-operand rule found no
  counterexample in steps 0 to 19, its new CI depth of 20, in 24 minutes
  under load (a run at depth 22, stopped in step 20). make mutants caught
  all 53 rows.
- A clean .ci/run in a fresh clone with an empty HOME was started on the
  last integration commit but one, whose retirement harness still lacked
  the branch-operand rule. It failed make formal-retire at step 21 as
  expected and had passed everything else that had finished when the
  tree was merged. Its end was not awaited.

Register header
---------------

``make unit-header`` checks the C register header include/naha_dsp.h
against the RTL. dv/unit/header/header_values.c includes the header and
hands every value to tb_header through DPI-C, with each function-like macro
taken at every slot, operator, register and record it can name. tb_header
compares the values with nd_pkg and the unit packages, with the parameters
and decode functions of nd_debug and nd_axi_slv read through the instance,
and, where the RTL has no named constant, with the behaviour of nd_top:

- every APB offset is written or read with the core halted, and we compare
  the register that answers, the space and index on the debug bus, the
  breakpoint and watchpoint outputs and the DTCM bank that the TCM window
  reaches,
- every CSR address of the header is read through the debug unit after
  reset, and every CSR but CYCLE, which counts, is compared with the reset
  values of the CSR table,
- GROUND, FAULTVEC, VOTECFG, MPUCFG, MPUCTL, IRQEN and IRQPRIO writes are
  compared with the marks, bucket inputs, MPU settings, enables and
  priorities they produce, and IRQPEND with two raised irq_i lines,
- the bundles of dv/unit/header/header_prog.s, loaded through the TCM
  window, run from DPC into a schedule violation on a register, an
  accumulator and a TRF entry, a breakpoint on each of the four, a load
  and a store on each watchpoint, and a machine check with both members
  of a pair marked, and CAUSE, TVAL, MCAUSE and DSTATUS are read after each,
- the field macros are applied to the words that the RTL returns.

No vote runs, so the fault counters, bucket levels, FLOGSTAT fields and
fault-log records are forced where the voting unit keeps them. Each
single-bit field of DSTATUS, DCTRL and FLOGSTAT is also taken as the bit
that changes between two reads, with the machine-check input and the hit
bits forced at nd_debug for DSTATUS. IRQACT is only read at reset, because
no interrupt is taken.

gen.py lists the names that the header defines and assembles the bundles.
A name that tb_header does not check fails the run, and so does an entry of
the C table that no check takes. To see the test fail, we changed one value
at a time in a scratch copy of the header (ND_CSR_FRM, ND_DBG_FLOG,
ND_FLOG_DUP_SLOT, ND_DTCM_BANK, ND_DSTATUS_GROUND, ND_DSTATUS_MCHECK,
ND_FLOGSTAT_OVERFLOW, ND_DSTATUS_SOFTRESET, ND_DCTRL_STEP, ND_VOTECFG_RESET,
ND_CSR_FAULTCOUNT, ND_DBG_PTR, ND_MPU_SX, ND_TVAL_ACC, ND_DSTATUS_WATCH,
ND_IRQ_PRIO_SHIFT, ND_CSR_IRQPEND, ND_PTR_P) and added one unchecked name.
Every run failed and named the changed value.

=========================  ============================================
Run                        Result
=========================  ============================================
``make unit-header``       6,974 passed, 0 failed, every one of the 181
                           names of the header checked
=========================  ============================================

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
   * - fma_vote-flagflip_a0, _a2
     - A one-cycle flip of the inexact flag alone on the flags net of the
       FMA of A0 (clearing it on an inexact FMADD) or A2 (setting it on an
       exact FSUB). The result is right, the mismatch of the flags is voted
       and the flipped member marked.
   * - fma_vote-flagstuck_a1, _a2
     - The inexact flag of A1 stuck at 1, or of A2 stuck at 0, from the
       start. Only the FMAs whose own inexact flag differs mismatch, and the
       model predicts which.
   * - fma_noslot-flip, -stuck
     - The FMA of A2 marked, so an A0 and A1 pair has no third slot. A flip
       is a transient and commits, a stuck-at is machine check 1.
   * - fma_vote, fma_noslot
     - The programs of the fma_vote and fma_noslot tests without a fault.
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

The flags net is forced bit by bit (+INJn with the net fmaflags), so a
stuck-at holds only the bits of its mask. A flip of the flags is matched on
the FMA result of the same slot, because many syllables give the same
flags. The FMA's bound checker and cover points read the rounded result
and flags ahead of the two forced nets, so they check the FMA's own
arithmetic whatever the testbench forces after it.

Not covered:

- The 8-bit FMA format of the proof build. The model computes binary32
  only, and the top-level tests run the shipped build.

Mutants
-------

dv/scripts/mutants.py drew 30 one-line faults with shuf, 15 on control
lines and 15 on data lines, into dv/mutants/mutants.tsv. The table was
committed before the first run, and its rows are deliberate test bugs that
are only ever applied to a copy of the tree. make mutants runs every row
against the test the table names, and make mutants-ci the rows of the
units in MUTANT_UNITS, which today are all eleven.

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
- Row 17 inverted the parity of a sink signal that exists only to mark
  unused fields, and an equivalence proof (eqy, SAT strategy, depth 5)
  showed the mutated nd_lsu equal to the RTL. The row has since left the
  table (below).

Later changes to the table:

- Row 17 left the table, with its equivalence proof (make mutant-equiv),
  because the third load-store slot rewrote the line it mutated. Rows 4,
  7, 52 and 55 name lines whose text now also occurs elsewhere in their
  file, so their line numbers were brought up to date, and so were the
  others that had moved.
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

Three-way checked address generation got rows 58 to 77, drawn with
``mutants.py draw --count 20 --seed release-1.1 --since afdfef8`` over the
lines that it added to the shipped RTL (106 control and 107 data lines),
10 on control and 10 on data lines, and committed before their first
run. Thirteen were caught at once. Of the seven survivors:

- Rows 62 and 68 now name top-gen_review-held_bank0 and top-ecc_ptr,
  because the DTCM testbench neither holds E1 after a generator mismatch
  nor reads a pointer with an uncorrectable error.
- Row 71 names mut_ptr_unused, a new test in which P0 holds an
  uncorrectable error and no syllable reads it, so no machine check may
  follow.
- Rows 74 and 76 name mut_circ_late, a new test of circular accesses whose
  base and length the bundle just before writes.
- Row 66 is waived. It stops nd_gen_vote from counting the asked access as
  waiting. eqy proved all partitions but the waiting net, and a miter of
  the unit alone differs only when an episode starts while a third is on
  its way. The vote sequencer starts an episode only when the generator
  votes are idle, which the waiver relies on. That nd_gen_vote's start
  input is never raised otherwise was not proved.
- Row 73 is waived. It changes the reset value of the rotating load
  priority, which only decides which load of the first bank conflict after
  reset reads first. Both leave E1 in the same cycle, and :doc:`memory`
  gives no reset order.

The timing fix in the generator operand registers moved the lines of rows
69, 74 and 76 by one, and their line numbers were updated. The table has
73 rows: 71 caught and the two waived (make mutants).

Fault campaign and recovery sweep
---------------------------------

The campaign and the sweep inject faults on the operator result nets of
:doc:`arith` (Fault injection) and on the result nets of the six address
generators (:doc:`interface`, Verification hooks) while the kernels of
:doc:`kernels` run, and
compare each run with the fault-free run of the same kernel on the same
simulator. These are the ALU, shifter, lane and FMA results and the MAC
result, which the slot delivers for a MAC-class syllable after the
accumulator adder, extraction, rounding and saturation. dv/scripts/faults.py draws the injections, runs
dv/scripts/run_test.sh for each and classes the result. The fault-free run
of each kernel is made once per call.

Three settings of tb_fault_inject.sv and tb_top.sv serve them:

==========================  ================================================
Setting                     Effect
==========================  ================================================
+INJ_AT=N                   every +INJn starts N cycles after fetch enable,
                            counted as the commit monitor counts them, with
                            no value match
+INJn=hold,NET,SLOT,V,M,-   the bits of M held at the bits of V, the other
                            bits following the net (a stuck-at on one bit)
+READBACK=backdoor          the DTCM read from its macros at the end, with
                            the check bits verified, as in most tests
==========================  ================================================

A hold is released at every falling edge and forced again 1 ps later from
the net's own settled value, so every rising edge samples the true result
of its cycle with the held bits. The read-back through the slave takes some
17,000 cycles, more than the short kernels themselves, which is why the
campaign reads the macros. The model is not told of a campaign injection,
so its fault-log and write-port checks fail in a run that votes, and
faults.py raises Verilator's error limit so that they do not stop the run.
The classification uses the run's end, the DTCM and the external writes
only.

Population
~~~~~~~~~~

Every seed from 1 to 2,000 draws, with Python's random module, one single
injection:

- the kernel, from the auto-regression loop (arf), the short FIR
  (fir_short), the radix-4 FFT stage (fft), the binary32 biquad (biquad)
  and the FFT stage with three accesses a bundle (fft3),
- a slot, from the arithmetic slots that the kernel uses and the three
  load-store slots,
- in an arithmetic slot, one operator net that the kernel uses in that
  slot (alu, shf, lane0, lane1, mac or fma), taken from the opcodes of
  every bundle in the reference model's trace. Every MAC-class opcode
  brings in both lanes and the MAC result (mac),
- in a load-store slot, its AGU (agu) or its checker (chk). Both are drawn
  in every slot, also where the generator computes no access of the
  kernel. Such a fault is masked and is counted apart from the voted ones,
- one bit of that net (32 bits, 34 for a lane, 40 for the MAC result, 64
  for a generator, whose bits 63:32 are the updated pointer and bits 31:0
  the effective address),
- the kind: stuck-at 0 or stuck-at 1 held to the end of the run, or a
  one-cycle flip,
- the start cycle, uniform over the cycles from fetch enable to the last
  commit of the fault-free run (878 for arf, 2,185 for fir_short, 294 for
  fft, 7,998 for biquad and 294 for fft3).

Classification
~~~~~~~~~~~~~~

===============  ============================================================
Class            Run
===============  ============================================================
bit-identical    ends at its HALT, and the whole DTCM and the external
                 writes equal those of the fault-free run. The CYCLE and
                 BANKSTALL stamps of the parameter block are left out, since
                 a vote delays them.
machine check    ends at a machine-check trap (cause 0x06)
escape           anything else: a DTCM word or an external write that
                 differs, another trap, or the cycle watchdog (set to the
                 fault-free run plus its own length plus 50,000 cycles)
===============  ============================================================

A run that does not reach the closing summary is counted apart as not ended
properly and fails make faults like an escape. Every escape is printed with
its seed, the injection and the command that reruns it. make faults fails
on any escape, or with fewer than 99.9 % bit-identical runs. make faults-ci
runs 40 fixed seeds, which cover every kernel, kind and operator class that
the kernels use, and is part of make test.

Results
~~~~~~~

make faults JOBS=4 ran the 2,000 seeds under Verilator with seed 1 of the
testbench in 700 s (four jobs, on a shared machine), on the tree of commit
3465e62. The MAC result net drew 410 of them. All 2,000 runs were
bit-identical, none ended in a machine check, none escaped and every run
ended properly. In 1,473 runs the fault was voted. In the other 527 no
compare saw a difference, which can happen for a flip in a cycle in which
the operator is idle, a stuck bit that equals the true bit in every later
use, or a lane bit that the Q15 rounding drops.

An earlier full run, before the fix below, had one run that did not end
properly: seed 1570, a flip of bit 22 of lane 0 of A0 in arf, drawn for
cycle 0. A flip was placed only in the exact cycle that +INJ_AT names, and
cycle 0 is the falling edge that raises fetch enable, which came before
the testbench armed its injections, so the flip never fired.
tb_fault_inject.sv now places a flip in the first armed cycle from
+INJ_AT on, which is cycle 1 for this seed, while the pipeline is still
empty. The table below is of the run after the fix.

==========  =======  =====  ==========  ==========  =============  =======  ======
Kernel      Class    Flips  Stuck-at 0  Stuck-at 1  Bit-identical  Machine  Escape
                                                                   check
==========  =======  =====  ==========  ==========  =============  =======  ======
arf         ALU      31     37          39          107            0        0
arf         lanes    89     89          94          272            0        0
arf         MAC      48     51          41          140            0        0
fir_short   lanes    106    102         109         317            0        0
fir_short   MAC      49     63          56          168            0        0
fft         ALU      34     32          31          97             0        0
fft         shifter  43     33          36          112            0        0
fft         lanes    52     63          65          180            0        0
fft         MAC      35     34          33          102            0        0
biquad      FMA      160    167         178         505            0        0
total                647    671         682         2,000          0        0
==========  =======  =====  ==========  ==========  =============  =======  ======

In the table, lanes stands for the two lane nets and MAC for the MAC
result.

On commit 9e0da09 make faults JOBS=3 ran the 2,000 seeds of the campaign
with the generators (Generator faults) in 1,132 s: 2,000 bit-identical,
1,091 of them voted, no machine check and no escape. 907 injections were
on generators, 668 of them on a generator with a live access (315
voted) and 239 on one that computes none.

To show that the compare can fail, one flip was run by hand on the A0 ALU
of arf with the A1 ALU marked, the case that the scheme does not detect
(see Known issues in the README). It left 22 DTCM words wrong and was
classed as an escape. No campaign run ended in a machine check, so that
class was checked on arf with the ALUs of A2 and A3 both marked, which
takes machine check 2 at the first A2 and A3 pair and was classed as a
machine check. The 40 seeds of make faults-ci are the first seed of
every kernel, kind and operator class combination (30 of them, the lanes
and the MAC result counted as two classes) and then the lowest seeds.
They are drawn against the fault-free runs, so a change of a kernel's
cycle count moves their start cycles. make faults-ci took 27 s with two
jobs after the fix, all 40 bit-identical and 30 of them voted. Ten of the 40 are on
the MAC result.

On the tree with three load-store slots (commit c131d87) make faults JOBS=3
ran the 2,000 seeds, now drawn over the campaign kernels and fft3 and over
the operator nets and both generators of every load-store slot, in 1,341 s
beside the two sweeps. All 2,000 were bit-identical, none ended in a
machine check or escaped, and 1,091 were voted. 907 landed on generators:
668 on a generator that computes a live access of its kernel, of which
315 were voted, and 239 on one that computes none, which are masked. The
MAC result drew 238. The table above is of release 1.0.

Recovery sweep
~~~~~~~~~~~~~~

make vote-sweep takes one loop pass of each campaign kernel in its steady
state, starting at the cycle after the first commit of the last bundle of
the loop body and as long as the timed part divided by the passes, rounded
up (18 cycles for arf, 133 for fir_short, 15 for fft and 32 for biquad). For
every cycle of that window and every operator net that the kernel uses, one
run flips one bit of that net in that cycle alone. The bit is 30 for the
ALU, shifter, MAC and FMA results and 24 for both lanes. Every syllable
drives its result net in one cycle of a pass and each lane it uses in one
cycle (two for CMULQ), so every original and every duplicate of the pass
is hit on each net it drives. A flip that meets an idle net costs nothing
and is counted as not voted. Each run must be bit-identical and take at
most 24 cycles more than the fault-free run.

make vote-sweep ran 2,280 flips with seed 1 under Verilator, three jobs,
in 1,866 s. Every run was bit-identical and none exceeded the limit. Every
voted flip cost exactly 12 extra cycles, except 17 FMA flips of biquad that
cost 9:

==========  =======  ========  ======  =====  ==============================
Kernel      Net      Window    Flips   Voted  Extra cycles of each voted
                     (cycles)                 flip
==========  =======  ========  ======  =====  ==============================
arf         ALU      18        72      24     12
arf         lane 0   18        72      36     12
arf         lane 1   18        72      36     12
arf         MAC      18        72      32     12
fir_short   lane 0   133       532     516    12
fir_short   lane 1   133       532     516    12
fir_short   MAC      133       532     532    12
fft         ALU      15        60      16     12
fft         shifter  15        60      8      12
fft         lane 0   15        60      24     12
fft         lane 1   15        60      24     12
fft         MAC      15        60      10     12
biquad      FMA      32        96      43     12 (26 flips), 9 (17 flips)
==========  =======  ========  ======  =====  ==============================

The voted counts agree with the syllables of one pass. arf has 28
operations, 12 on the ALU and 16 MAC-class, whose 32 syllables each drive
both lanes and the MAC result. fir_short has 512 CMACR and CMACI syllables
on the lanes, and with the EXTR syllables the MAC result carries a result
on every slot in every cycle of the window. fft has ten CMULQ syllables,
which drive the MAC result once and each lane twice, and 24 ALU and
shifter syllables. biquad has 40 FMA syllables. The window runs one cycle
past the pass, so a few syllables of the next pass are hit as well on the
nets of E1 (four in arf, fir_short and fft, three in biquad). The largest
recovery cost of that run, 12 cycles, was within the limit of 24.

Since the commit of a bundle whose compare clears a transient mark
restarts fetch, a voted flip costs its vote and, when the clear that ends
the mark falls inside the timed part, the 9 or 10 cycles of that restart.
On commit 9e0da09 make vote-sweep ran the 2,280 placements above and the
200 of the generators in 1,157 s. Every run was bit-identical and within
the limit. Every voted operator placement of arf, fir_short and fft cost
21 or 22 cycles, the voted FMA placements of biquad 15 (13 flips), 18
(4), 19 (4), 21 (11) and 22 (11), and the generator placements 20 to 23.
The vote alone still costs 12 cycles or less (make vote-delay).

The placements that the kernels lack are directed tests, run first by make
vote-sweep through make vote-delay-long. vote_long closes four split pairs in
one bundle, an FMA pair, a MUL32 pair, a shifter pair and an ALU pair, and
that bundle also holds an external store, which must wait for the vote. The
FMA of A0 and lane 0 of A2 are stuck from the start, so their first uses,
the duplicates in the closing bundle, mismatch. Their third executions take
the FMA latency of 4 and the two passes of MUL32. The model is told of
these faults, so the whole test is checked as usual, and +MARK_PC gives the
commit of the next bundle against vote_long-clean. vote_long-mul32_result
and vote_long-mul32_flip break the MUL32 pair on the MAC result of A2
instead (long_result in E4), stuck and flipped. make vote-delay-long gave
these delays under the project simulator with seed 1:

======================  ======================================  ============
Test                    Pairs voted in the closing bundle       Extra cycles
======================  ======================================  ============
vote_long-fma           FMA                                     10
vote_long-mul32         MUL32, lane 0 stuck                     10
vote_long-mul32_result  MUL32, MAC result stuck                 10
vote_long-mul32_flip    MUL32, MAC result flipped               10
vote_long-four          FMA, MUL32, shifter and ALU, with the   11
                        external store
======================  ======================================  ============

Each sweep takes some 30 minutes on three jobs, so make test keeps
vote-kernel-flip and vote-marked, and make vote-sweep and
vote-sweep-marked run outside CI.

Marked sweep
~~~~~~~~~~~~

make vote-sweep-marked repeats the sweep with the flipped operator marked
in FAULTVEC from the kernel's parameter block before the timed part (one
fault-free run per kernel and marked operator, which must itself keep the
unmarked cycle count). Both lanes and the MAC result of a slot share the
mark of its MAC, so they share that run. The flip then lands on a marked
operator, whose result no pair uses, and every run must be
bit-identical, vote nothing and take exactly the fault-free cycle count.

make vote-sweep-marked ran the same 2,280 placements with the flipped
operator marked, 27 marked fault-free runs first, in 1,593 s under
Verilator with three jobs. Every marked fault-free run kept the unmarked
cycle count, and every flip run, the 664 on the MAC result and the 664 on
lane 1 among them, was bit-identical, voted nothing and took exactly the
fault-free cycle count (824 for arf, 2,123 for fir_short, 232 for fft,
7,943 for biquad). On commit 9e0da09 make vote-sweep-marked ran all 2,480
placements with 49 marked fault-free runs in 1,229 s, with the same
result.

Generator faults
~~~~~~~~~~~~~~~~

make vote-sweep and make vote-sweep-marked also flip each generator of the
second loop pass of each campaign kernel and of fft3: every LD and ST of
the pass on both of its generators, at bit 4 (address half) and bit 36
(pointer half), 200 placements. A generator flip is matched on the
bundle's PC and address and the model is told of it, so every testbench
check must pass and a flip that is not voted fails the run. The marked
variant sets FAULTVEC bit 16 + k of the flipped generator before the timed
part.

On commit c131d87, under Verilator with three jobs, every generator
placement was voted once and bit-identical and cost 13 extra cycles, 12 at
12 placements of fft3, and with the generator marked every run kept the
fault-free count and voted nothing. The 22 marked fault-free runs of the
generators kept the unmarked counts (arf 824, fir_short 2,123, fft 232,
biquad 7,943, fft3 232). The operator placements gave the figures of
release 1.0 above again: 12 extra cycles at every voted placement, 9 at
17 FMA placements of the biquad, and the fault-free count when marked.
The same generator placements had passed before under the project
simulator (faults.py --part generators --sim project).

FIR under DMA streams
~~~~~~~~~~~~~~~~~~~~~

The requirement is that the fully checked 4,096-sample FIR keeps 3.5
useful MACs per cycle with bank conflicts live. Two runs measure it (set-up
and figures in :doc:`kernels`, FIR under DMA streams):

- make kernel-fir-traffic, with the DMA streaming one 10 Msample/s beam in
  and out through the AXI slave
- make kernel-fir-dma-full, with the DMA at the slave's full rate, bursts
  of 256 beats back to back on both channels, writing over the rows that
  the FIR reads

Each run's output is checked against the kernel's reference, its DTCM
against the model, and its cycle count is compared with the quiet run of
fir on the same simulator. The bank monitor (dv/tb/tb_bank_monitor.sv,
bound into nd_dtcm) counts the bank conflicts and the DMA, scrubber and
debug waits, and kernels.py reports them beside the MAC rate. A DMA
request that loses more than 9 cycles in a row, the bound that make
formal-tcm proves, fails the run with an error. The monitor is part of
every top-level run, so that check covers all of them. make
verilator-tests passed with it (276 top-level tests, 18 kernel runs and 12
random programs, seed 1), and the longest DMA wait in any of them was 8
cycles, in dbg_tcm. make top-tests, the project simulator's share (146
runs), passed with it too, its longest DMA wait being 3 cycles (ldst_banks).
Seven self-test runs of that share printed no counts, because they finish
in the time step in which the counting window closes, so the monitor now
prints its counts at the end of the simulation. That version was run again
on selftest_boot-mac0_a2, make unit-banks and both FIR runs, not on the
whole regression.

Both runs passed under Verilator and under the project simulator, seed 1,
each with 3.878 useful MACs per cycle, exactly the 135,179 cycles of fir
and no stall. The DMA waited at most one cycle at a time in either run, and
the scrubber at most two. Nothing missed its target.

The counts are checked by make unit-banks (and vunit-banks under
Verilator), a directed testbench on nd_dtcm alone in dv/unit/banks. Each
requester holds its request until it is granted, the array holds valid
all-zero words so that nothing locks a bank, and every case expects the
counts that the arbitration order of :doc:`memory` gives:

=========================================  ================================
Case                                       Expected
=========================================  ================================
two loads of one bundle, one bank,         L0/L1 1, grants one cycle apart
different rows
two loads of one bundle, one row           L0/L1 0, both in one cycle
a load and a DMA write, one bank           load/DMA 1, DMA wait 1
two loads and a DMA write, one bank        L0/L1 1, load/DMA 2, DMA wait 2,
                                           longest 2
a DMA write behind a stream of 20 loads    load/DMA 9, DMA wait 8 (granted
                                           once it has lost 8), one wait
                                           over a bound of 7 in a second
                                           monitor
a DMA write and a store that need not      store/DMA 1, no DMA wait, store
drain                                      one cycle later
a DMA write and an urgent drain            store/DMA 1, DMA wait 1
a DMA write held 6 cycles on a buffered    6 cycles on the store, no wait,
store beside a load stream                 no conflict, grant in the
                                           seventh cycle
a debug read and a load, one bank          debug 1, debug wait 1
the scrubber behind 64 loads on one bank   one wait of 48 to 64 cycles,
                                           equal to load/scrubber
the scrubber behind 64 DMA writes on one   one wait of 48 to 64 cycles,
bank                                       equal to DMA/scrubber
the scrubber alone for 85 cycles           no wait, 41 to 43 reads
=========================================  ================================

The scrubber ranges assume that the walk goes through the doublewords in
address order, one every two cycles on free banks, so that it reaches a
held bank within 16 cycles. :doc:`memory` gives the rate but not the order.

make unit-banks passed all 12 cases on both simulators. Six faults put
into copies of the monitor were all caught by it: rows ignored in the
L0/L1 count, the longest DMA wait not kept, the bound compared with
greater-or-equal, granted scrubber cycles counted as waits, a debug
conflict counted without a second requester, and DMA cycles on a buffered
store counted as waits. A copy of the tree with the monitor's DMA bound set
to 0 failed a run of fir_short beside full-rate DMA streams on the project
simulator, with one error for each DMA wait, which shows that the bound
fails a top-level run.

Simulator
~~~~~~~~~

The campaign and the sweeps run under Verilator (run_test.sh -v), which
took 0.9 s for a run of arf. The project simulator compiles the design
for every run, which took 16.6 s for the same run. faults.py --sim project
runs the campaign under the project simulator instead.

Hooks and limits
~~~~~~~~~~~~~~~~

- The MAC result is forced on two nets of the slot, mac_result in E3 for
  the one-pass opcodes and long_result in E4 for MAC32 and MUL32 (see
  :doc:`arith`, Fault injection). tb_fault_inject.sv forces both together
  as the net mac, and at most one of them is in use in any cycle. A value
  forced there reaches every consumer of the result, the E4 operand
  bypass included, but leaves the ALU and shifter results that pass the
  same stages alone. The saturation flag of a MAC-class syllable has no
  net of its own.
- A stuck-at that the model is told of (+INJn=stuck,mac with a PC) counts
  every MAC-class result of the slot as wrong, so its value must differ
  from every result the program makes there. The checker of nd_aslot
  fails a register result with a guard bit set, so the directed cases use
  a value that fits 32 bits. In the campaign such a checker failure is
  ignored like the model's.
- A lane injection in a cycle in which the slot runs ACCW, ACCR, ACCRH or
  EXTR meets an unused net.
- The falling edge that raises fetch enable, cycle 0 of +INJ_AT, comes
  before the injections are armed, so a flip drawn for cycle 0 is placed
  in cycle 1. The pipeline is still empty in both.
- The campaign and the sweeps draw nothing on the FMA flags net
  (fmaflags), which has directed tests of its own (see FMA above).
- The campaign and the sweeps draw from operator and generator result
  nets only, not from the register files or the TMR registers, which have
  tests of their own.

Proofs
------

The proofs of this plan run with SymbiYosys on the proof build (ND_PROOF:
three arithmetic slots, 8-bit data, eight registers), read by Yosys through
read_slang. Each property is written twice. The proof harnesses in
dv/formal hold it as immediate assertions, which the proof tool takes, and
a bound checker holds it as concurrent SVA for the top-level tests
(dv/tb/checkers.f). Retirement is checked by nd_retire_checker, bound into
nd_core, because it needs the pipeline and the replay buffer. The voting
exit and its sequencer invariants are checked by nd_vote_exit_checker and
nd_commit_checker, bound into nd_commit, where the invariants are named
a_vote_seq_*. Their bounds, like a_vote_exit there, leave out the cycles
in which the load-store unit holds C. The checkers keep to constructs
Verilator takes.

Harnesses
~~~~~~~~~

Three harnesses share the work. Exactly-once retirement needs the pipeline
and the replay buffer, so it runs on nd_core. Voting exit and unchecked
reads are decided by the commit unit alone, so they run on nd_commit with a
free bundle at C, which is small enough for a deep bound and for induction.
The bypass proof needs the real operand path together with the decode of
pairs and errOpc, the pipeline and the commit unit, so it runs on nd_core
with the operand path put back.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Harness
     - Design
     - Cut away, and what stands in its place
   * - dv/formal/core/tb_core.sv
     - nd_core
     - Fetch, replaced by a model that offers a free bundle (free syllables,
       one to seven of them, free ITCM error and fetch fault) at a PC that
       steps by 16 and follows every redirect, with no BTB prediction and no
       fetch-side loop. The load-store unit, replaced by free load data,
       free E1 holds, a free exception with a load-store syllable at C and
       a free imprecise store machine check. The arithmetic slots, operand
       reads, bypass and duplicate forwarding, replaced by free results at
       every stage, so any pair can mismatch and any third result can come
       back, and by free operands, ECC failures and operand waits
       (dv/formal/core/nd_aslot_free.sv, nd_operands_free.sv). The fault
       log and the MPU registers, replaced by free CSR read data. The debug
       unit, tied off. irq_i is free on all 64 lines.
   * - dv/formal/bypass/bypass.sby (tb_core with ND_CHECK_BYPASS)
     - nd_core with nd_operands, nd_bypass and nd_dup_fwd
     - As tb_core, but nd_operands, its register and accumulator files and
       its bypass are the real RTL. A slot result is free until the stage
       where it is final and then moves on unchanged to C
       (dv/formal/bypass/nd_aslot_staged.sv). The core starts when the
       solver picks, and ground commands may mark operators before that.
       The retirement assertions of tb_core are left out.
   * - dv/formal/commit/tb_commit.sv
     - nd_commit with nd_vote
     - Everything before C. A free decoded bundle enters a C register that
       holds it while the commit unit holds it, as nd_core does. Third
       results, the replay-buffer state, interrupt requests, CSR data from
       outside the unit and the imprecise store machine check are free.
       Ground commands are free but keep their request until the answer,
       so a vote can meet any fault vector. The fault log gives free CSR
       data. The debug unit is tied off apart from ground commands.

Assumptions:

- Reset is low in the first cycle only.
- C is never held by the load-store unit: no external access and no store
  buffer without room. The wait for an external access of a voted bundle is
  outside the 24-cycle bound, because the access goes out after the last
  vote and takes as long as the bus does. In the top-level tests the
  accesses are real, so nd_vote_exit_checker stops its count while the
  load-store unit holds C.
- Debug halts, steps, state access and DPC writes do not occur, and
  breakpoints and watchpoints are off.
- In the commit harness, the same-bundle bit of every syllable at C agrees
  with its fields (partner on slot RefFU, other mod, same opcode and
  RefReg, naming this slot back), as decode sets it.
- In the bypass harness, ground commands come only while the core waits
  for its start. The load result in E4 stays while C is held, and a load
  that is final in E4 keeps its result in C, as in nd_lsu.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 48 32

   * - Property
     - Statement
     - Harness and method
   * - a_retire_in_order
     - A bundle that commits or traps at C has the PC that program order
       names: the resolved next PC of the last commit, or the target of the
       last redirect from C (trap, RTE, SYNC, CSRW, HALT). A bundle skipped
       or out of order breaks the chain. The trap at the boundary after a
       voted bundle belongs to no bundle and only sets the next target.
     - tb_core, bounded (abc bmc3)
   * - a_retire_once
     - No bundle commits and traps in one cycle.
     - tb_core, bounded
   * - a_retire_in_flight
     - Every bundle takes a tag at its first issue, in issue order, and
       the tag waits beside its replay entry. In R to C a bundle carries its
       tag and the replay position it issued from, under the same holds as
       the pipeline registers. In every cycle the valid stages R to C,
       oldest first, hold the positions from the replay buffer's head up to
       its read pointer, one each. A bundle lost, copied or issued again
       while in flight breaks this in the cycle it happens, whether or not
       anything retires after it.
     - tb_core, bounded
   * - a_retire_tag
     - The tags of retiring bundles increase. A bundle that retires twice
       is seen even when its resolved next PC is its own PC.
     - tb_core, bounded
   * - a_vote_exit
     - From the cycle a vote starts (a mismatch at C, cycle 0), the voted
       bundle commits or takes its machine check by cycle 24.
     - tb_commit, k-induction (smtbmc with Bitwuzla)
   * - a_vote_bundle
     - The voted bundle stays at C until then.
     - tb_commit, k-induction
   * - a_seq_open, a_seq_state, a_seq_drained
     - The voting sequencer is in Issue, Wait or Commit exactly while a
       vote is open, in a defined state, and has no pair pending in Wait and
       Commit and no tag in flight in Commit. Helper invariants, proved with
       a_vote_exit.
     - tb_commit, k-induction
   * - a_seq_issue, a_seq_wait, a_seq_commit
     - In Issue at least one pair is pending and the cycle count plus two
       cycles a pending pair plus one for a gap is at most 7. In Wait a
       tag is in flight and the cycle count is at most 5 plus the stage of
       the youngest tag (E1 is 1, the vote 5). In Commit the cycle count
       is at most 11 and the bundle commits or traps. Helper invariants,
       which put the commit of the longest vote at cycle 11.
     - tb_commit, k-induction
   * - a_seq_issue_cycle
     - In Issue the cycle count is 1, plus one for every pair already
       issued and one more for each of them that uses the lanes twice
       (long_mul), less one while the gap after such a pair runs. Helper
       invariant, which fixes the cycle of every third issue.
     - tb_commit, k-induction
   * - a_seq_pairs
     - While a vote is open, every pair that still mismatches is pending,
       has a tag in flight, has its fix bit set, or the vote's machine check
       is set. Helper invariant.
     - tb_commit, k-induction
   * - a_seq_copies, a_seq_ext_idle
     - The three copies of the sequencer and pair registers agree, and no
       external access is started (the harness has none). Helper
       invariants about the harness, proved with the rest. They are left
       out of the simulation checkers, because top-level tests upset TMR
       copies and make external accesses.
     - tb_commit, k-induction
   * - a_gen_no_commit
     - A bundle with an access whose two generators differ, neither of them
       marked, never commits from that attempt.
     - tb_commit, k-induction
   * - a_gen_third, a_gen_third_req
     - The third of every voted access is the AGU of the remaining slot
       (l + 2 mod 3) unless that one is marked or belongs to a mismatching
       pair, otherwise the first of generators 0 to 5 that is unmarked and
       in no mismatching pair, with the marks of the fault vector at the
       start of the vote. Every third request names that generator. Covers
       c_gen_third_member and c_gen_third_marked reach both fallbacks.
     - tb_commit, k-induction
   * - a_read_checked
     - A committing bundle reads no register, accumulator or register
       pair that is open at the current trap depth, unless the reader is
       the split duplicate of the entry that opened it. The open state is
       kept in the harness from the pair rules alone: a split original opens
       its destination with the trap depth and its entry, the split
       duplicate of that entry that writes it closes it, and TRFDROP closes
       a depth. The reads are src1 to src3 and the accumulator of the
       arithmetic syllables, the register (and reg + 1) of the load-store
       syllables and rs of the B slot.
     - tb_commit, k-induction (smtbmc with Bitwuzla)
   * - a_shadow_state
     - The open state above equals the unchecked bits, depths and entries
       of nd_unchecked. It is the strengthening that makes the induction
       go through, and it is proved with the property.
     - tb_commit, k-induction
   * - f_bypass_writer
     - Every operand that E1 passes to E2 and takes from the bypass comes
       from an operation that the pair rules let write that register: a
       same-bundle duplicate, or its original when only the duplicate is
       marked, or a split duplicate. A split original (TRF only) and the
       marked member of a same-bundle pair with a healthy partner never
       qualify. A load source must be a load that writes the register, and
       a W source must be a write port whose operation qualifies.
     - bypass harness, bounded (smtbmc Bitwuzla)
   * - f_bypass_commit, f_bypass_late
     - The operand equals the value that the commit unit hands to W
       (c_wb_val) when its producer commits at C in the same cycle and
       was not voted, which also covers the marked split duplicate. An
       operand taken from a W port equals that port's write data. In
       simulation a_bypass_value also requires an operand from E2 to C
       to equal the slot's own result in its stage, except for a marked
       split duplicate.
     - bypass harness, bounded
   * - f_bypass_reg
     - Every operand that E1 takes from E2 to C equals the register once
       the bundle that supplied it has written at W, and an operand taken
       from a W port equals the register after that W. A producer that
       never writes the register, or writes another value, breaks it. A
       voted producer is left out, because the vote discards every bundle
       that took its result.
     - bypass harness, bounded (task bypass_reg)
   * - f_bypass_ready, f_bypass_kept
     - The result was final in the stage it was taken from, and until its
       bundle leaves C the same place still writes the register by the
       pair rules and offers the value E1 took. The value of a marked split
       duplicate is not followed. Helper invariants, proved with
       f_bypass_reg.
     - bypass harness, bounded (task bypass_reg)

The PC chain alone left two gaps, which the tags close. A bundle whose
resolved next PC is its own PC could commit twice without breaking the
chain, and a bundle lost with no later bundle retiring was not seen
within the bound. a_retire_tag sees the first, and a_retire_in_flight sees
both in the cycle they happen.

The tags are kept by the harness from the issue, hold and replay signals
of nd_core and the replay buffer's pointers, and not from the bundle
data, which the PC chain checks. A tag checks where a bundle is, so a
bundle that the replay buffer hands out from the wrong entry is left to
the PC chain.

Covers show that the bounds hold the behaviour they are meant for:
c_vote_replay (tb_core) reaches the commit of a bundle replayed after a
vote, c_vote_commit, c_vote_mcheck, c_vote_three and c_vote_longest
(tb_commit) reach a vote that commits, one that ends in a machine check,
one with all three pairs of a bundle mismatching and the longest vote the
proof build has (three pairs, commit in cycle 11), and
c_read_trapped and c_read_closer (tb_commit) reach a read of an open
register that takes the schedule violation and a split duplicate that
commits a read of the register its own entry opened.

Pointer reads have no rule of their own. Pointers are written by PSET
from a register, by PSETI and by their own post-modify updates, never by a
pair, and the register read of PSET is covered by a_read_checked. The
operands are cut away in tb_core and do not exist in tb_commit, so the
values on the bypass are left to the bypass harness below. The top-level
test pair_split also checks by value that a split duplicate reads the
register and not its original's result.

Operand bypass
~~~~~~~~~~~~~~

The specification lets a consumer read a result before its pair compares,
because a mismatch discards every younger bundle before it commits. It
never lets a consumer use a value that the register file would never hold.
f_bypass_writer, f_bypass_commit and f_bypass_late state this at E1, for every operand of
a bundle that E1 hands to E2 (E1 valid, not held, no flush). The producer
is the early source that nd_operands selected (u_operands.early_first,
numbered as its source list) or the W port it selected (late_first). The
rule for which member writes is written again in the checker from the
pair rules, from the syllable fields mod, same_bundle, err_opc and the
partner on RefFU, and does not read wb_owner or fwd_reg.

Both assertions and their covers live in one bound checker,
rtl/issue/nd_bypass_checker.sv, bound into nd_core by nd_bypass_bind.sv.
In simulation they are concurrent assertions (a_bypass_writer,
a_bypass_value, a_bypass_reg, a_bypass_kept and the covers c_bypass_*). The proof build defines
ND_CHECK_BYPASS and the same flags are then asserted as immediate
assertions (f_bypass_*), as in the other harnesses.

f_bypass_commit and f_bypass_late compare the value at W only for a
producer at C that commits in the same cycle. A voted result is left out,
because a vote discards every younger bundle. f_bypass_reg (Check after W
below) follows every other operand to the W of its producer. Operators are
marked by ground commands before the core starts, or by the program itself
through a CSRW of the fault vector, as software may do, so errOpc needs no
cut.

Until the harness was corrected, make formal-bypass failed on
f_bypass_commit at step 8. Read signal by signal, the trace is this case:

- Bundle B0 (PC 0x00) holds a same-bundle pair that writes r6, the
  duplicate in A0 and its original in A2, neither marked. A0 therefore
  writes r6 and alone drives the register bypass. A1 holds a split
  original (TRF entry 4).
- B1 (PC 0x10) and B2 (PC 0x20) hold no bypass source of r6. The
  load-store unit holds E1 in step 6, so a bubble follows B1.
- In step 8 B0 is at C and commits without a vote (u_commit.fix clear),
  B1 is in E4, the bubble in E3 and B2 in E2. B3 (PC 0x30) leaves E1 with
  r6 as src1 of A2.
- nd_operands selects early source 19, which is A0 at C. E1 takes 0x10,
  A0's result at C as nd_dup_fwd passes it on, while the commit unit hands
  0x00 to W for A0 (c_wb_en set).

In the RTL both values are the same net, res_c of A0, so the difference
cannot come from the design, and the model that the solver was given had
no connection between them. The harness leaves the slot results as
undriven nets (nd_aslot_free), and the SystemVerilog reader drives such a
net from an x constant. prep ran before setundef, and its optimizer copied
the x into every net along the path. free_c, slot_bus.res_c, res_c, the
input and the output of nd_dup_fwd, commit_bus.c_ares, the result_i port
of nd_fdc and the checker's slot_c were each left tied to an x of their
own, and setundef -undriven -anyseq, in the script or in the flow's own
preparation that follows it, then made each of them a separate free input.
The harness thus let one slot show the bypass one result and the commit
unit another in the same cycle. The real core never does that, because
both read the one res_c output of the slot. The E2 to E4 results were
split in the same way, which explains the failure of the own-result check
at step 5. The earlier attempts with setundef and an anyseq attribute did
not help, because both still acted after prep.

The RTL is correct and was not changed. The harness now runs
setundef -undriven -anyseq directly after the reader and before prep
(dv/formal/bypass/bypass.sby), so every undriven net and every x constant
of the RTL becomes one free input that all its readers share. The checker
is unchanged.

The core harness (dv/formal/core/core.sby) had the same order, so its
copies of one free result were independent as well. It now makes its
undriven nets free before prep too. With that order make formal-retire
(BMC 20) passed and make formal-retire-cover reached c_vote_replay at step
21 again. make formal-retire-full was not run with the new order.

The case is the directed test pair_bypass: the pair of B0 in A0 and A2
commits at C while a reader in E1 takes r6, with the load-use wait of the
third bundle leaving a bubble in E3. The same pair is then read one to
five bundles behind it, behind load-use bubbles, as store data and by the
B slot, and with the original and then the duplicate marked through the
fault vector. Expected values come from the reference model through the
testbench's trace compare. A temporary probe on the checker, not kept in
the tree, showed that the reader of the case takes r6 from A0 at C in the
cycle that B0 commits, and that the test takes 15 operands from a pair
member at C. make top-pair_bypass and make vtop-pair_bypass (seed 1) pass.

The concurrent assertions of the checker ran under the project simulator
(make top-NAME, seed 1) in pair_bypass, pair_split, fault_errop and
vote_multi-two, and all four passed. To see them fire, the test bug
bypass_marked_member below was applied by hand to a copy of the tree.
a_bypass_writer then fired 10 times in fault_errop and 14 times in
pair_bypass, and a_bypass_value never fired. With the stuck operators of
fault_errop-stuck the trace compare also failed 19 times.

Results with the corrected harness, before the staged slots and the
check after W (see Check after W for the current figures):

.. list-table::
   :header-rows: 1
   :widths: 26 30 18 12 14

   * - Target
     - Checks
     - Depth, solver
     - Result
     - Run time
   * - make formal-bypass
     - f_bypass_writer, f_bypass_commit, f_bypass_late
     - BMC 12, smtbmc Bitwuzla
     - pass
     - 8 min 42 s (370 s)
   * - make formal-bypass-full
     - f_bypass_writer, f_bypass_commit, f_bypass_late
     - BMC 14, smtbmc Bitwuzla
     - pass
     - 18 min 55 s (747 s)

The run times were taken on a machine shared with other jobs (load about
24 on eight cores). The figures in parentheses are the processor time that
sby reports, which is closer to what an idle machine takes. make formal
runs formal-bypass, the CI depth, and make formal-full the stated depth 14.
Bitwuzla replaced abc bmc3, which was much slower here: with abc the same
depth 14 had not finished step 9 after 40 minutes, and depth 9 took 16 min
25 s (177 s of processor time). The value check alone (f_bypass_writer
removed with chformal on a copy of the script) also passed at BMC 14 with
Bitwuzla in 11 min 54 s. The own-result check stays in simulation only
and was not put back into the proof.

With the corrected harness, make formal-bypass-cover (cover 14, smtbmc
yices) reached f_bypass_e2 and f_bypass_pair at step 5, f_bypass_e3 at
step 6, f_bypass_e4 at step 7 and f_bypass_c at step 8, so the bound holds
operands taken from every stage and from a same-bundle pair. The run was
stopped in step 12 after 23 minutes, and a copy of the script with
Bitwuzla as the cover solver ran to the end of cover 14 (17 min 11 s) and
left f_bypass_split unreached. A marked split duplicate as the source of
an operand is therefore not within the proof's bound, probably because
its mark needs a committed CSRW of the fault vector and a refetch before
the pair can issue. The same temporary probe counted 3 such operands in
each of faultvec_bypass and fault_errop under the project simulator,
where the checker passed, so that case rests on simulation. make
formal-bypass-cover fails on the unreached cover.

The checker was run under the project simulator with seed 1 in these 27
top-level tests, before the harness was corrected, and all passed:
pair_split, sched_rules, sched_depth, fault_errop, fault_errop-stuck,
fault_errop-traffic, vote_multi-one, vote_multi-two, vote_multi-four,
vote_multi-orig, vote_sticky, vote_sticky-tmr, vote_noslot, vote_branch,
vote_clear, vote_exc, vote_long, vote_loop, vote_nomaj,
vote_replay_redirect, vote_reref, ecc_regs, ecc_dtcm, ecc_hold, ecc_itcm,
ecc_writeback and ecc_writeback-inflight. Verilator took the checker, and
pair_split, sched_rules, fault_errop, vote_multi-two and ecc_regs passed
under it (make vtop-NAME, seed 1).

Both bypass test bugs below fail on f_bypass_writer at step 5, now a clean
kill because the unchanged tree passes. Neither can fail on the value
check, because of how that check is stated. It compares the operand with
the W value of the slot that supplied it, and only when that slot writes.
A split original and a marked member with a healthy partner never write
at W (c_wb_en clear), and their own result is exactly what E1 took, so
f_bypass_commit, f_bypass_late and the own-result check all hold. The
simulation run above agrees: a_bypass_value stayed silent while
a_bypass_writer fired, even when the stuck operators of fault_errop-stuck
made the operand wrong. Both rows were also applied by hand to copies of
the tree whose script removes f_bypass_writer (chformal), and make
formal-bypass-full then passed in both, in 11 min 21 s and 11 min 34 s.
The value check therefore catches a wrong value from a producer that
writes, and the writer check catches a producer that does not. A check of
the operand against the value that the register itself holds after W
would catch both test bugs on its own, and it is not written yet.

Check after W
~~~~~~~~~~~~~

The checks at E1 see a producer only in the cycle its result is taken, so a
producer that never writes the register was left to the writer check.
f_bypass_reg closes that gap. Every operand that E1 takes from E2 to C is
kept with the bundle that supplied it and moves on with that bundle under
the same holds. When the bundle commits, the record moves to W, and there
the register after the W writes (the later port winning, as in the
register file) must equal the operand. A record is dropped when its bundle
is flushed or voted, because either discards every bundle that took it.
An operand taken from a W port is compared with the register after that W
in the same cycle.

In simulation, a_bypass_reg keeps one record per register and stage, so
two operands that took one register from one bundle must also agree with
each other. The proof follows one operand. An undriven net, which the proof
makes free, picks the register in reset, and two more pick the operand
and the cycle in which it leaves E1. Any failure shows for the operand it
concerns, and the solver never has to reason about two operands at once.
With every operand of a register in one record (the form that simulation
uses), step 9 of the proof did not finish in 24 minutes.

Two helpers carry the record to W, so that the solver needs only the last
cycle before W:

- f_bypass_ready: the slot an operand was taken from had its result final
  in that stage (rdy_e2 to rdy_e4 of the slot, every result in C). In
  simulation a_operands_final of nd_core_checker states the same.
- f_bypass_kept: until the bundle leaves C, the place the operand was taken
  from still writes the register by the pair rules and still offers the
  value (a_bypass_kept in simulation). The value of a marked split
  duplicate is not followed, because its original may be of another
  class, and its bundle then takes the schedule violation at C and never
  reaches W. f_bypass_reg still compares it at W.

The check after W and its helpers are compiled with ND_CHECK_BYPASS_W and
run in the task bypass_reg, which make formal-bypass and make
formal-bypass-full run beside the E1 checks. Its depth is 10. The first W
of an operand taken from E2 comes at step 9 (taken at step 5), and a cover
run reached f_bypass_reg_w there. Below depth 10 the check has nothing to
compare. Depth 10 follows the operands of the first bundles only, from
every stage, and a deeper bound grows too slow for CI.

We changed the bypass harness in three ways before the check was run,
because each would otherwise let the harness break the check where the
core cannot:

- nd_aslot_free let a result change between stages after it was final, so
  an ALU result taken from E2 could reach C as another value.
  nd_aslot_staged.sv keeps the kind of each syllable by stage as nd_aslot
  does. A stage where the result is not final yet holds a free value, and
  a final result moves on unchanged (from E2 for the ALU and shifter, from
  E4 for the one-pass MAC kinds, in C for MAC32, MUL32 and the FMA).
- The load result in E4 was free in every cycle, also while C was held. It
  now stays while C is held, and a load that is final in E4 keeps its
  result in C, as in nd_lsu. Only an external load gets its value in C,
  and the harness has none.
- A marked split duplicate was out of reach within 14 steps, because a mark
  needed a committed CSRW of the fault vector and a refetch. The core now
  starts when the solver picks, and ground commands may mark operators
  while it waits, as the debug unit can do while the core is stopped.

make formal-bypass runs both tasks side by side and passed in 12 min
48 s on the busy machine (load about 30 on eight cores). The E1 checks at
depth 12 took 12 min 47 s of it, against 8 min 42 s before the harness
changes, because the marked paths are open from the first bundle, and
bypass_reg took 10 min 55 s (401 s of processor time). An earlier run of
the E1 checks at depth 12 with the changed harness, at a higher load, took
28 min 33 s (557 s). make formal-bypass-full passed in 19 min 8 s, with
the E1 checks at depth 14 taking all of it and bypass_reg 5 min 53 s.

A cover run with the changed harness (smtbmc yices) reached
f_bypass_e2, f_bypass_split and f_bypass_pair at step 5, f_bypass_e3 at
step 6, f_bypass_e4 at step 7, f_bypass_c at step 8 and f_bypass_reg_w at
step 9. It was stopped in step 10 after 56 minutes with f_bypass_reg_split,
a marked split duplicate followed to W, not reached. That case rests on
simulation, where c_bypass_reg_split was reached once each in
faultvec_bypass, faultvec_bypass-mac and fault_errop.

In simulation the new assertions held in pair_bypass, pair_split,
faultvec_bypass, faultvec_bypass-mac, fault_errop, fault_errop-stuck,
vote_multi-two and vote_multi-orig under the simulator, and in
pair_bypass, pair_split, faultvec_bypass, faultvec_bypass-mac,
fault_errop and vote_multi-two under Verilator (seed 1 throughout). The Verilator cover counts of c_bypass_reg were 17 in
pair_bypass, 45 in pair_split, 13 in each of faultvec_bypass,
faultvec_bypass-mac and fault_errop, and 1 in vote_multi-two. With
bypass_split_original applied to a copy of the tree, pair_split failed
under the simulator with a_bypass_writer, a_bypass_reg and a_bypass_kept.
With bypass_marked_member, pair_bypass failed on a_bypass_writer and
a_bypass_kept only, because its marked member computes the right value,
and fault_errop-stuck, whose stuck operator makes the value wrong, also
failed on a_bypass_reg (2 times).


Depths and results
~~~~~~~~~~~~~~~~~~

With free fetch the first bundle reaches C in step 7. Behind the real fetch
the first vote cannot finish before about cycle 30 from reset. The core
harness is still too large for induction, and the BMC steps grow hard, so
exactly-once retirement is bounded. Its stated depth is 22, because the
cover c_vote_replay reaches the commit of a bundle replayed after a vote at
step 21. With two load-store slots depth 22 took 19 minutes on the busy
machine, and every step past step 18 took about twice as long as the one
before. The third load-store slot and its generators made each step
slower again (step 19 started after 13 minutes under load), so CI now runs
depth 20. That holds the commit of a bundle replayed after a generator
vote, which the cover c_gen_replay reaches at step 19, but not the commit
of a bundle replayed after an arithmetic vote. make formal-retire-full
keeps depth 22, and passed on the tree with three load-store slots in 16
minutes alone (Runs for release 1.1).

Depth 22 holds the bundles that reach C by step 21 with their traps,
exceptions, interrupts, branches and votes, and the commit of a bundle
replayed after a vote. Because a_retire_in_flight is checked in every
cycle, it also follows the rewind at the start of a vote and the replayed
bundles on their way to C. We kept the cuts of the harness as they
were. With only two of the 64 interrupt lines left free, the unrolled
model at step 17 had 3 % fewer variables, too little to matter.

The voting exit is proved for every depth by k-induction on the commit
harness, with the helper invariants a_seq_* of the table above. smtbmc
reports the induction successful after its second step. The length is 14,
so that the base case holds the longest vote of the proof build from its
start in step 1 to its commit in cycle 11, and a test bug that breaks a
helper invariant fails there with a trace. Unchecked reads are proved for
every depth by k-induction of length 5.

The runs below were made on 21 December 2026 on the shared eight-core
machine while other work kept it busy (load average about 25), so the run
times are well above those of a quiet machine. Run times are wall clock
from the sby summary and include building the model.

.. list-table::
   :header-rows: 1
   :widths: 24 28 18 14 16

   * - Target
     - Checks
     - Depth, solver
     - Result
     - Run time
   * - make formal-retire (depth 20 before CI took depth 22)
     - a_retire_in_order, a_retire_once, a_retire_in_flight, a_retire_tag
     - BMC 20, abc bmc3
     - pass
     - 4 min 37 s
   * - make formal-retire-full
     - a_retire_in_order, a_retire_once, a_retire_in_flight, a_retire_tag
     - BMC 22, abc bmc3
     - pass
     - 18 min 52 s
   * - make formal-retire-cover
     - c_vote_replay
     - cover 22, smtbmc yices
     - reached at step 21
     - 1 min 35 s
   * - make formal-vote
     - a_vote_exit, a_vote_bundle and the helpers a_seq_*
     - k-induction 14, smtbmc Bitwuzla
     - proved for every depth
     - 1 min 14 s
   * - make formal-vote-cover
     - c_vote_commit, c_vote_mcheck, c_vote_three, c_vote_longest
     - cover 16, smtbmc yices
     - all reached, the longest vote at step 14
     - 18 s
   * - make formal-reads
     - a_read_checked, a_shadow_state
     - k-induction 5, smtbmc Bitwuzla
     - proved for every depth
     - 18 s
   * - make formal-reads-cover
     - c_read_trapped, c_read_closer
     - cover 8, smtbmc yices
     - both reached at step 3
     - 9 s

On the tree with three load-store slots the proofs were run again, one or
two at a time beside other work (load 17 to 52), with these results and
CPU times:

- make formal-retire: BMC 20 passes, 271 s CPU. The solver finished step
  16 after 36 s, 17 after 65 s, 18 after 143 s and 19 after 306 s.
- make formal-retire-cover: c_gen_replay reached at step 19. A run beside
  other work was stopped in step 21 after 53 minutes. Alone on commit
  c131d87, make formal-core-full reached c_vote_replay at step 21 (331 s)
  and proved make formal-retire-full's depth 22 (984 s).
- make formal-vote, with a_gen_no_commit, a_gen_third and
  a_gen_third_req: proved by k-induction of length 14, 169 s CPU. Its
  covers were all reached: c_gen_third_marked and c_gen_third_member at
  step 4, c_gen_rewind and c_gen_three at 6, c_gen_mcheck and
  c_vote_mcheck at 8, c_vote_commit and c_gen_mixed at 9, c_vote_three at
  12 and c_vote_longest at 14.
- make formal-reads: proved by k-induction of length 5, 24 s CPU, and
  both read covers reached at step 3.
- make formal-tcm: k-induction of length 16 on both arbiters, 64 s CPU.
- make formal-bypass: BMC 12 and BMC 10 (bypass_reg) pass, 1,868 s CPU
  for the two.

make formal runs formal-tcm, formal-retire, formal-commit (the vote and
reads tasks and their covers in one call), formal-miter and formal-bypass
side by side. The tasks of one proof file share a status database of the
proof tool, and four calls on one file side by side failed on it, so they
run in one call. make formal-full takes formal-core-full (formal-retire-full
and formal-retire-cover in one call), formal-miter-full and
formal-bypass-full in place of their CI forms. make formal as a whole was
not run for these figures. Its time in CI is part of the README's .ci/run
figure.

No proof found a bug in the RTL.

The bound checkers, with the tags of nd_retire_checker and the sequencer
invariants of nd_commit_checker, were run under the project simulator with
seed 1 (make top-NAME) in these 27 top-level tests, which all passed:
vote_multi-one, vote_multi-two, vote_multi-four, vote_multi-orig,
vote_long, irq_vote, vote_replay_redirect, vote_branch, vote_loop,
vote_exc, vote_nomaj, vote_clear, vote_reref, vote_sticky,
vote_sticky-tmr, vote_noslot, dbg_vote, dbg_vote_mcheck, fma_vote,
review_two_mismatch, pair_split, sched_rules, irq_loop, exc_causes,
fault_errop, probe_trap_loop and vote_nomaj-softreset. A first version of
the sequencer invariants used the cycle numbers of the proof build and
fired in vote_multi-four and vote_multi-orig, which vote four pairs. The
bounds now follow NumAslots (the longest vote commits in cycle
2 * NumAslots + 5, 13 in the shipped build). make verilator-tests, which
runs every top-level test, kernel and random program under Verilator with
the bound checkers built in, passed with the final checkers (seed 1, 306
runs, none failed). The other runs of make test under the project
simulator were not repeated with the new checkers.

To see that the checkers can fire, test bugs below were applied to copies
of the tree (dv/scripts/formal_testbugs.py's copy and row) and run under
the project simulator. With retire_replay_twice, vote_multi-two failed on
nd_retire_checker ("bundles in R to C (valid 000011) do not match replay
positions 12 to 12") beside the replay and core checkers' own assertions.
With vote_issue_late, vote_multi-two failed on a_vote_seq_issue_cycle of
nd_commit_checker ("vote issue in cycle 3, due in cycle 2").

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

dv/formal/testbugs.tsv lists deliberate test bugs, one line of RTL each.
dv/scripts/formal_testbugs.py copies the tree, applies one row, runs the
proof the row names and requires it to fail on an assertion. When the
expect column names assertions, every one of them must fail, so that a row
can require two independent checks to see its bug. A build error or a
time-out does not count as a catch. make formal-testbugs runs every
row and is not part of CI. These are deliberate test bugs, applied only to
copies of the tree.

.. list-table::
   :header-rows: 1
   :widths: 20 34 18 28

   * - Row
     - Test bug
     - Proof
     - Result
   * - retire_e1_hold_copy
     - A bundle held at E1 also moves on to E2, so it retires twice.
     - make formal-retire
     - failed, a_retire_in_flight at step 5 (121 s). The PC chain alone
       failed at step 9.
   * - retire_rewind_self
     - Replay restarts at the voted bundle itself instead of the bundle
       after it, so the voted bundle commits twice.
     - make formal-retire
     - failed, a_retire_in_flight at step 10 (111 s), when the vote
       rewinds. The PC chain alone failed at step 21, beyond the CI depth.
   * - retire_replay_twice
     - A replay does not move the read pointer, so the replayed bundle
       issues twice.
     - make formal-retire
     - failed, a_retire_in_flight at step 16 (200 s), when the replayed
       bundle enters R
   * - retire_self_loop_twice
     - A bundle whose resolved next PC is its own PC stays at C after its
       commit and commits again.
     - make formal-retire
     - failed, a_retire_in_flight and a_retire_tag at step 9 (112 s).
       With the PC chain alone the proof passed at depth 20.
   * - retire_lost_last
     - A bundle leaving E3 is lost when nothing follows it in E2.
     - make formal-retire
     - failed, a_retire_in_flight at step 7 (93 s), in the cycle of the
       loss. The PC chain alone failed at step 11, when a later bundle
       retired.
   * - vote_wait_replay
     - The vote waits for an empty replay buffer before its commit, which
       never comes while discarded bundles wait in it.
     - make formal-vote
     - failed, a_seq_wait at step 9 (402 s, most of it writing the
       traces)
   * - vote_pair_kept
     - A pair stays pending after its third issue, so the vote never stops
       issuing.
     - make formal-vote
     - failed, a_seq_drained at step 4 (33 s)
   * - vote_issue_late
     - After every third issue the sequencer waits a cycle, as it should
       only after a pair that uses the lanes twice, so each pair issues a
       cycle late.
     - make formal-vote
     - failed, a_seq_issue_cycle at step 5 (77 s). a_vote_exit holds,
       see below
   * - reads_skip_src2
     - The schedule check ignores src2 of the arithmetic syllables.
     - make formal-reads
     - failed, a_read_checked at step 3 (59 s)
   * - reads_closer_any_entry
     - Any split duplicate may read an unchecked register, whatever entry
       opened it.
     - make formal-reads
     - failed, a_read_checked at step 3 (57 s)
   * - reads_skip_bslot
     - The schedule check ignores rs of the B slot.
     - make formal-reads
     - failed, a_read_checked at step 3 (52 s)
   * - bypass_split_original
     - A split original drives the register bypass.
     - make formal-bypass, expects f_bypass_writer and f_bypass_reg
     - failed, f_bypass_writer at step 5 and, in bypass_reg, f_bypass_ready
       and f_bypass_kept at step 5 and f_bypass_reg at step 9 (1,072 s)
   * - bypass_marked_member
     - Both members of a same-bundle pair drive the register bypass, so a
       marked member in the later slot wins.
     - make formal-bypass, expects f_bypass_writer and f_bypass_reg
     - failed, f_bypass_writer at step 5 and, in bypass_reg, f_bypass_ready
       and f_bypass_kept at step 5 and f_bypass_reg at step 9 (1,141 s)
   * - vote_gen_first_commit
     - A bundle with a generator mismatch commits from the attempt that
       found it, outside the vote.
     - make formal-vote
     - failed, a_gen_no_commit at step 6 (102 s CPU). The same change
       fails make formal-retire on a_retire_in_flight at step 13
   * - vote_gen_third_member
     - The third of an access is its own preferred AGU whenever that one
       is unmarked, even when it belongs to another mismatching pair.
     - make formal-vote
     - failed, a_gen_third at step 3 (22 s CPU). Accesses 0 and 2
       mismatch with generator 2 marked, and access 0 is given generator
       4, which is in the pair of access 2

The retirement and vote rows were run by dv/scripts/formal_testbugs.py
with their names. The two bypass rows were run the same way after the
check after W was added, the other rows were not run again. The core harness was
changed after these runs to make its undriven nets free before prep
(Operand bypass), and the retirement rows were not run again after it. The results of the PC chain alone come from copies with the
core harness before the tags (retire_self_loop_twice, retire_lost_last)
or from the earlier runs of this table (retire_e1_hold_copy,
retire_rewind_self).

vote_issue_late leaves the voting exit within its bound. With three pairs
that use the lanes once, its commit comes in cycle 11 instead of 9, no
later than the longest vote of the design, so a_vote_exit and the bounds
of a_seq_issue and a_seq_wait rightly hold. The proof fails on the helper
a_seq_issue_cycle, which ties every issue to the cycle the sequencer
design gives it. A bug of this kind is found by the schedule of the
proof, not by the requirement.

On the tree with three load-store slots, the five retirement rows, the
three vote rows and the three read rows were run again and failed as
above: a_retire_in_flight at steps 5, 10, 14, 9 (with a_retire_tag) and
7, then a_seq_wait at step 9, a_seq_drained at step 4 and
a_seq_issue_cycle at step 5, and a_read_checked at step 3. The two bypass
rows and the two release 1.0 miter rows were not run again on that tree.


The miter rows of the same table:

.. list-table::
   :header-rows: 1

   * - Row
     - Change
     - Proof
     - Result
   * - miter_value_unchecked
     - nd_fdc compares the flags of a pair but not the values.
     - make formal-miter MITER_CLASSES=alu
     - failed, the record compare at step 11 (481 s)
   * - miter_majority_outvoted
     - nd_vote writes back the outvoted member's value.
     - make formal-miter MITER_CLASSES=alu MITER_CI_DEPTH=19 MITER_CI_SKIP=18
     - failed, the record compare at step 18 (1,025 s)

The outvoted majority is only seen when a voted bundle commits, in step 18
at the earliest (Fault miter, Runs), which is beyond the depth that the
proof reaches. Its row therefore checks step 18 alone: the solver's skip
option unrolls steps 0 to 17 without checking them. The failure is a trace from
reset in which the faulty copy votes on its first bundle in step 10 and
that bundle's record, its first after the vote, differs from the
fault-free copy's in step 18. So the miter catches this bug, but the row
is no proof that steps 0 to 17 hold. The same change applied by hand to a copy of the
RTL fails make formal-miter-sim with seeds 1, 2 and 3 (1, 1 and 495
mismatching records).

miter_marked_agu_own_address makes a slot's access, pointer write and
forwarded pointer come from its own AGU even when that AGU is marked
(gen_value in nd_lsu). It fails the generator task (make formal-miter
MITER_CLASSES=gen) at step 11 on the record compare, in a trace that
starts with the AGU of L0 marked and faulty (446 s CPU).

Fault miter
-----------

The fault miter checks the repair scheme as a whole on the proof build
(three arithmetic slots, 8-bit data, eight registers). Two copies of the
core run the same program side by side. Copy 0 is fault-free. In copy 1
one operator, of the class that the proof task names and on a slot that
the solver picks once, has its result bus replaced by a free value in
every cycle, so it may be right in one cycle and wrong in the next. The harness is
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
specification allows when the scheme cannot vote (:doc:`pairs`, Outcomes).
Its machine-check record and everything after it are not compared. Nothing
else is exempt, so a vote that commits the wrong value, a missed mismatch, a
wrong mark or a replay that loses or repeats a bundle all fail the proof.

The proof form is a set of immediate assertions in tb_miter. The same two
properties are written as concurrent assertions in
dv/formal/miter/tb_miter_checker.sv, which is bound into the harness in
simulation.

Assumptions
~~~~~~~~~~~

The program is a table of four bundles that the solver picks once. The
bundle at PC p is entry p[2:1]. Both copies therefore see the same program
whatever their timing, and unrelated PCs may share an entry, which is still
a valid program. A bundle is built in slot order from up to three parts,
each present or not:

- a same-bundle pair, made from one free arithmetic syllable placed on two
  different slots that name each other in RefFU, the original with the
  duplicate bit clear, so the members agree in every other field and no
  split pairs are reached
- one load-store syllable on L0 or L1
- one branch-slot syllable

A bundle holds at least one syllable and the stop bit is set on its last.
These rules follow the scheme's compiler as given in :doc:`pairs` (Proof
build assumptions), and two more are assumed:

- CSRR and CSRW only on STATUS to FRM, TRFOPEN, VOTECFG, LEAKPERIOD and
  HARTID, so no fault state, counters, loop, interrupt or MPU registers
- no LOOP

Everything else is free: opcodes, registers, immediates, RefReg, loads,
stores, pointer setup, branches, traps, RTE, TRFDROP, SYNC and HALT.
Undefined encodings are allowed too and take their exception in both
copies.

Tasks
~~~~~

Each task fixes the operator class that carries the fault (ALU, shifter,
MAC lanes or FMA), and the slot stays free. The four classes run as four
tasks side by side and together cover every fault site, as one task with a
free class would, but each task's model carries the cuts of its own class
only.

The narrow tasks (ci, full, cover and reach) shorten the program further to
what a vote, a mark and a replay need. Every bundle is one pair, and the
pair's opcode is an ALU operation (0x00 to 0x17) or, in all tasks but the
ALU one, an operation of the faulty class (shifter 0x20 to 0x2f, MAC 0x30
to 0x3f, FMA 0x18 to 0x1f, undefined codes among them included). Both
limits are built into the table rather than assumed, so that the tools
can treat the missing syllables and opcode bits as constants. The wide
tasks keep the whole table above.

What the narrow tasks leave out:

- loads, stores, pointer updates, branches, CSR accesses, traps other than
  those of undefined arithmetic opcodes, RTE, TRFDROP, SYNC and HALT, so
  the records compared hold register and accumulator writes and the
  exception records only
- a program that mixes operations of two classes other than the ALU
- the undefined codes outside the ranges above

Cuts
~~~~

The harness instantiates nd_core and nd_mem below nd_top, twice. What the
cuts leave out:

- Fetch and the ITCM. The harness feeds D directly from the table, with
  the sequential PC as prediction, so the BTB, the fetch buffer, the
  aligner, hardware loops, fetch ECC errors and fetch faults are not in the
  proof. A redirect restarts the harness's PC one cycle later.
- The DTCM macros. Each of the 16 macros of a copy is a model that keeps
  one written word and reads zero elsewhere, the reset content of the
  behavioural RAM. Runs that write a second word into one macro are left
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

The result nets of the faulty class in copy 1 are cut in the proof script
(expose -cut), and each is driven by a multiplexer in the harness that
takes the free value on the chosen slot and the operator's own result on
the others.

We kept nd_mem in both copies. Replacing it by a small memory behind the
load-store interface would also replace the load-store pipeline, the
pointer file and the store buffer, whose timing decides when a bundle
commits, and the narrow tasks remove its load-store traffic anyway.

Runs
~~~~

The runs below were made on 21 December 2026 on a shared machine with a
load of 18 to 26 on eight cores, so every time is two to four times what
one free core would take. The model build (reading, flattening, the cuts
and the solver's own model) took 6 to 9 minutes of each task's wall time
here and about 3 minutes of CPU time. ABC needs an AIG model on top, which
took another 4 minutes of CPU time (7 minutes here).

.. list-table::
   :header-rows: 1

   * - Target
     - Tasks, depth, engine
     - Result
     - Time
   * - make formal-miter MITER_JOBS=2
     - ci_alu, ci_shf, ci_mac, ci_fma, depth 12, smtbmc yices
     - all four pass, steps 0 to 11
     - 22 min 12 s, 1,178 s CPU for the four
   * - make formal-miter-full MITER_TIMEOUT=4500
       MITER_FULL_TASKS='full_alu full_shf reach' MITER_JOBS=3
     - full_alu, depth 30, ABC bmc3
     - no failure in steps 0 to 13 (frame 12 done after 472 s of the
       solver, frame 13 after 2,764 s), step 14 unfinished, time-out, so a
       failure
     - 75 min
   * - (same run)
     - full_shf, depth 30, ABC bmc3
     - no failure in steps 0 to 12 (frame 12 done after 436 s), step 13
       unfinished, time-out, so a failure
     - 75 min
   * - (same run)
     - reach, depth 24, smtbmc yices
     - expected failure found: the voted bundle's writes compared in step
       18
     - 11 min 35 s
   * - make formal-miter-full MITER_FULL_TASKS=full_mac
       MITER_FULL_DEPTH=13 MITER_TIMEOUT=3300 MITER_JOBS=1
     - full_mac, depth 13, ABC bmc3
     - pass, steps 0 to 12 (frame 12 done after 2,294 s)
     - 53 min
   * - not run
     - full_fma at any depth beyond the CI depth
     - the FMA class is checked to step 11 only
     - none

The stated depth of 30 is not reached in this second attempt either. The
best depth is 14 (steps 0 to 13 without a failure) on the ALU task of make
formal-miter-full, after 75 minutes and a time-out in step 14. The
shifter and MAC tasks reach depth 13 and the FMA task the CI depth of 12.
The first attempt stopped in step 12 after 69 minutes on one task with a
free class, so the cuts gained two steps on the ALU task.

A proof at depth 19 is what it takes to check a voted bundle's writes. The
reach task found the first trace in which they are compared: the first
bundle reaches C in step 10, votes, and its record is compared in step 18,
after the vote, the mark and the errOpc of a replayed bundle. The same trace
shows the replay after the discarded bundles, so five of the six covers
are reached by step 18. The cleared mark is not in it, because clearing
needs eight agreeing compares after the mark. make formal-miter-cover,
which searches each of the six covers on its own, was not run in this
round, so the cleared mark is still unreached in the proof.

Before the runs above we measured the engines on the ALU task, by hand from
the generated proof script with only its engine lines changed:

- The narrow task with ABC bmc3 solves frames 0 to 11 in 3.5 s, frame 12
  in 378 s, and had not finished frame 13 after 17 minutes.
- The wide task with smtbmc and Yices needed 2.5 minutes for steps 0 to
  10 and had not finished step 11 after 5 minutes. Bitwuzla was slower
  (step 8 unfinished after 7 minutes) and was stopped.
- In the narrow task smtbmc with Yices solves step 11 in about a minute,
  where ABC needs under a second, but smtbmc saves the 7 minutes of the AIG
  model, so CI uses smtbmc.

Boolector and ABC pdr were not tried, because the CPU budget of this round
went to the runs above. We did not find out why the cost grows so steeply
after frame 11. Our guess is that the free result is taken in every cycle,
also while the operator is idle, so copy 1's stage registers part from
copy 0's at once and the solver cannot merge the two copies' logic. A next
attempt could let the free value in only while the slot holds a valid
operation, which narrows the fault model and would have to be argued, or
try an engine that first proves the copies' registers equal by induction.

CI runs make formal-miter, the narrow tasks at depth 12. On the figures
above each task needs about 5 minutes of CPU time, so the four side by side
on eight cores should take about 5 to 6 minutes with the model build, down
from 13. That is an estimate from the CPU times: the target was not run on
an idle machine.

Generator task
~~~~~~~~~~~~~~

The gen task puts the fault on one of the six address generators. The
proof script cuts copy 1's AGU and CHK result nets (64 bits, pointer over
address) of every load-store slot, and the harness drives the chosen
generator's with a free value in every cycle. Every bundle of its program
holds one LD, ST or PSETI syllable (MITER_LSU_ONLY), so pointers are set up
by PSETI from the reset value zero. A free, equal pointer-file start state
was not built. Both copies may start with the faulty generator marked, by
a GROUND retire in the first cycle after reset while the core is still
stopped. Besides the record compare, the fault-free copy must never
report a generator mismatch, and a generator machine check never excuses
the faulty copy.

The runs were made on the same shared machine (load 27 to 56):

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Time
   * - make formal-miter MITER_JOBS=2, the five CI tasks
     - alu, shf, mac, fma and gen pass at depth 12
     - 2,323 s, 2,153 s CPU for the five
   * - make formal-miter MITER_CLASSES=gen MITER_JOBS=1
     - pass at depth 12
     - 844 s, 415 s CPU
   * - make formal-miter-full MITER_FULL_TASKS=full_gen
       MITER_ENGINE="smtbmc yices"
     - no failure in steps 0 to 11, step 12 undecided after 8 minutes,
       stopped, so depth 12 of the 30 required
     - stopped in step 12
   * - make formal-miter-cover-gen (depth 30)
     - the first bundle votes at step 10, a generator vote at step 15 and
       the replay starts at step 17. The replayed bundle's writes were
       not compared by step 24, and the solver stopped at step 25 with an
       unexpected end of its output, so the run is undecided
     - 2,865 s, 1,160 s CPU

The generator vote at step 15 lies beyond the CI depth of 12, so ci_gen
checks every write up to the start of the vote and the masking of a
marked generator, which miter_marked_agu_own_address fails, but not the
writes of a bundle after a generator vote. make formal-miter-sim
MITER_SIM_ARGS="+FAULT_GEN=k [+MARKED]" passed for each of the six
generators, marked and not: the unmarked runs voted once and compared the
replayed bundle (719 writes), the marked runs voted nothing (723 writes).
The wide task wide_gen is written and was not run.

Simulation counterpart
~~~~~~~~~~~~~~~~~~~~~~

make formal-miter-sim runs the same harness under the simulator
(dv/formal/miter/tb_miter_sim.sv), with the concurrent assertions of
tb_miter_checker. The program is random and fills the same four-entry
table: every bundle holds one pair on two random slots with a random
operation, registers and RefReg, and sometimes a load-store and a
branch-slot no-op. The first bundle puts the faulty operator to work. The
faulty operator is random (+FAULT_SLOT, +FAULT_CLASS) and its result net is
forced to a new random value on every falling edge, through the hook paths
of :doc:`interface`. The DTCM is the behavioural RAM. A run fails on a
failed assertion, and also when no write was compared, no vote happened or
the voted bundle's writes were never compared (unless the faulty copy took
a machine check).

Seeds 1 to 12 were run with 2,000 cycles each. All twelve passed, with 495
to 1,976 records compared a run. Every run voted once, marked the operator,
replayed the discarded bundles and compared the voted bundle's writes, and
eight of them decoded a syllable with errOpc afterwards. No run cleared a
mark, because a random result almost never agrees eight times in a row.
The records left in the queue at the end (3 to 12) are the fault-free
copy's lead after one vote.


Coverage
--------

We measure line and branch coverage of the RTL and the cover points of this
plan with Verilator. Its build in dv/scripts/run_test.sh contains the bound
checkers of every unit, the cover modules dv/tb/tb_cover_*.sv and their
binds, and is made with ``--coverage-line``, ``--coverage-user``,
``--x-assign unique`` and ``--x-initial unique``. Every run starts from a
random state drawn from its seed (``+verilator+rand+reset+2``) and leaves a
coverage.dat beside its log. Verilator ends a run with exit status 0 after
a failed assertion, so run_test.sh fails a Verilator run on any ``%Error``
line of its log.

``make coverage`` runs every top-level test, kernel and random program under
Verilator, and the FMA unit testbench (``make vunit-fma``, the only unit
testbench built under Verilator so far). dv/scripts/cover_merge.py merges the
data files with verilator_coverage and counts:

- Lines are the source lines of Verilator's statement blocks and branches
  are its if, else and case arms, in the files under rtl/. The bound
  checkers and binds (\*_checker.sv, \*_bind.sv) and the cover modules are
  not counted. The instances of one module add up, so a line is covered
  when any instance runs it.
- A cover property counts as one bin, named from its cover instance down. A
  covergroup bin is named by its type, so the three FMA instances and the
  FMA testbench add up.
- The targets are 90% of lines and 90% of branches. The run fails below
  either, on a missing data file (that of a test listed in
  dv/tests/cases/known_failures.txt is printed as not counted), on an unreached bin without a listed
  reason, and on a listed exclusion or bin that no longer applies.

Excluded lines and the reasons of unreached bins are kept in
dv/coverage_exclusions.txt, one entry a line with its reason. The merged
data, a table per file, the missed points and every bin with the runs that
reach it are written to build/coverage.

The cover points sit in six modules, each bound into the unit whose
signals it reads:

=============================  ===================================================
Module (bound into)            Bins
=============================  ===================================================
tb_cover_commit (nd_commit)    vote outcomes (duplicate marked, original marked,
                               transient, both members re-executed, no majority,
                               permanent), one to four mismatching pairs at the
                               start of a vote (cg_vote_pairs), a vote with a
                               kept trap request, with a taken branch and with
                               an external access in the bundle, a vote in the
                               last bundle of loop 0 and of loop 1 while it
                               counts, a mark cleared by an agreeing run, a
                               fault-log overflow, interrupt entry at depth 1
                               to 7 (cg_irq_depth), the depth machine check,
                               machine checks 3, 4, 5, 6, 8 and 10 from double
                               errors, every halt reason while halted
tb_cover_top (nd_top)          every response on B and R of s_axi and m_axi,
                               corrected words in the ITCM, DTCM, pointer,
                               register and accumulator files, MPU hit and miss
                               (some enabled region covers the granule or none)
                               for user and supervisor fetches and data
                               accesses, a re-execution issued to a slot whose
                               FMA has a syllable in E2 or E3
tb_cover_fma (nd_fma)          each rounding mode against each result class and
                               against the NX, UF, OF and NV flags of a new E4
                               result (cg_fma_result)
tb_cover_dtcm (nd_dtcm)        every pair of the six DTCM requesters (L0, L1,
                               DMA, debug, store buffer, scrubber) asking for one
                               bank in one cycle, loads only for different rows,
                               and three loads of one bundle to one row, to one
                               bank with three different rows and to three banks
tb_cover_gen (nd_vote)         for each of the six generator accesses, a vote in
                               which the third agrees with the AGU, agrees with
                               the CHK, differs from both (no majority), or is
                               not found (no eligible third), one, two and three
                               generator mismatches at the start of an episode
                               (cg_gen_accesses), a generator mismatch beside an
                               arithmetic one
tb_cover_stbuf (nd_stbuf)      three stores of one bundle to one byte, to one
                               doubleword (bytes of one half, more than one
                               byte) and to three banks
=============================  ===================================================

tb_cover_gen reads the ports of nd_vote_seq (start_i, pairs_i) and of
nd_gen_vote (gen_i, vote_o, record_o) and nd_vote's core_rst_ni.
tb_cover_stbuf reads the insert ports of nd_stbuf. The bins of the
generator votes are reached by the gen_vote-flip and -stuck tests of each
generator, gen_delay-two and -three (two and three mismatches, no eligible
third), vote_long-gen_fma (beside an arithmetic mismatch) and
cov_gen_nomaj-l0 to -l2 (no majority on each access), and the three-load
and three-store bins by ldst_three, ldst_three-dma, ls3_slots and
gen_review. The older bank-conflict bins of tb_cover_dtcm and the MPU data
bins of tb_cover_top still name L0 and L1 only.

Verilator gives every cover property inside a generate loop one shared
name, so indexed bins are written as covergroup bins or as cover properties
of their own.

With irq_nest7, ecc_ptr and dma_hole added and the commit covergroups
sampled with arguments, make coverage was run with seed 1 and two jobs
(2,430 s on a shared machine), and every Verilator run passed. The figures
of the latest run of make coverage (lines, branches, cover bins and runs
merged) are given in the README, Measured results.

The run of make ci before them (eight jobs, with the checkers of the proofs
and the FMA checker reading ahead of its forced nets) had merged 307 runs
and reached 121 bins and 1,225 branches.

The first run of the coverage work, with two jobs, had found the two FMA
stuck-at tests failing the FMA checker, which then read the forced output
net. That first run took 3,318 s with two jobs on a machine shared with
other work, so it is no measure of CI time.

The runs that reach each bin are written to build/coverage/bins.txt. In
short:

- Vote outcomes: the dbg\_, fault_alu-flip and vote\_ tests. Both members
  re-executed and the transient outcome come from vote_noslot,
  fma_noslot-flip and dbg_retire, no majority from vote_nomaj,
  fma_vote-nomaj and dbg_vote_mcheck, the permanent mark from vote_clear
  and review_two_mismatch. One to four pairs: the dbg\_ tests,
  review_two_mismatch, vote_multi-three and vote_multi-four.
- A kept trap request during a vote: dbg_vote and irq_vote. An external
  access in the voted bundle: vote_exc and review_ext_access-mismatch. A
  taken branch in the voted bundle: vote_branch_taken.
  The last bundle of loop 0: fault_loop and vote_loop-inner_first, of
  loop 1: vote_loop-outer_first. A mark cleared: vote_clear and
  vote_sticky. Fault-log overflow: dbg_vote and irq_vote. A re-execution
  beside an FMA in flight: the fma_vote-flip tests.
- Every FMA bin is reached by fma_ops, fma_random, fma_frm and fma_holds,
  and by the FMA unit testbench.
- Interrupt entry at depths 1 to 7: irq_nest7, which alone goes deeper
  than four. irq_random reaches depth 4, irq_nest 3 and irq_timed 2, and
  every interrupt test depth 1. The depth machine check: irq_depth,
  exc_nested and probe_trap_loop.
- MPU hit and miss for both modes, fetch and data: mpu_perms, with
  mpu_boundary, mpu_mismatch and irq_user for supervisor mode.
- Halt causes: every test for the reset and HALT causes, dbg_break for
  breakpoints and watchpoints, dbg_control for steps and requests.
- Bank conflicts: dbg_tcm reaches all pairs with the debug port, and the
  kernels, fma_holds, ldst_banks and the random programs the others.
- AXI: ext_error and ext_error-decerr on m_axi, review_store_ecc (SLVERR
  on B and R), ecc_dtcm (SLVERR on R), arith_alu-dma_decerr (DECERR on
  B) and dma_hole (DECERR on R) on s_axi.
- Corrected words and double errors: the ecc\_ and probe_ecc tests,
  review_store_ecc for machine check 8, ecc_ptr for a corrected pointer
  word and machine check 10.

Bins not reached, as listed in dv/coverage_exclusions.txt:

- EXOKAY on B and R of both ports (four bins). The slave ignores AxLOCK,
  and the master ties it to 0, so no exclusive access is ever made.

Known weaknesses of the cover points:

- The earlier make coverage run found cg_irq_depth reading the depth after
  the entry had raised it under Verilator 5.052 (irq_levels, whose
  handlers run at depth 1 only, landed in bin depth2). We could not make
  this tree do it again: in one Verilator build with the old form and a
  display of depth_i in its block, and in another with the old and the new
  form side by side, both sampled the cycle of the entry. A coverpoint
  reads its signals outside the block that calls sample(), so when it
  samples may depend on how the simulator orders that block. cg_irq_depth
  and cg_vote_pairs therefore take their values as arguments of sample(),
  which the calling block reads at the edge like any other statement. Under Verilator the entries of irq_levels land in
  bin depth1, and irq_nest7 puts one entry into each bin from depth2 to
  depth7 and two into depth1. The project simulator does not build the
  cover modules in make test. Built with them by hand for irq_nest7, it
  reported cg_irq_depth fully covered with either form, where a sample one
  cycle late would have missed bin depth1. cg_fma_result takes the
  rounding mode, class and flags of a new E4 result as arguments in the
  same way. In the FMA unit testbench under Verilator each of its 49 bins
  now counts the same results as the reference vectors, where the old form
  differed in 24 bins, most of them flag bins. The project simulator, built
  with the cover modules by hand, reports all 49 bins covered with either
  form.
- The MPU bins take a hit as any enabled region covering the granule,
  not as an allowed access.
