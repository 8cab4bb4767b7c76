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
make synth-fma         fma/: one nd_fma alone
make netlist-mem       netlist-mem/: the address-generator test on the
                       nd_mem netlist
make agu-rtl           agu-rtl/: the same test on the RTL
make netlist-top       netlist-top/: the nd_top netlist from X, after
                       make synth
make known-rtl         known-rtl/: the same test on the RTL
=====================  ==================================================

Results
-------

The figures below were measured on the working tree of 20 December 2026,
on top of commit afa9520 with the core and load-store units not yet
committed. They move with every RTL change. A later run of make synth on
commit a2b13e6, the tree that holds every unit, gave 220,896 cells, 26,688
registers and a worst static slack of -406.9 ps over 1,264 failing
endpoints, with the same path families (mem to aslot worst).

Area and cells (make synth). The aslot row covers all four slots.

==========  =======  =========  ======  ==========  ==========
Unit        Cells    Registers  Macros  Area um2    Logic um2
==========  =======  =========  ======  ==========  ==========
fetch       30,428   6,700      8       31,197.6    4,366.8
core        88,630   7,606      0       12,026.0    12,026.0
aslot       29,303   2,648      0       3,655.4     3,655.4
commit      18,491   1,897      0       2,316.2     2,316.2
mem         43,965   6,001      16      59,569.7    5,907.9
bus         5,683    1,457      0       828.1       828.1
top level   127      1          0       11.2        11.2
total       216,627  26,310     24      109,604.3   29,111.7
==========  =======  =========  ======  ==========  ==========

Timing (make synth) is given in two forms, and neither replaces timing
after layout:

- The estimate of the layout that synthesis makes (wires, clock tree and
  buffers at ports) meets the clock with 76 ps to spare.
- Static timing of the unrepaired netlist with an ideal clock and wire loads
  by fan-out misses it: the worst slack is -330 ps, the total negative slack
  -277.2 ns, over 2,023 endpoints.

The ten worst endpoints of the static timing all start at the same pointer
register of load-store slot L0:

=========  ======  ======  =======================  ===================
Slack ps   From    To      Start                    End
=========  ======  ======  =======================  ===================
-330.4     mem     aslot   L0 e1_late_slot_q[0]     slot 3 prod_e3[64]
-328.2     mem     aslot   L0 e1_late_slot_q[0]     slot 3 prod_e2[28]
-319.8     mem     aslot   L0 e1_late_slot_q[0]     slot 0 prod_e2[63]
-319.0     mem     aslot   L0 e1_late_slot_q[0]     slot 3 prod_e3[28]
-318.0     mem     aslot   L0 e1_late_slot_q[0]     slot 0 prod_e3[63]
-317.1     mem     aslot   L0 e1_late_slot_q[0]     slot 3 prod_e3[31]
-315.4     mem     aslot   L0 e1_late_slot_q[0]     slot 1 prod_e2[29]
-309.7     mem     aslot   L0 e1_late_slot_q[0]     slot 3 prod_e3[29]
-309.1     mem     aslot   L0 e1_late_slot_q[0]     slot 3 prod_e2[29]
-305.3     mem     aslot   L0 e1_late_slot_q[0]     slot 0 prod_e2[66]
=========  ======  ======  =======================  ===================

All failing endpoints by start and end unit:

==========  ========  =========  ========
From        To        Endpoints  Worst ps
==========  ========  =========  ========
mem         aslot     400        -330.4
fetch       fetch     947        -272.4
aslot       aslot     527        -201.7
core        aslot     127        -168.7
mem         mem       3          -148.0
mem         commit    2          -79.8
mem         bus       17         -26.3
==========  ========  =========  ========

The paths behind them:

- mem to aslot: the E1 address generator, the bank request and the stall
  logic of nd_mem drive stall_e1 at about 2.1 ns. Through hold_e1 it clears
  the slots' e1_valid, which steers the MAC lane operands in front of the
  16x16 multiply.
- fetch to fetch: the aligner's syllable count goes through the issue
  decision in nd_core (ready at about 2.5 ns) and back into the fetch queue.
- aslot to aslot: the E3 long-product add from sum_e3 to long_word_e4
  (-201.7 ps), the E3 result from ctl_e3 to res_e4_q (-156.5 ps) and the E4
  accumulate from ctl_e4 to res_c_q (-95.8 ps).
- core to aslot: from the core's E2 stage record through the E1 operand
  bypass and the ALU into res_e2_q.
- mem to mem, commit and bus: the same E1 address logic reaches the DTCM
  write data, the bank-stall counter and the AXI slave's read channel
  counters.

No path is relaxed by a timing exception, and syn/ holds none.

The nd_top figures above predate the FMA, which adds three instances to
the slots. One nd_fma alone (make synth-fma, on commit 4b16a6d) has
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
