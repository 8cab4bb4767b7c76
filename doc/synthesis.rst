Synthesis
=========

We synthesize the full-size nd_top for the ASAP7 slow corner (regular
threshold voltage) at one core clock of 3.125 ns (320 MHz). Every RAM over
4,096 bits maps to the fakeram7_2048x39 macro through the RAM wrapper
(rtl/lib/nd_ram_sp.sv, built with ND_RAM_MACRO), which gives the 24 macros
of the ITCM (eight) and the DTCM (sixteen). Registers keep the polarity of
the RTL, so equivalence checks can pair them. The tool and its versions
are named in tools/README.rst.

The design units are kept as separate modules, so their figures can be read
off the netlist and each long path can be traced to the unit that owns it:

- nd_fetch, nd_core, nd_aslot (four instances), nd_commit, nd_mem,
  nd_axi_slv and nd_axi_mst
- the AGU and the checker (CHK) of each load-store slot, their operand
  registers and the checker's decode, which carry keep_hierarchy
  attributes in the RTL

Logic is not optimised across these borders.

Constraints
-----------

syn/nd_top.sdc constrains the top, and syn/nd_mem.sdc and syn/nd_fma.sdc
the load-store unit and one FMA when they are synthesized alone. All use SDC
commands only.

===========================  ===========  ============  ===========
Item                         nd_top       nd_mem        nd_fma
===========================  ===========  ============  ===========
clock core_clk on clk_i      3125 ps      3125 ps       3125 ps
clock uncertainty            60 ps        60 ps         60 ps
input delay, max / min       625 / 50 ps  1000 / 50 ps  1000 / 50 ps
output delay, max / min      625 / 0 ps   1000 / 0 ps   300 / 0 ps
===========================  ===========  ============  ===========

The FMA operands come through the E1 bypass, which is given a third of the
period, and its result only passes the C-register mux of the slot.

In nd_top, rst_ni has the same input delays as the other inputs. Its
reset is synchronous, so it reaches the data pins of most registers, and
through the gates of the valid and ready outputs it also reaches the
ports. Synthesis buffers the net as it does any net of large fanout, and
make synth lists the worst paths from rst_ni apart (paths_from_rst_ni.txt),
because they never show among the worst of the design. When nd_mem is
synthesized alone, rst_ni and core_rst_ni have no input delay.

Running it
----------

=====================  ==================================================
Target                 Result in build/syn
=====================  ==================================================
make synth             top/: netlist, cell report by module, ten worst
                       paths, all failing endpoints, worst paths into and
                       out of each unit, the paths from rst_ni,
                       units.txt (the tables below)
make synth-mem         mem/: nd_mem alone with the check of the address
                       generators
make synth-fma         fma/: one nd_fma alone
make netlist-mem       netlist-mem/: the address-generator test on the
                       nd_mem netlist
make agu-rtl           agu-rtl/: the same test on the RTL
make netlist-top       netlist-top/: the nd_top netlist from X, after
                       make synth
make known-rtl         known-rtl/: the same test on the RTL
=====================  ==================================================

=====================  ==================================================
Target                 Result in build/pnr
=====================  ==================================================
make pnr-budget        budget/: nd_top with the layout units kept, the
                       time of each of their port bits, the worst shares
                       and latest resets (shares.txt) and
                       pnr/budgets.tcl
make pnr-syn-UNIT      UNIT/syn/: nd_UNIT alone with the layout SDC, and
                       the stages of synthesis (nd_operands with
                       ND_LAYOUT_REGS)
make pnr-UNIT          UNIT/flow/: the stock flow from that netlist, then
                       pnr/check_layout.py on its reports
make pnr-eqv-UNIT      UNIT/eqv/: the routed netlist against the RTL
make -k pnr            every layout unit and its equivalence check. The
                       check of a layout that misses is skipped there, so
                       make pnr-eqv-UNIT runs it alone.
=====================  ==================================================

Synthesis target
----------------

make synth asks synthesis for a clock of 2,700 ps (SYN_TARGET in
tools/tools.mk) and times the netlist against the 3,125 ps of the SDC.
Built for 3,125 ps itself, synthesis spends every picosecond that its own
layout estimate leaves on area, and the static timing that we report, with
wire loads by fan-out, then misses the clock by 250 to 400 ps on whichever
paths carry the heaviest fan-out in that build. On the RTL of commit
375fa9a the synthesis script without the target (3,125 ps) gives -316.5 ps
over 2,605 endpoints, 1,782 of them from the load-store E1 hold into the
core, while make synth gives +48.8 ps with none failing, for 0.6% more
cells. The same script with the 2,700 ps target, run on the RTL and SDC of
commit dd49e59 before the timing fixes, gives -125.8 ps over 238
endpoints, through the E4 accumulate and from the load data of the bypass
into the lane multipliers. make synth-mem still builds for the SDC clock.
The SDC holds no exception.

Results
-------

make synth on commit 9e0da09, with rst_ni timed, meets 3,125 ps with a
worst slack of +151.2 ps and no failing endpoint, for 391,009 cells,
54,460 registers and 133,623.1 um2. The worst paths run from the
registered late-forward select of L0's CHK operands (late_slot_q) into
the generator compare and the E2 register of L2 (+151.2 and +159.2 ps).
The worst path from rst_ni has +695.0 ps, through the reset of fetch
into the write data of an ITCM macro, and the worst from rst_ni to an
output +1,492.0 ps (m_axi_wvalid, through the reset of the AXI master).
make netlist-top ran on this netlist (Top-level netlist from X).

On commit c7ff450, before the saved loop lines were kept across the
restart of a clear, make synth met the clock with +54.9 ps for 392,061
cells, its worst paths from the registered E1 load of L2's CHK operands
(took_q) into the address and data registers of the AXI slave.

With rst_ni timed and the RTL of release 1.1, make synth on commit
9611578 met the clock with +112.7 ps for 389,342 cells, with its worst
path from the same kind of register of L1 into L0's generator compare.

Before rst_ni was timed, make synth on the tree with the third load-store
slot (commit 5277c2a) met 3,125 ps with a worst slack of +105.5 ps and no
failing endpoint, for 388,404 cells, 54,460 registers and 133,348.7 um2.
The tree held the third slot, the AGU and CHK of every slot with their
select and compare, the grant-address register and the register file with
16 read and 8 write ports. The worst path ran from the late-forward flag of
L2's AGU operands (late_q) through the E2 pointer mux and the
circular-addressing adders of the AGU into the generator compare
(gen_diff_q). The next ran from the registered E1 load of L0's AGU operands
(took_q) through the AGU, the bank checks and the E1 hold into fetch's line
register (+148.0 ps). The figures move with every RTL change and every
build.

syn/check_generators.py then checks the netlist as the address-generator
section describes, and passes for all three slots.

Area and cells (make synth, commit c7ff450). The aslot row covers all four
slots and the three FMAs, and the commit row the voting unit with the
generator votes and its triplicated state.

==========  =======  =========  ======  ==========  ==========
Unit        Cells    Registers  Macros  Area um2    Logic um2
==========  =======  =========  ======  ==========  ==========
fetch       33,338   7,179      8       31,556.6    4,725.8
core        157,657  19,739     0       21,676.3    21,676.3
aslot       52,979   4,333      0       6,428.6     6,428.6
commit      54,323   9,854      0       7,565.7     7,565.7
mem         85,923   11,440     16      65,283.0    11,621.3
bus         5,706    1,457      0       839.2       839.2
top level   2,111    458        0       282.8       282.8
total       392,037  54,460     24      133,632.1   53,139.5
==========  =======  =========  ======  ==========  ==========

The total row counts cells without the 24 macros, which the figure of
392,061 cells includes. On commit 5277c2a (388,404 cells), against
release 1.0 (328,770 cells, 45,747 registers, 124,998.5 um2), the tree
had 18.1% more cells and 6.7% more area. Of the 59,634 cells added,
nd_mem held 34,236, the core outside the slots and the commit unit 14,482
and the commit unit 11,277.

The first build of this tree missed the clock by 167.3 ps over 95
endpoints (-6,181.8 ps in all). The E1 hold of the core, which waits for
the bank checks of all three slots, enabled the operand registers of every
generator (next to 800 flops) and settled about 2.4 ns into the cycle.
The family ran from an E2 register of L1 through the late forward of L0's
AGU, the AGU, the bank request and the hold into the checker operands
of L1 (-167.3 ps), and the same hold missed by 38.9 ps at the core's
registered copies of the hold (took_r_q, took_e1_q, and took_q and
acc_took_q of nd_operands) and by 8.3 ps at a DTCM write-data pin. One
change in rtl/lsu/nd_lsu_gen_ops.sv removed all three:

- The operand registers of a generator no longer wait for the hold. One
  set loads the syllable in R whenever it uses the generator, another the
  operands on the adders every cycle, and a registered copy of the load
  (took_q) picks between them, as the core does for its records. The late
  forward from E2 stays the last mux in front of the adders.

The change costs 792 registers (six generators of 132 bits) and 0.1% of
the area. The pipeline and every cycle count are unchanged.

Before the third load-store slot, make synth on commit 094b552 of 20
December 2026 met 3,125 ps with +113.0 ps for 328,770 cells. Its worst
path ran from the bundle record at C through the commit decision and the
E1 hold into the enables of the FMA's E2 data registers in A0.

With the debug unit in the tree, make synth on commit 83e0b6e missed the
clock by 180.2 ps over 68 endpoints (322,404 cells, 42,691 registers and
-2,915.9 ps of total negative slack), where commit 438af17 before the debug
unit had met it with +90.3 ps. One family ran from the replay
buffer's read pointer through the read mux, D's decode and the interlock
into the fetch queue count and the replay pointers, the other from the
load-store unit's E1 hold into the operand registers (-52.1 ps). Two
changes remove them:

- D reads a replayed bundle from a window of two registers, which reload
  the entry at the read pointer and the one after it every cycle, so a
  replay only flips the window's head. D picks between fetch's queue and
  the window by the replay buffer's empty flag, now a flop of its own,
  instead of the vote state and a pointer compare. The paths from fetch's
  queue through decode into the queue count had +133.7 ps on 83e0b6e, and
  the replay side now starts from registers as well.
- The E1 hold selects no R or E1 record and no operand register. The core
  loads the bundle from D, the last R record and the last E1 record every
  cycle, and the operand path loads the value read in R and the bypassed
  E1 value with their selects. Registered copies of the hold, one per 64
  bits of a record and one per operand, pick among them. In the core the
  late hold now reaches some 100 flops instead of some 2,700
  (:doc:`core`, Timing).

The two changes cost 6,366 cells (2.0%), 3,056 registers and 1,457 um2
(1.2%). A first version that took only the operand data registers off the
hold cleared the replay family, but the late hold then missed by 170.4 ps
over 998 endpoints, all in the R and E1 records and the early bypass
selects, because its buffer tree to them was deeper in that build. The
records and selects were then taken off the hold as well. Two RTL changes
tried earlier on a side branch (masking the interlock with the D exception
at its output, and loading the FMA's E2 data registers on the live
syllable) had cleared both families but gave -172.8 ps and then -128.5 ps
on other paths, and were not taken.

The pipeline, the bypass and every latency that a program or a cycle count
can see are unchanged, and so are the kernel cycle counts and recovery
costs of make kernels and make vote-delay.

When voting was first merged, make synth missed by 597.4 ps over 3,858
endpoints. The path ran from the bundle record at C through the pair
compare and the commit decision into D's choice between fetch and the
replay buffer, the interlock and the issue decision, and ended in the
replay buffer's read pointer and entry write enables. Two changes removed
it: D picked the replay entry from the registered vote state alone, and
the free replay entry is written whenever fetch offers a bundle, so that
only the tail pointer waits for the issue decision. After the first change
the build missed by 73.6 ps over 1,352 endpoints, and after the second it
met the clock.

Before voting was merged, on commit 375fa9a, make synth gave +48.8 ps with
236,918 cells. The paragraphs below describe that run.

The ten worst endpoints all run from the registered bypass selects of the
operand path (u_operands.late_first_q and first_q) through the bypass data
mux, the lane operand mux and the 17 x 17 multiplier of slots 1 and 3 into
prod_e2 and prod_e3, with 48.8 to 102.9 ps to spare. The operand leaves the
bypass late, because it fans out to the ALU, the shifter, both lanes and the
E2 operand register, and the multiplier then takes about 1.6 ns.

Path families
-------------

make synth on commit dd49e59 (built for 3,125 ps) missed by 406.9 ps over
1,264 endpoints. The table gives the worst path of each family named then,
before and after, both timed at 3,125 ps. The after column is the netlist
of the make synth run above, timed again family by family.

========================================  ========  ========
Path family                               Before    After
========================================  ========  ========
load-store E1 stall into the MAC lanes    -406.9    +250.7
E3 result mux (into res_e4_q)             -283.6    +510.3
E3 long-product add (long_clamp_e4)       -178.9    +291.8
E3 long-product add (long_word_e4)        -174.1    +356.6
E4 long accumulate (res_c_q)              -116.4    +544.4
E2 pair and first-pass sums (sum_e3)      -66.3     +379.2
fetch to fetch (the issue decision into   -78.1     +383.1
the fetch buffer)
core E1 bypass and ALU into res_e2_q      -6.1      +294.7
core E1 bypass into the lanes (prod_e2)   -139.1    +48.8
========================================  ========  ========

The RTL changes behind them:

- The slots steer the lane operands by the registered E1 valid (e1_live).
  The E1 hold, which the load-store unit's bank and AGU checks decide 2 to
  2.7 ns into the cycle, depending on the build, now only gates the kind
  that E2 takes. The slots
  also register at E2 load whether the second pass is due, so its lane mux
  is driven by flops.
- The wide sums of E2 to E4 (pair sum, first pass, accumulate, 66-bit long
  product, long accumulate) are carry-select adders of 8-bit blocks, with
  one carry-save row in front of the three-operand sums. Each block sum is
  a module that keeps its hierarchy, because synthesis otherwise merges the
  two sums of a block back into one ripple chain.
- The ALU computes the sum and the difference in parallel and lets the
  opcode pick one, so its decode no longer sits in front of the adder.
- Fetch delivers into a two-entry bundle queue by its registered count, so
  the core's late ready only moves the queue head. The buffer shift is
  built for both outcomes and picked by the delivery, and the data
  registers load without waiting for the redirect.
- The W-stage matches of the operand bypass are found a cycle ahead, from
  the bundle in C, and the early hit is kept in a flop beside its select,
  so only the one-hot data mux is left in front of the slots.

With these changes and the old 3,125 ps build, the results ranged from
-254.9 ps over 669 endpoints to -385.8 ps over 3,070 endpoints between
builds of the intermediate commits. In those builds the worst paths moved
to the load-store unit's E1 hold, which reaches about 3,000 hold-enabled
registers of the core (r_q, e1_q and the operand registers), fetch (through
the redirect) and the AXI slave, and to the E1 bypass into the multiplier.

What is left:

- Timing is met only with synthesis asked for 2,700 ps. The slack of the
  3,125 ps build moves by hundreds of picoseconds between builds, because
  synthesis places its savings wherever its layout estimate allows.
- The load-store E1 hold stays a combinational signal that settles late in
  the cycle. Since commit 094b552 it no longer selects the R and E1
  records or the operand registers, but it still enables the E1 registers
  of the load-store unit, and through e1_valid the E2 data registers of
  the FMAs, which now carry the worst path of make synth (+113.0 ps from
  C, +148.3 ps from the address generators). Registering the hold decision
  changes the load-store protocol and the core's hold rules, and is not
  done.
- The E1 bypass into the multiplier is no longer among the ten worst paths
  of make synth on commit 094b552, which all end in the FMA E2 registers
  (+113.0 to +158.6 ps). Splitting the lane multiply into a carry-save E1
  part and an E2 final add would give it more.
- With voting in the tree, the issue decision still waits for the commit
  decision through hold_c and the replay signal of the vote sequencer. In
  the same run the worst path into fetch ends in the bundle queue count
  (+205.6 ps from the bundle record at C). A registered hint that C will
  not move would take the compare out of that path.

One nd_fma alone (make synth-fma, on commit 4b16a6d) has
5,871 cells, 535 registers and 724.2 um2. Its worst static slack is
+137.7 ps, at the E4 result, and the layout estimate meets the clock with
68.2 ps to spare. E1 (the multiplier array) ends with about 800 ps left and
E3 (the adders and the leading-zero count) with about 335 ps. The input
delay does not model the late valid of the slot: hold_e1 reaches e1_valid at
about 2.1 ns in the full design, and in nd_fma it only enables the E2 data
registers.

Address generators
------------------

make synth checks the cross-slot generators of :doc:`memory` (Address
generation) with syn/check_generators.py. For every load-store slot the
AGU, the CHK and the operand registers of both are modules with cells of
their own, the AGU and CHK results are separate nets of equal width, and
every result bit is read outside its generator (by the compare, the access
select and the third generation). It passes on the netlist of make synth.
make synth-mem runs the same check on the nd_mem netlist, which has not
been built on this tree.

The rest of this section describes the in-slot copy pair of release 1.0,
which the cross-slot generators replace. dv/netlist/tb_mem_netlist.sv now
forces the new generators and votes (make agu-rtl on the RTL), while the
netlist results below are of release 1.0.

Both address-generator copies of each load-store slot and their comparator
stayed in the netlist. For every slot, the release 1.0 check (since
replaced by syn/check_generators.py) found that:

- both copies are modules with cells of their own and separate result nets
- the comparator reads each copy, through buffers or pairs of inverters at
  most
- its mismatch output is read
- the retry flag keeps its flip-flop

It passed on the netlists of make synth and make synth-mem. The check is
structural because an equivalence check cannot tell a merged netlist from
the RTL, where both copies compute the same function. The attributes are
needed. In a run of nd_mem with the keep attributes ignored, the copies
were merged and retried_q and agu_fail_q of both slots were removed as
constant 0, so the retry and the machine check were gone.

dv/netlist/tb_mem_netlist.sv runs the nd_mem netlist from X with the
kit's cell models, no timing, and the RAM wrapper's behavioural model
standing in for the macro (dv/netlist/nd_ram_macro_model.sv). It forces the
result port of one kept copy, as the unit test forces the copy's result net
in the RTL:

=================================  ======================================
Case                               Expected and seen
=================================  ======================================
one-cycle flip on each of the      E1 held for one retry, the other copy
four copies                        unchanged, the load returns the stored
                                   word, no trap
eight-cycle force on L0 copy 0     machine check (McAgu) on that bundle,
and on L1 copy 1                   then a clean load on the same slot
=================================  ======================================

It passes on the netlist (make netlist-mem) and on the RTL (make agu-rtl),
with 222 checks each, and under Verilator on the RTL. A copy of the netlist
with the mismatch of L0 tied to 0 fails it.

In this test every control output of nd_mem is known from the second clock
after reset. The exception records at C are known whenever C holds a live
bundle. On the bubble that E2 takes behind an AGU retry the netlist shows
an unknown exception valid for three cycles, because that bubble's load
check reads a raw-data register without a reset. The RTL shows 0 there. Consumers must
therefore read exc_c together with v_c, as the pipeline notes describe for
every stage record.

Top-level netlist from X
------------------------

dv/netlist/tb_top_netlist.sv runs the nd_top netlist of make synth from X,
with the same cell models and RAM model. Reset is held for eight clocks and
the AXI and APB inputs stay idle. From the second clock after reset, every
handshake and status output must be known on every cycle, and AXI payloads
must be known while their valid is high. Each of make netlist-top and make
known-rtl runs the testbench twice:

- The core idles for 200 cycles with fetch_enable_i low and then runs for
  2,000 cycles from an all-zero ITCM. Both runs end with machine_check_o
  high after the all-zero program, which is not checked.
- The short FIR kernel (fir_short, 64 samples of the 32-tap complex Q15
  FIR) is loaded through the AXI slave, from the image that kernels.py
  writes, and runs until core_halted_o rises. The testbench then reads the
  first 20 KiB of the DTCM back through the slave into a dump, and
  kernels.py checks the 64 outputs against its own computation. On the
  netlist it also requires the cycle count of the RTL run.

The loader writes only the words of the image. The rest of both TCMs keeps
the zero start state of the memory model, whose check bits are valid.

On commit c63ee1b (make synth, 322,404 cells), the netlist passes with 2,197 checks in the idle run and 11,989 in the kernel
run, the kernel halts 2,187 cycles after fetch_enable_i, and its outputs
match with 2,123 cycles between the two CYCLE reads, as in the RTL (make
known-rtl gives the same counts). No machine check is raised in the kernel
run. When the idle run was first written, a copy of the netlist with the
pready driver cut failed every check. A copy with the driver of bit 5 of
the slave's read data cut runs the kernel to its halt as before, and its
dump then fails the kernel check. No copy with a fault in the computation
has been tried, and a single faulty operator would be voted out.

make netlist-top on the RTL of commit 063a5ad (make synth, 328,770 cells,
+113.0 ps) gives the same counts: 2,197 checks in the idle run, which ends
with the machine check of the all-zero program, and 11,989 in the kernel
run, which halts 2,187 cycles after fetch_enable_i with 2,123 cycles
between the two CYCLE reads, as make known-rtl does on the RTL. The kernel
check of the dump passes (4 passed, 0 failed, the cycle count of the RTL
run included), no check of the testbench failed and no machine check was
raised in the kernel run.

make netlist-top on commit 9e0da09 (make synth with rst_ni timed,
391,009 cells, +151.2 ps) gives the same counts again: 2,197 checks in
the idle run and 11,989 in the kernel run, a halt 2,187 cycles after
fetch_enable_i, 2,123 cycles between the two CYCLE reads and the kernel
check passed (4 passed, 0 failed), in 142 s. It gave the same on commits
c7ff450 and 9611578.

Layout
------

We lay out the design unit by unit, each from its own synthesis, with one
flow configuration (pnr/config.mk) and one SDC (pnr/unit.sdc). The stock
OpenROAD flow scripts run on ASAP7 with the synthesized netlist in place of
their own synthesis, at the slow corner (WC) for the build and at both WC
and the fast corner (BC) for timing. The RAM macros are placed with a halo
of 2 um and have an empty GDS view. The router and the equivalence checker
are named in tools/README.rst.

A unit is laid out whole when its synthesis stays under 40,000 cells, and
otherwise as its sub-units. A sub-unit that occurs more than once (the
slots) is laid out once, from its first instance, against the latest
budget of each port bit over all its instances (Layout constraints):

==========  =================================  ===============================
Unit        Instance in nd_top                 Laid out
==========  =================================  ===============================
axi_mst     u_axi_mst                          whole
axi_slv     u_axi_slv                          whole
debug       u_debug                            whole
fetch       u_fetch                            whole, with the ITCM and its
                                               eight macros
core        u_core                             as sub-units: nd_issue,
                                               nd_scoreboard, nd_replay,
                                               nd_dbg_state, nd_dup_fwd,
                                               nd_bslot, nd_irq, nd_mpu,
                                               nd_aslot (g_aslot[0], with
                                               its FMA) and nd_operands
                                               with 8 of its 64 registers
commit      u_core/u_commit                    as its parts: nd_vote, nd_csr,
                                               nd_except, nd_trf,
                                               nd_unchecked and nd_fdc
                                               (g_fdc[0])
mem         u_mem                              as sub-units: nd_dtcm (with
                                               its 16 macros and the
                                               scrubber), nd_stbuf,
                                               nd_ptrfile and nd_lsu
                                               (g_lslot[0])
==========  =================================  ===============================

The logic that nd_core, nd_commit and nd_mem hold themselves, between their
sub-units, is not laid out. nd_operands is past 40,000 cells and is laid out
at a reduced size (Reduced size of nd_operands).

Units whose ports need a longer edge than their cells give at 45%
utilization are laid out at a lower one (PNR_UTIL_UNIT in the Makefile),
chosen so that every port bit has a track of M4 or M5, and pins take every
track (PLACE_PINS_ARGS). nd_scoreboard and nd_dup_fwd read whole bundle
records at five stages: the first has 4,636 port bits for 4,600 cells, the
second 6,556 for 8,016, and both are laid out at 6%.

Reduced size of nd_operands
---------------------------

nd_operands holds the register and accumulator files with their SECDED
checks, the operand reads in R and the bypass into E1. At its full size it
has 83,055 cells, 5,580 registers and 11,131.1 um2 in make synth with
nd_operands added to SYN_UNITS_KEPT, which gives it a module of its own in
the cell report (329,532 cells and +13.3 ps for nd_top in that run).
Synthesized alone with the layout SDC (make pnr-syn-operands with
PNR_DEFINES_operands empty) it has 82,960 cells. Most of it grows with the
register count, because each of the 17 read ports has a mux over every
register and each of the 9 write ports a decoder.

We lay it out with fewer registers and keep the 32-bit data, the four A
slots, the accumulators and every read and write port. The define
ND_LAYOUT_REGS in the build parameters of the package selects this build,
and the Makefile gives it to the synthesis and the equivalence check of
this unit alone (PNR_DEFINES_operands). No test, lint or proof build uses
it. make pnr-syn-operands gives, without the define for 64 registers and
with the count that the define selects changed for each other run:

=========  =======  =====
Registers  Cells    Flops
=========  =======  =====
64         82,960   5,580
32         57,762   4,299
16         44,519   3,658
8          38,234   3,338
=========  =======  =====

Only 8 registers bring the unit under 40,000 cells, so the layout has 8,
the count of the proof build, at the full width. The reduction leaves out:

- the deeper read mux of 64 registers. Each read port selects among 8 words
  by 3 address bits instead of 64 by 6, and each read address bit drives
  an eighth of the loads. The paths from the
  bundle in R through the read, the SECDED correction and the operand
  select into the E1 operand registers are therefore shorter than at full
  size.
- the write decoders, write selection and scrub of the other 56 words, and
  the upper three bits of the register addresses (reg_wr_addr_i and
  dbg_reg_addr_i have 3 bits per address instead of 6, and the register
  fields of the bundle are read by their low three bits).

The worst paths do not depend on the register count. In the synthesis of
the full unit none of the 100 worst endpoints lies on a register read.
The worst run from the registered bypass selects (took_q) and the result
inputs into e1_a_o and e1_b_o, with +2.9 ps, and the synthesis of 8
registers has its worst paths in the same family (-30.7 ps before any
repair, by wires estimated from fan-out).

The port budgets are those of nd_operands in pnr/budgets.tcl, which make
pnr-budget took from the full unit in nd_top (worst shares 2,495 ps in and
1,945 ps out). Every port of the reduced unit has the same name and width
as at full size, except the two register-address buses. Their bits no
longer sit at the index of the same bit in nd_top (reg_wr_addr_i holds
nine addresses of 3 bits instead of 6), so every bit of each takes the
latest figure of its bus, 220 ps for reg_wr_addr_i and 225 ps for
dbg_reg_addr_i. The Makefile names them in PNR_NARROWED_operands, and
pnr/unit.sdc reads that list from LAYOUT_NARROWED. The unit keeps
CORE_UTILIZATION 40, set for its full size. Its die is 117.1 um a side,
which gives some 9,700 tracks of M4 and M5 on its edges for 7,838 pins.

Layout constraints
------------------

pnr/unit.sdc serves synthesis and layout of every unit:

- core_clk on clk_i at 3,125 ps, with 60 ps of setup uncertainty. Hold
  keeps 20 ps, because jitter does not move a check that launches and
  captures on the same edge.
- Port delays count from a virtual clock (core_vclk) of the same period,
  which the router aligns with the unit's clock tree at every step. The
  registers on the other side of a port sit behind a tree like this one,
  so an ideal port clock would charge the whole tree latency to hold.
- The minimum delay of an input is 30 ps, the fastest clock-to-output of
  the kit's flops at BC (32.2 ps for DFFHQNx1 at the least slew and load),
  because every input comes from a register. Outputs have 0 ps.
- rst_ni and core_rst_ni are left untimed until placement has buffered
  them. A hook before the clock tree (pnr/reset_tree.tcl) reads the SDC
  again and gives them 1,125 ps: the 625 ps of rst_ni at the top-level
  port, and 500 ps for the buffers of nd_top and the gate of core_rst_n
  that bring it to the unit. make pnr-budget gives the latest reset at a
  unit pin (the reset column of shares.txt) 489.5 ps after the port on
  commit 9e0da09, in the commit unit (412 ps on commit 9611578 and
  454 ps on commit 0e92e32).

From the clock tree on, each corner is timed in a mode of its own, so that
core_vclk takes the tree latency of the corner at which a port is checked.
pnr/corner_modes.tcl writes the constraints of the step, reads them into a
mode WC and a mode BC, and defines in each a scene of its corner's
libraries under the corner's name. Each step of the flow loads one mode
from the SDC of the step before, so the hooks before the clock tree (after
the reset delays), before global routing and before the final report read
it again. The scenes that the flow defines for its libraries stay in a
mode without constraints and check nothing. Before the tree the clocks
are ideal, and one mode serves both corners.

With one mode for both corners, core_vclk took the earliest tree arrival
at BC as its early latency and a late arrival at WC as its late one. A hold
check at BC then captured an output with the WC latency, and a setup check
at WC captured it with the BC one. A path that crosses a unit from port to
port lost the difference at both checks. In the layouts of nd_dtcm and
nd_operands below, timed again with one mode, the early and late latency
are 162.3 and 318.9 ps in nd_dtcm and 104.2 and 203.9 ps in nd_operands.
With a mode for each corner they are 162.3 and 181.3 ps at BC and 293.4 and 318.9 ps
at WC in nd_dtcm, and 104.2 and 115.6 ps at BC and 192.5 and 203.9 ps at
WC in nd_operands.

The maximum delays are the time of each port bit in nd_top. make pnr-budget
builds nd_top (for 2,700 ps, as make synth) with every layout unit kept,
and times it again with the wire loads of synthesis. An input takes the
latest arrival at its pin, and an output the time from its pin to the
capturing register with its setup, both rounded up to 5 ps. A bus whose
bits differ gets one figure per group of bits, and a bus whose bits share
one figure gets one line, which covers every bit of the bus in the unit.
pnr/budgets.tcl holds them and is generated by make pnr-budget.

A unit that occurs more than once is timed at every instance of the build
that is laid out: g_lslot[0] to g_lslot[2] of nd_lsu, g_aslot[0] to
g_aslot[2] of nd_aslot and g_fdc[0] to g_fdc[3] of nd_fdc (PNR_REPEATS in
the Makefile). Each port bit takes the latest input arrival and the
largest output share over the instances. An input that synthesis took off
one of them has no line, so the rule below covers it. g_aslot[3] has no
FMA, which makes it another build of nd_aslot, and it has no layout of its
own.

Synthesis names the net of a port after a module kept inside the unit when
only that module drives or reads it (u_agu_ops/upd_e2_all_i[0] in
nd_lsu). The synthesis script lists such a net under that name, and
make pnr-budget finds the unit's port from the connections of the written
netlist.

Because each bit keeps its own time, a path that crosses a unit from port
to port is checked in the unit against the arrival and required time of
its ports in nd_top, where the same path met them. The unit then has at
least the time that the path leaves it in nd_top. The earlier budgets gave
a port the worst share of its unit or bus, and such a path was charged two
worst shares. That was the cause of nd_vote's setup miss of 1,397.7 ps
(commit_i to ground_done_o, and the operand compares from ref_flags_i).
The hold misses of nd_vote, nd_debug and nd_dtcm were on paths of this kind
too. The SDC holds no timing exception.

Synthesis of nd_top takes a port off a kept unit when nothing reads it, it
is constant, or it equals another port of the unit. Such a port has no
time in nd_top. An output taken off is read by nothing in nd_top or equals
an output that keeps its figure and its loads, so it takes 0 ps, unless
its bus has one line. An input taken off may equal another input (io.en_e3
and io.en_e4 of nd_aslot are io.en_e2), so it takes the latest figure of
its bus, or the worst input share of its unit when no bit of the bus has
one. A budget build in which synthesis keeps the hierarchy of each unit
and every port of its text stops logic from crossing the borders, and that
nd_top missed the clock by 1,736.7 ps, so its times are not used.

The budget build on commit 9e0da09 has 389,462 cells and meets 3,125 ps
with +81.0 ps by synthesis, and with +74.5 ps timed again with the loads.
Its budgets are those of commit 5eeff26. The worst shares by unit, over
every instance of a repeated unit, and the latest reset at a unit pin
(none where the unit has no reset) are:

============  ========  ========  ========
Unit          In ps     Out ps    Reset ps
============  ========  ========  ========
axi_mst       1,190     669       1,093
irq           1,803     1,463     894
mpu           1,749     1,802     894
debug         2,295     2,448     842
fdc           924       2,323     -
unchecked     1,562     1,600     1,115
except        1,918     2,361     1,115
trf           1,562     1,844     1,115
csr           2,437     405       1,115
axi_slv       1,273     1,764     625
ptrfile       1,046     532       1,093
stbuf         2,212     2,430     842
lsu           2,706     2,784     1,093
aslot         2,432     2,528     881
dtcm          1,868     738       842
vote          2,728     2,758     1,115
dbg_state     2,128     2,244     881
dup_fwd       1,627     2,169     -
scoreboard    2,223     233       -
replay        2,739     2,716     881
bslot         1,165     514       -
issue         1,628     829       -
operands      2,417     1,894     745
fetch         2,693     2,591     745
============  ========  ========  ========

The budget build on commit 0e92e32, before the saved loop lines were kept
across a clear, had 390,268 cells and met the clock with +44.6 ps.

On commit 9611578, before the RTL mends, the budget build had 389,907
cells and missed 3,125 ps by 65.2 ps over 10 endpoints, all from the
registered E1 load of L1's AGU operands through the bank grant and the E1
hold into the FMA of A0 and the AXI slave. The same build with the SDC of
release 1.1, where rst_ni had no delay, had 393,474 cells and +129.0 ps.
The slack of a build with every unit kept moves by that much with any
change of its inputs.

Layout checks
-------------

pnr/check_layout.py reads two reports of the flow and fails on any miss, a
missing report or figure, or a line it cannot parse:

- 6_layout.rpt, written by a hook after the final report
  (pnr/layout_report.tcl): cells without fillers and taps, cell area and
  utilization, the count of signal nets with two or more pins and no wire,
  and the worst setup and hold slack at WC and at BC
- 5_route_drc.rpt, the violations that the router leaves, one per
  violation type line

Every input of a small unit needs hold padding, more buffers than the
flow's repair after the clock tree allows (20% of the instances), so a hook
after the clock tree (pnr/hold_repair.tcl) repairs hold again without that
limit. Hold is repaired to a margin of 20 ps (HOLD_SLACK_MARGIN), because
the checks move after routing (nd_debug ended 16.3 ps short at BC when it
was repaired to 0). The flow repairs hold again after global routing, and
not after detailed routing.

Layout results
--------------

Every layout unit was laid out again on commit 5eeff26, which holds the
RTL of commit 9e0da09 and the budgets of make pnr-budget on it, with the
resets at 1,125 ps. nd_lsu, nd_aslot and nd_fdc take the latest budget
over their instances. make -k -j3 pnr PNR_CORES=2 laid out all 24 units
and checked their routed netlists in 15.6 minutes, part of it beside a CI
run. The time column is the layout flow alone, from the floorplan to the
final report. Slack is in ps.

==========  =======  =======  ==========  ======  ========  ========  ========  ========  ===  ==========  ======
Unit        Commit   Cells    Area um2    Util.   Setup WC  Hold WC   Setup BC  Hold BC   DRC  Equivalent  Time s
==========  =======  =======  ==========  ======  ========  ========  ========  ========  ===  ==========  ======
fdc         5eeff26  503      48.1        59.9%   +377.2    +76.6     +460.5    +43.2     0    yes         39
dbg_state   5eeff26  748      80.5        67.3%   +312.5    +36.4     +450.8    +20.4     0    yes         35
bslot       5eeff26  992      87.3        14.0%   +528.6    +61.0     +1,005.7  +35.7     0    yes         24
axi_mst     5eeff26  1,084    123.6       64.4%   +1,161.6  +34.7     +1,242.4  +19.7     0    yes         44
except      5eeff26  2,144    214.9       45.8%   +168.9    +36.8     +325.2    +19.9     0    yes         50
mpu         5eeff26  2,489    316.3       54.2%   +1,032.0  +53.9     +1,172.9  +25.2     0    yes         46
debug       5eeff26  2,921    342.3       55.2%   +481.0    +41.4     +552.0    +21.2     0    yes         41
irq         5eeff26  3,226    407.8       48.6%   +1,011.8  +51.0     +1,138.8  +18.8     0    yes         49
csr         5eeff26  3,313    385.7       54.9%   +134.3    +40.3     +410.2    +20.2     0    yes         52
stbuf       5eeff26  4,649    542.4       51.2%   +102.2    +48.2     +149.1    +24.5     0    yes         51
issue       5eeff26  5,513    557.0       44.9%   +329.0    +36.1     +545.9    +23.9     0    yes         34
scoreboard  5eeff26  5,738    595.1       6.6%    +182.1    +83.6     +448.2    +47.0     0    yes         39
axi_slv     5eeff26  6,150    825.8       50.1%   +155.0    +36.7     +264.7    +19.3     0    yes         60
trf         5eeff26  8,078    1,041.0     52.1%   +336.4    +63.0     +555.6    +31.8     0    yes         71
unchecked   5eeff26  8,791    983.5       47.6%   +341.1    +70.5     +634.8    +21.9     0    yes         70
dup_fwd     5eeff26  11,210   1,331.4     7.3%    +321.7    +70.0     +508.1    +20.4     0    yes         52
aslot       5eeff26  14,208   1,752.1     46.9%   +227.9    +36.6     +432.7    +19.2     0    yes         87
dtcm        5eeff26  16,660   56,173.2    45.4%   +81.5     +48.4     +298.2    +12.3     0    yes         158
lsu         5eeff26  17,253   2,183.4     47.8%   +42.9     +38.8     +74.1     +19.1     0    yes         97
replay      5eeff26  21,968   3,114.4     49.3%   +107.2    +45.8     +218.5    +20.0     0    yes         63
fetch       5eeff26  39,988   32,408.6    46.0%   +82.2     +10.9     +234.9    +19.4     0    yes         98
vote        5eeff26  40,301   5,532.2     48.9%   +89.5     +45.1     +200.5    +20.3     0    yes         160
ptrfile     5eeff26  49,385   5,842.0     52.6%   +424.1    +57.4     +1,203.8  +26.3     0    yes         392
operands    5eeff26  58,768   7,369.2     46.3%   +109.0    +77.0     +176.1    +26.5     0    yes         226
==========  =======  =======  ==========  ======  ========  ========  ========  ========  ===  ==========  ======

Every unit meets setup and hold at both corners, has every net routed and
no DRC violation left by the router, and every routed netlist was proved
equal to the RTL of its unit (make pnr-eqv-UNIT). The checks of
nd_axi_slv, nd_debug, nd_dbg_state, nd_dtcm, fetch and nd_vote treated an
X in the reference as don't care, as in the runs below. nd_lsu has the
least setup margin (+42.9 ps at WC).

On commit c7ff450, before the saved loop lines were kept across a clear,
every unit was laid out with the budgets of make pnr-budget on commit
0e92e32, and every routed netlist was proved equal to its RTL. Every unit
but nd_lsu met setup and hold at both corners. nd_lsu missed setup by
75.7 ps at WC and 45.7 ps at BC, on two paths from port to port:

- gnt_i to stall_o (-75.7 ps). gnt_i arrives at 2,400 ps and stall_o has
  675 ps outside, 3,075 ps together against the 3,065 ps of the period
  less the uncertainty, so no layout of the unit can meet it. The two
  figures come from different instances. In the budget build, g_lslot[0]
  forms stall_o from a port that synthesis added to it (_port13_), so no
  path of that nd_top runs from its gnt_i (2,395 ps) to its stall_o, and
  the latest gnt_i meets the stall_o of g_lslot[2] in the merged budgets.
  In g_lslot[1] and g_lslot[2], where the path exists, the pair leaves
  88 ps and 57 ps for it, and the routed path takes 59 ps.
- sb_cover_i to wait_o (-5.7 ps). The budgets (1,655 and 1,350 ps) leave
  60 ps and the routed path takes 59.1 ps, but the port clock, which
  follows the tree, launches the input 6.6 ps later than it captures the
  output (137.9 against 131.3 ps at WC).

Both belong to the load-store grant and the E1 hold, the family that
carries the worst paths of make synth. The merged budgets can pair the
input of one instance with the output of another on such a path, so the
margin of nd_lsu moves with each build of nd_top, and only an RTL change
(a registered hold decision) would give these paths room of their own.

Before the RTL mends, every unit was laid out on commits b3060ba and
9611578 (the RTL of release 1.1, with the resets at 1,075 ps), and every
routed netlist was proved equal to its RTL. 22 units met every check.
nd_lsu missed setup at WC by 182.7 ps on three such pairs (gnt_i and
stall_o with 2,480 and 700 ps, withdraw_i and req_o with 1,925 and
1,200 ps, flight_hit_i and wait_o with 1,760 and 1,320 ps), and nd_dtcm by
114.7 ps from ld_req_i[1] to ld_gnt_o[1], whose budgets (2,020 and
730 ps) left 315 ps for a path that took 413 ps. A run of nd_dtcm with
setup repaired to 100 ps (SETUP_SLACK_MARGIN=100) missed by 125.3 ps.
Those budgets came from the budget build that missed the clock by
65.2 ps. The first run of nd_lsu on commit b3060ba missed by 2,308.9 ps,
because upd_e2_all_i had no time of its own and took the worst input
share of the unit (Layout constraints).

The earlier runs follow, the latest first.

The tree with three load-store slots (RTL of commit 5277c2a) was laid out
unit by unit for every unit whose ports changed since release 1.0 (nd_debug,
nd_unchecked, nd_except, nd_ptrfile, nd_stbuf, nd_lsu, nd_dtcm, nd_vote,
nd_dup_fwd, nd_scoreboard, nd_replay, nd_bslot, nd_issue and nd_operands)
and for nd_fdc, with the budgets of make pnr-budget on the same RTL
(pnr/budgets.tcl, commit c57ab34). The vote sequencer and the generator
vote unit (nd_vote_seq, nd_gen_vote) are sub-units of nd_vote and lie in
its layout. The budget build has 393,474 cells and a worst slack of
+129.0 ps at 3,125 ps. Each unit ran by make pnr-done-UNIT (make
pnr-UNIT, then make pnr-eqv-UNIT), up to three layouts at a time with
PNR_CORES=1, from the config, SDC and settings of the release runs.

==========  =======  ==========  ======  ========  ========  ========  ========  ===  ==========
Unit        Cells    Area um2    Util.   Setup WC  Hold WC   Setup BC  Hold BC   DRC  Equivalent
==========  =======  ==========  ======  ========  ========  ========  ========  ===  ==========
fdc         504      48.2        59.7%   +311.7    +72.7     +399.7    +41.7     0    yes
bslot       994      87.4        14.1%   +469.2    +54.1     +961.5    +32.4     0    yes
except      2,136    214.6       45.8%   +144.3    +39.0     +251.8    +21.3     0    yes
debug       2,947    342.7       55.4%   +443.1    +45.5     +515.3    +21.2     0    yes
stbuf       4,644    538.8       51.0%   +188.2    +49.7     +317.6    +25.0     0    yes
issue       5,560    562.7       45.3%   +292.1    +36.2     +374.0    +24.0     0    yes
scoreboard  5,602    589.0       6.6%    +177.2    +83.3     +438.9    +45.8     0    yes
unchecked   8,832    994.3       48.0%   +361.8    +76.0     +734.8    +28.7     0    yes
dup_fwd     11,060   1,320.2     7.3%    +333.2    +56.6     +481.0    +21.1     0    yes
lsu         17,035   2,162.3     47.6%   +136.5    +33.2     +170.2    +19.6     0    yes
replay      21,853   3,112.0     49.3%   +156.3    +40.3     +270.9    +19.6     0    yes
vote        40,580   5,554.5     49.3%   +112.0    +54.5     +221.1    +20.6     0    yes
ptrfile     49,717   5,818.8     53.2%   +349.1    +69.3     +1,167.7  +26.2     0    yes
dtcm        15,700   56,084.9    45.4%   +85.1     +66.8     +358.0    +14.8     0    yes
operands    58,828   7,365.1     46.4%   +125.7    +62.3     +229.6    +24.9     0    yes
==========  =======  ==========  ======  ========  ========  ========  ========  ===  ==========

Every unit in the table has every net routed, no DRC violation left by
the router, no negative setup or hold slack at either corner, and a routed
netlist proved equal to the RTL of its unit. Each layout took under 10
minutes on the busy machine except that of nd_ptrfile (about 25 minutes)
and the first of nd_operands (26 minutes). nd_operands has 8 of its 64
registers as before (Reduced size of nd_operands), and its row is of its
second attempt (commit bbd6ef9, 440 s with PNR_CORES=3).

The first attempt of nd_operands missed setup at WC by 209.4 ps
(-9,500.8 ps in all), on paths from two inputs that synthesis of nd_top
took off the unit, so they had no figure in the budgets and took the
worst input share of the unit (2,415 ps):

- dbg_acc_addr_i, to dbg_acc_rdata_o (-209.4 ps) and to acc_next_q
  (-80.7 ps). It is the low bits of the debug index, the same net as
  dbg_reg_addr_i[2:0], whose figures are 175 to 210 ps.
- acc_wr_addr_i, to e1_acc_fail_o and e1_acc_o. It is taken from the same
  destination field of the W record as reg_wr_addr_i, whose figures are
  under 300 ps.

Both are constraint errors of the rule for ports taken off, not slow
logic. pnr/unit.sdc now gives an input that nd_top drives from the flops
of another input of the unit the latest figure of that input's bus
(PNR_TWINS_operands in the Makefile), and the second attempt meets every
check with the logic unchanged.

The units whose ports did not change (nd_axi_mst, nd_irq, nd_mpu,
nd_axi_slv, nd_trf, nd_csr, nd_aslot, nd_dbg_state and fetch) were not laid
out again with the new budgets. make netlist-top passed on commit c131d87:
the synthesized nd_top, with the same cell count and slack as above, ran
the short FIR in 2,123 cycles with all 64 outputs right.

The checks of nd_debug, nd_dtcm and nd_vote treated an X in the reference
as don't care, the first two as in release 1.0 (below). In nd_vote the
generator vote unit reads two vectors past their end, on a slot or
generator index that names none, which the reference holds as an x. The
others treated such an X as a free value. The table below is of release
1.0.

Every unit was laid out from the tree of commit 00257f5, with a mode for
each corner from the clock tree on (Layout constraints), by make pnr-UNIT
and then make pnr-eqv-UNIT. nd_dtcm and nd_operands ran side by side with
PNR_CORES=2, and the other units four at a time with PNR_CORES=1.
nd_operands has 8 registers (Reduced size of nd_operands). Cells count
every instance but fillers and taps, hold buffers included, and area
includes the RAM macros. Utilization is the cell area over the core area,
after hold repair. Slack is in ps, setup and hold at WC and at BC. Every
layout below has every net routed and no DRC violation left by the router,
and every routed netlist was proved equal to the RTL of its unit.

==========  =======  ==========  ======  ========  ========  ========  ========  ===  ==========
Unit        Cells    Area um2    Util.   Setup WC  Hold WC   Setup BC  Hold BC   DRC  Equivalent
==========  =======  ==========  ======  ========  ========  ========  ========  ===  ==========
axi_mst     1,081    124.8       65.1%   +1,665.2  +35.2     +1,745.0  +20.2     0    yes
irq         3,264    409.2       48.8%   +1,018.4  +48.9     +1,147.9  +19.9     0    yes
mpu         2,508    318.3       53.7%   +949.5    +50.2     +1,113.6  +26.0     0    yes
debug       2,891    339.7       55.7%   +621.6    +44.7     +700.6    +21.1     0    yes
axi_slv     6,168    828.8       50.2%   +387.3    +36.7     +677.5    +19.0     0    yes
fetch       38,262   32,243.6    45.7%   +188.5    +33.7     +313.1    +19.9     0    yes
issue       4,655    472.4       44.7%   +301.6    +36.2     +502.1    +24.0     0    yes
dbg_state   742      79.8        66.7%   +541.7    +35.7     +634.3    +19.8     0    yes
dup_fwd     11,179   1,335.9     7.4%    +274.6    +65.6     +405.6    +21.3     0    yes
scoreboard  5,185    540.0       6.6%    +256.1    +75.6     +548.7    +41.3     0    yes
replay      22,767   3,257.9     49.3%   +208.3    +47.7     +312.7    +25.3     0    yes
bslot       987      87.1        14.1%   +600.4    +59.2     +1,061.8  +34.7     0    yes
aslot       14,221   1,750.0     46.9%   +251.2    +45.0     +410.4    +20.0     0    yes
vote        27,668   3,807.4     49.4%   +176.0    +35.6     +228.9    +20.7     0    yes
csr         3,349    385.7       54.9%   +239.7    +39.9     +603.5    +20.1     0    yes
except      1,961    196.6       45.0%   +139.5    +37.8     +336.8    +20.6     0    yes
trf         8,054    1,037.7     52.0%   +379.2    +62.8     +700.1    +30.5     0    yes
unchecked   8,622    974.3       47.6%   +371.8    +64.2     +769.7    +28.3     0    yes
fdc         506      48.8        59.7%   +223.9    +77.5     +289.1    +41.9     0    yes
dtcm        15,714   56,057.7    45.4%   +152.4    +51.3     +340.7    +15.7     0    yes
stbuf       3,323    402.4       51.7%   +280.0    +34.0     +319.1    +19.7     0    yes
ptrfile     17,563   2,237.8     49.3%   +703.9    +78.5     +1,570.3  +26.8     0    yes
lsu         12,867   1,595.2     48.1%   +158.3    +40.5     +188.4    +19.1     0    yes
operands    47,180   6,031.6     45.6%   +108.2    +74.5     +198.7    +23.5     0    yes
==========  =======  ==========  ======  ========  ========  ========  ========  ===  ==========

Every unit meets setup and hold at both corners. nd_issue, nd_scoreboard,
nd_bslot and nd_fdc have no registers and no clock tree, so their layouts
are those of one mode. The other units have 2.5% (nd_unchecked) to 35.9%
(nd_axi_mst) fewer cells than in the layouts with one mode, 34,797 in
all, because an input is no longer padded for hold at WC against the early
latency of BC, nor an output at BC against the late latency of WC.
Setup at WC gained 2.2 ps (nd_mpu) to 162.3 ps (nd_vote, from +13.7 to
+176.0 ps), and the worst setup slack of all units went from +10.5 ps
(nd_lsu) to +108.2 ps (nd_operands). The layout of fetch took 16
minutes, of nd_vote 14, and every other under 12. No equivalence check
took over 34 s.

With one mode for both corners, nd_dtcm and nd_operands missed hold at BC
in two attempts each, on paths that cross the unit from port to port:

- nd_dtcm missed by 2.2 ps from ld_req_i[0] to ld_gnt_o[0] through the
  bank arbitration, with setup +36.4 ps at WC and 18,750 cells. With hold
  repaired to 40 ps (HOLD_SLACK_MARGIN=40) it missed by 27.9 ps from
  ld_req_i[1] to bank_gnt_o[8].
- nd_operands missed by 27.2 ps on 16 bits of e1_a_o and e1_b_o, worst
  from res_e3_i[96] to e1_a_o[48]. With setup repaired to 40 ps
  (SETUP_SLACK_MARGIN=40, which PNR_SETTINGS_operands still gives) it
  missed by 22.4 ps on 17 bits, worst from res_e3_i[3] to e1_a_o[35], with
  setup +25.0 ps at WC and 50,800 cells.

Such a path was captured at BC with the tree latency of WC (Layout
constraints). The repair padded it after the clock tree, and in
nd_operands took the buffers back after global routing, because they cost
setup slack at WC, where the same path was captured with the latency of
BC. The RTL was not changed for these paths, because in nd_top the bypass
value goes on into the E1 logic of the slots, and its hold check lies at
their E2 registers. A run of nd_operands in which the register-address
inputs took the figures of the full unit bit by bit missed hold at BC by
24.9 ps and is not counted.

The third attempt is the mode for each corner, with the settings and the
SDC otherwise unchanged, and gives the rows above. The path figures below,
and the latencies in Layout constraints, come from timing the final
layouts again by hand in the router with their extracted parasitics,
through pnr/corner_modes.tcl or without it. No make target runs that
timing, and with the modes it gave the worst slacks of make pnr-dtcm and
make pnr-operands. nd_dtcm has +108.1 ps of
hold at BC from ld_req_i[0] to ld_gnt_o[0], and its worst hold at BC
(+15.7 ps) is from a register into a RAM address pin (row_q[4] of bank 4).
Its layout took 8.3 minutes and the equivalence check 16 s. nd_operands has
+69.8 ps of hold at BC from res_e3_i[3] to e1_a_o[35]. Its worst setup path
at WC is still one of the bypass (res_e3_i[81] to e1_a_o[65], +108.2 ps).
Its layout took 10.3 minutes and the equivalence check 15 s.

Timed again with one mode for both corners, the same layouts miss hold by
104.1 ps at BC and 79.8 ps at WC in nd_dtcm, and by 44.7 and 8.8 ps in
nd_operands, because they hold no padding for the latency of the other
corner. Their figures stand only with a mode for each corner.

Runs of nd_fdc, nd_dbg_state, nd_bslot and nd_axi_mst with an earlier rule
for ports that have no figure (0 ps on inputs as well) met every check and
are not counted. The layouts with one mode (from the trees of commits
d5bdcf1 and 6a6937d) and those of the RTL of commit c63ee1b are replaced by
those above. There, nd_vote missed setup by 1,397.7 ps and hold by
47.1 ps, nd_debug hold by 15.5 ps and nd_dtcm hold by 70.9 ps, mostly on
paths that cross the unit from port to port.

The equivalence checks of nd_axi_slv, nd_debug, nd_dbg_state, nd_dtcm and
fetch treated an X in the reference as don't care, because the reference of
each holds an x constant whose place the findings do not name. The others
treated such an X as a free value. The proof of nd_dtcm and of fetch
compares their macros at their pins.

Not done yet
------------

- nd_operands still repairs setup to 40 ps (PNR_SETTINGS_operands), as
  set for its second attempt with one mode. With the settings of the
  other units (make pnr-operands PNR_SETTINGS_operands= PNR_CORES=2, and
  BUILD set to a folder of its own) it also met every check, with 47,179
  cells, setup +93.1 ps at WC and hold +24.1 ps at BC, and make
  pnr-eqv-operands proved it equal to the RTL. The setting can therefore
  go, but the Makefile keeps it, and the current table was taken with it.
- nd_operands is laid out with 8 of its 64 registers, so the read mux of
  the full register file has no layout (Reduced size of nd_operands).
- The logic that nd_core, nd_commit and nd_mem hold between their
  sub-units is not laid out, and no layout of the whole design exists. A
  repeated sub-unit is laid out once, from its first instance, with the
  latest budgets over its instances. g_aslot[3], without an FMA, has no
  layout of its own.
- nd_lsu misses setup at WC by 75.7 ps on paths from port to port of the
  grant and E1 hold family, one of whose budget pairs exceeds the period
  (Layout results). The budgets cannot follow logic that synthesis of
  nd_top moves across a unit's border through ports of its own.
- A port that synthesis of nd_top took off its unit has no time of its
  own (Layout constraints). An input then takes a pessimistic figure, and
  an output mostly 0 ps, which is right only while nothing reads it or it
  equals an output that keeps its figure. A build that keeps every port of
  the text shows 1,381 output bits of 16 units that have no time of their
  own as read in nd_top. Timed again with the worst output share of their
  unit on those of them that have no figure in the SDC, the routed
  nd_fdc would miss setup at WC by 343.2 ps, nd_lsu by 623.1 ps, nd_vote
  by 109.0 ps and nd_issue by 32.7 ps, and the other units would still
  meet. With the times of the build that keeps every port on those bits
  instead, nd_fdc, nd_vote and nd_issue meet, nd_lsu misses by 88.6 ps at
  WC, and nd_except and nd_trf miss by over 800 ps on outputs whose share
  in that build exceeds the period, since that build misses the clock
  itself. The twin of each such output has not been traced, so their own
  figures are not known. These figures are of the layouts with one mode.
- The port times come from one synthesized nd_top with the wire loads of
  synthesis. A neighbour's layout can be slower than its synthesis, and
  the times move with every RTL change and every build, so make
  pnr-budget must be run again after a change.
- pnr/budgets.tcl is the output of make pnr-budget on commit 0e92e32.
  Between the budgets of release 1.1 and those of commit b3060ba, single
  bits moved by up to 775 ps (dtcm.rsp_valid of nd_axi_slv, which the
  reset now reaches) and the worst share of a unit by up to 530 ps (nd_dtcm
  inputs). From b3060ba to 0e92e32 single bits moved by up to 860 ps
  (io.en_e2 of nd_aslot, which synthesis keeps in g_aslot[0] and g_aslot[1]
  and replaces by its equal io.en_e4 in g_aslot[2], so that it takes the
  worst input share).
- The router warns (once a step and cell) that the XOR2 and XNOR2 cells of
  the BC library have an A-to-Y timing group that the linked WC cells lack.
  That group is the unconditional non-unate arc. Both libraries hold the
  positive-unate and negative-unate arcs from A to Y under the state of B,
  and those are timed at BC.
- The late latency of core_vclk in a mode is the latest early arrival of
  the tree at the unit's registers, which is the router's rule, and not
  the latest arrival. At BC it lies 7.1 ps before the latest arrival in
  nd_dtcm (181.3 against 188.4 ps, at a RAM clock pin) and 5.6 ps in
  nd_operands (115.6 against 121.3 ps), within the 20 ps of hold
  uncertainty kept for skew between units.
- The layout has no antenna, KLayout DRC or LVS check beyond the router's
  own DRC, and no IR-drop figure is checked.
- No routed netlist has been simulated. The equivalence checks compare
  each routed unit with its own RTL, not the synthesized nd_top netlist
  with the RTL of the top.
