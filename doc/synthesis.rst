Synthesis
=========

We synthesize the full-size nd_top for the ASAP7 slow corner (regular
threshold voltage) at one core clock of 3.125 ns (320 MHz). Every RAM over
4,096 bits maps to the fakeram7_2048x39 macro through the RAM wrapper
(rtl/lib/nd_ram_sp.sv, built with ND_RAM_MACRO), which gives the 24 macros
of the plan. Registers keep the polarity of the RTL, so equivalence checks
can pair them. The tool and its versions are named in tools/README.rst.

The design units are kept as separate modules, so their figures can be read
off the netlist and each long path can be traced to the unit that owns it:

- nd_fetch, nd_core, nd_aslot (four instances), nd_commit, nd_mem,
  nd_axi_slv and nd_axi_mst
- the two address-generator copies and the comparator of each load-store
  slot, which carry keep_hierarchy attributes in the RTL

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

Before placement only data ports are timed. rst_ni, and core_rst_ni of
nd_mem alone, have no input delay, because the reset tree is not built
until placement.

Running it
----------

=====================  ==================================================
Target                 Result in build/syn
=====================  ==================================================
make synth             top/: netlist, cell report by module, ten worst
                       paths, all failing endpoints, worst paths into and
                       out of each unit, units.txt (the tables below)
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

make synth on commit 094b552 of 20 December 2026 meets 3,125 ps with a
worst slack of +113.0 ps and no failing endpoint, for 328,770 cells, 45,747
registers and 124,998.5 um2. The worst path runs from the bundle record at
C through the commit decision and the E1 hold into the enables of the FMA's
E2 data registers in A0. The next runs from the load-store unit's E1
pointer select through the address generators and the E1 hold into the same
registers of A2 (+148.3 ps). Fetch is reached with +205.6 ps (the bundle
queue count) and the load-store unit with +199.9 ps (its E1 pointers). The
figures move with every RTL change.

Area and cells (make synth, commit 094b552). The aslot row covers all four
slots and the three FMAs, and the commit row the voting unit and its
triplicated state.

==========  =======  =========  ======  ==========  ==========
Unit        Cells    Registers  Macros  Area um2    Logic um2
==========  =======  =========  ======  ==========  ==========
fetch       33,498   7,179      8       31,579.9    4,749.0
core        141,737  18,743     0       19,703.6    19,703.6
aslot       53,019   4,333      0       6,446.6     6,446.6
commit      43,096   7,454      0       5,894.0     5,894.0
mem         49,379   6,124      16      60,245.3    6,583.5
bus         5,937    1,457      0       849.0       849.0
top level   2,080    457        0       280.0       280.0
total       328,746  45,747     24      124,998.3   44,505.7
==========  =======  =========  ======  ==========  ==========

The total row counts cells without the 24 macros, which the figure of
328,770 cells includes.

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

Both address-generator copies of each load-store slot and their comparator
stay in the netlist. For every slot, dv/netlist/check_agu.py checks that:

- both copies are modules with cells of their own and separate result nets
- the comparator reads each copy, through buffers or pairs of inverters at
  most
- its mismatch output is read
- the retry flag keeps its flip-flop

It passes on the netlists of make synth and make synth-mem. The check is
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
with the same cell models and RAM model. Reset is held for eight clocks,
the core then idles for 200 cycles with fetch_enable_i low and runs for
2,000 cycles from an all-zero ITCM. The AXI and APB inputs stay idle. From
the second clock after reset, every handshake and status output must be
known on every cycle, and AXI payloads must be known while their valid is
high.

It passes on the netlist (make netlist-top) and on the RTL (make
known-rtl) with 2,197 checks each. Both end with machine_check_o high
after the all-zero program. That outcome is not checked. A copy of the
netlist with the pready driver cut fails every check. The test runs no
program with a known result, so it is no functional test of the netlist.

Not done yet
------------

- No layout has been run, so no slack here is a sign-off figure.
- No program with a checked result has been run on the nd_top netlist.
- No equivalence check of these netlists has been run.
