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

syn/nd_top.sdc constrains the top and syn/nd_mem.sdc the load-store unit
when it is synthesized alone. Both use SDC commands only.

===========================  ===========  ===========
Item                         nd_top       nd_mem
===========================  ===========  ===========
clock core_clk on clk_i      3125 ps      3125 ps
clock uncertainty            60 ps        60 ps
input delay, max / min       625 / 50 ps  1000 / 50 ps
output delay, max / min      625 / 0 ps   1000 / 0 ps
===========================  ===========  ===========

Before placement only data ports are timed. rst_ni has no input delay,
because the reset tree is not built until placement.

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
paths carry the heaviest fan-out in that build. On the same RTL (commit
a4832f6) the 3,125 ps build gave -312.4 ps over 3,339 endpoints and the
2,700 ps build -32.4 ps over 9 endpoints, for 0.5% more cells. The same
synthesis script with the 2,700 ps target, run on the RTL and SDC of commit
dd49e59 before the timing fixes, gives -125.8 ps over 238 endpoints, through the E4 accumulate and from the load data of the
bypass into the lane multipliers. make synth-mem still builds for the SDC
clock. The SDC holds no exception.

Results
-------

The figures below were measured by make synth on commit f11a71f of 20
December 2026. They move with every RTL change, and voting, the FMA and the
MPU are not in this tree yet.

Area and cells (make synth). The aslot row covers all four slots.

==========  =======  =========  ======  ==========  ==========
Unit        Cells    Registers  Macros  Area um2    Logic um2
==========  =======  =========  ======  ==========  ==========
fetch       32,714   7,171      8       31,489.7    4,658.9
core        100,889  8,285      0       13,427.9    13,427.9
aslot       32,953   2,716      0       4,044.7     4,044.7
commit      18,530   1,897      0       2,324.3     2,324.3
mem         44,595   5,969      16      59,634.0    5,972.3
bus         5,891    1,457      0       850.6       850.6
top level   125      1          0       11.1        11.1
total       235,697  27,496     24      111,782.4   31,289.8
==========  =======  =========  ======  ==========  ==========

Timing (make synth), static timing of the unrepaired netlist with an ideal
clock and wire loads by fan-out, at 3,125 ps: the worst slack is -32.4 ps
and the total negative slack -0.13 ns, over 9 endpoints. The layout
estimate of synthesis meets its 2,700 ps target with 32 ps to spare.

All failing endpoints by start and end unit:

==========  ========  =========  ========
From        To        Endpoints  Worst ps
==========  ========  =========  ========
core        aslot     9          -32.4
==========  ========  =========  ========

They all run from the registered bypass select of the operand path
(u_operands.first_q) through the bypass data mux, the lane operand mux of
slots 0 and 3 and the 17 x 17 multiplier into prod_e2 and prod_e3. The
operand leaves the bypass about 1 ns into the cycle, because it fans out to
the ALU, the shifter, both lanes and the E2 operand register, and the
multiplier then takes about 1.6 ns.

Path families
-------------

make synth on commit dd49e59 (built for 3,125 ps) missed by 406.9 ps over
1,264 endpoints. The table gives the worst path of each family named then,
before and after, both timed at 3,125 ps. The after column is the netlist
of the make synth run above.

========================================  ========  ========
Path family                               Before    After
========================================  ========  ========
load-store E1 stall into the MAC lanes    -406.9    +253.2
E3 result mux (into res_e4_q)             -283.6    +383.6
E3 long-product add (long_clamp_e4)       -178.9    +216.5
E3 long-product add (long_word_e4)        -174.1    +412.4
E4 long accumulate (res_c_q)              -116.4    +427.8
E2 pair and first-pass sums (sum_e3)      -66.3     +567.4
fetch to fetch (the issue decision into   -78.1     +291.7
the fetch buffer)
core E1 bypass and ALU into res_e2_q      -6.1      +73.0
core E1 bypass into the lanes (prod_e2)   -139.1    -32.4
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
  the bundle in C, so only the one-hot data mux is left in front of the
  slots.

With these changes and the old 3,125 ps build, the results ranged from
-254.9 ps over 669 endpoints to -385.8 ps over 3,070 endpoints between
builds of the intermediate commits. In those builds the worst paths moved
to the load-store unit's E1 hold, which reaches about 3,000 hold-enabled
registers of the core (r_q, e1_q and the operand registers), fetch (through
the redirect) and the AXI slave, and to the E1 bypass into the multiplier.

What is left:

- The E1 bypass into the multiplier, -32.4 ps at nine endpoints. Splitting
  the lane multiply into a carry-save E1 part and an E2 final add would
  remove it.
- The load-store E1 hold stays a combinational signal that settles late in
  the cycle and enables several thousand registers in the same cycle. It meets only
  because synthesis is asked for 2,700 ps. Registering the hold decision
  changes the load-store protocol and the core's hold rules, and is not
  done.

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
