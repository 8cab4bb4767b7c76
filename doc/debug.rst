Debug and control
=================

The debug unit (nd_debug) is an APB3 slave on the core clock. It halts,
resumes and steps the core, holds four PC breakpoints and two data
watchpoints, reads and writes the core state while the core is halted,
reaches both TCMs at any time, reads the fault state at any time, retires
and clears operators on ground command, and resets the core on its own. The
register map is in :doc:`interface` (APB registers).

Run states
----------

The core is either running or halted. core_halted_o and DSTATUS bit 0 are
high while it is halted. A halted core has no bundle in the pipeline and an
empty store buffer, so its registers, CSRs and memories hold the state of
the last committed bundle. DPC holds the PC of the first bundle that runs
on resume, and DSTATUS bits 6:4 give the reason of the halt:

======  ============  ======================================================
Reason  Name          Entered by
======  ============  ======================================================
0       reset         rst_ni or the core soft reset, DPC is 0
1       HALT          a committed HALT bundle, DPC is the next bundle
2       request       DCTRL.HALT or the halt of a soft reset
3       step          the end of a step
4       breakpoint    a PC breakpoint on the bundle at C
5       watchpoint    a data watchpoint on the bundle at C
======  ============  ======================================================

The core leaves the halted state through RESUME or STEP, and through
fetch_enable_i only in the reset state. fetch_enable_i is sampled as a
level, so a core whose fetch_enable_i is tied high starts in the cycle
after each reset. DCTRL.HALT written in the reset state changes the reason
to request, after which fetch_enable_i has no effect. A debugger that must
hold the core before its first bundle keeps fetch_enable_i low after
rst_ni, or writes DCTRL.HALT while a soft reset is pending (see below).

Halt
----

A debug halt is taken at C like an interrupt, at any bundle boundary and
with pairs open or not. The bundle at C does not commit, every younger
bundle is discarded, and DPC gets the PC of the bundle at C. Unlike a trap,
it changes no CSR, the trap depth included. The halt request ranks above
every cause of the bundle at C, so an interrupt, exception or machine check
of that bundle is taken on resume when the bundle reaches C again. A bundle
whose external access has started completes first, as for an interrupt
(see :doc:`traps`, Boundary), and the next bundle at C is halted.

A halt request that arrives during a vote is taken at the boundary right
after the voted bundle k commits, as an interrupt is. DPC is then k + 1 and
the rest of the replay buffer is dropped. After a generator vote k does not
commit, and the halt is taken at the boundary before the replayed k, with
DPC k. When the vote ends in a machine
check instead, the machine check is entered first and the core halts
before the first handler bundle, with DPC equal to TVEC and reason
request.

core_halted_o rises once the store buffer has drained. The AXI master has
no transfer outstanding by then, because a bundle with an external access
commits only after its response.

While the core is halted no bundle reaches C, so no interrupt is taken and
requests stay pending. The cycle counter keeps counting. Breakpoint and
watchpoint registers can be written at any time and apply to bundles that
reach D (breakpoints) or E1 (watchpoints) afterwards.

Resume and step
---------------

RESUME starts fetch at DPC. STEP does the same and halts again at the next
boundary after exactly one event at C, which is either the commit of one
bundle or the entry of one trap:

- The bundle commits. The core halts before the next bundle in program
  order (taken branch and loop-back included) with reason step.
- The bundle takes a trap of its own or an interrupt. The trap is entered
  as usual (EPC, CAUSE, TVAL, STATUS, depth) and the core halts before the
  first handler bundle, with DPC equal to TVEC. An interrupt that is
  pending and enabled at resume is therefore taken by the stepped bundle.
- The bundle mismatches. It is voted, commits with the majority and the
  core halts at the boundary after it, with DPC the next bundle. With a
  generator mismatch it is voted, replayed and then commits, and the core
  halts after it in the same way. The fault
  vector, buckets, log and counters change as in a free run.
- The bundle is a HALT bundle. It commits and the reason is HALT.

The first bundle to reach C after RESUME or STEP ignores the breakpoints
and watchpoints, so that a core halted on a breakpoint can go on. The
bundle is the one at DPC. If it traps, the handler's first bundle is
checked as usual. A halt request still applies to the first bundle, so
RESUME with DCTRL.HALT pending halts again at once with reason request.

RESUME or STEP written while the core runs gets pslverr and has no effect.

Breakpoints and watchpoints
---------------------------

Breakpoint i (0 to 3) matches a bundle whose PC equals BPi bits 31:1 with
bit 0 set. The match is made in D and travels with the bundle, so it holds
for every loop iteration and for bundles replayed after a vote. The core
halts before the bundle commits, with DPC the bundle's PC and reason
breakpoint.

Watchpoint j (0 and 1) matches a load or store of any load-store slot
whose effective address (the address of its first byte, as the access
uses it) satisfies
((address XOR WPADDRj) AND WPMASKj) = 0, where WPCTRLj bit 0 enables loads
and bit 1 enables stores. To cover every byte of an aligned 64-bit word,
clear the three low bits of WPMASKj. The match is made in E1 and travels
with the bundle, and the core halts before the bundle commits, so a
watched load has not written its destination and a watched store has not
entered the store buffer. The halted bundle runs again on resume and
ignores the match then, as above. The matches of a bundle with a
generator mismatch are dropped with its other causes, and its replay
matches on the majority address.

DSTATUS bits 11:8 and 13:12 show which breakpoints and watchpoints matched
the halted bundle. When several reasons meet at one bundle, the reason is
the first of breakpoint, watchpoint, step and request. A halt taken at the boundary after a vote examines no
bundle, so its reason is request or step and the hit bits are zero.

Core state while halted
-----------------------

While core_halted_o is high, the registers, accumulators, pointer file and
CSRs can be read and written over APB. A transfer to any of them while the
core runs, or while a soft reset is pending, gets pslverr and has no
effect.

- Register and accumulator reads return the SECDED-corrected value and do
  not write it back or count it in ECCCOUNT. A word with two bad bits gives
  pslverr with its raw data bits. Writes store fresh check bits.
- R0 reads zero and ignores writes.
- An accumulator is two APB words, bits 31:0 and the guard bits 39:32 in
  bits 7:0 of the second word. A write changes only its own part.
- A debug write changes the value only. Unchecked bits and TRF entries are
  not touched, so a register that an open pair writes gets the pair's
  value when the pair completes.
- A CSR read is a CSRR in supervisor mode, and a CSR write is a CSRW in
  supervisor mode with the same side effects, a FAULTVEC write included. An
  undefined CSR, or a write to a read-only one, gets pslverr and has no
  effect.
- DPC can be written while halted. Bit 0 reads zero.

TCM access
----------

TCMDATA reads or writes the 32-bit word at TCMADDR in the AXI slave view
(ITCM at 0x0_0000, DTCM at 0x2_0000), running or halted, and then adds 4
to TCMADDR (bits 17:2, wrapping). The debug unit has its own request port
into the ITCM arbiter and into every DTCM bank arbiter, next to the AXI
slave's. It ranks below the AXI slave and the store buffer and above the
scrubber, and goes first once it has lost 8 cycles in a row, after an aged
AXI slave request. Its store-buffer check is the one of the AXI slave, so a
word with a buffered core store is read or written only after that store
has drained, and the waiting access makes the entry drain. The APB transfer
waits in pready low until the response returns. A write is always 32 bits
with whole-half strobes, so it never needs a read-modify-write.

An address in 0x1_0000 to 0x1_FFFF, or a read of a word with two bad bits,
gets pslverr. A corrected read returns the corrected word and counts in
ECCCOUNT as a DMA read does.

Fault state and ground commands
-------------------------------

FAULTVEC, FAULTPERM, FLOGSTAT, the buckets of the arithmetic and the
load-store slots, the fault counters of the operators and the generators
and the 16 fault-log records can be read over APB at any time. Reading
them changes nothing, and the fault-log window addresses records directly,
so FLOGSEL is not used.

A write to GROUND names one operator (4n + c for slot n and class c, or
16 + 2l + g for generator 2l + g) and either retires it (bit 8 set) or
clears it. Retiring sets the mark and its permanence, clearing removes the mark,
its permanence, its bucket level and its clear run, as a FAULTVEC write
does. While the core is halted the command takes effect in the next cycle.
While it runs, the command waits for the next bundle that commits at C
outside a vote. That bundle commits, the fault vector changes in the same
cycle, every younger bundle is discarded and fetch restarts at the next
bundle, so every later bundle is decoded with the new marks. When that
bundle also writes FAULTVEC, the ground command is applied on top of it.
GROUND reads bit 31 high while a command waits, and a write while one
waits gets pslverr. So does a write that names an operator that does not
exist (the FMA of A3, operator 15, codes 22 to 31, and in the proof build
every operator of slot 3).

Core soft reset
---------------

DCTRL.SOFTRESET resets the core while the memories, the DMA path and the
fault state carry on. The debug unit first requests a halt. Once the core
is halted, the store buffer is empty and the AXI master has no transfer
outstanding, it holds the core in reset for SoftResetCycles (2) cycles.
DSTATUS bit 18 is high from the write until the reset ends. A soft reset
whose halt cannot complete, for example because an external access never
gets its response, waits for as long as that lasts.

===========================================  ===============================
Reset by the soft reset                      Kept
===========================================  ===============================
fetch pipeline, line buffer, BTB and loops   ITCM, its arbiter and scrubber
decode, issue, slots, TRF and unchecked      DTCM, bank arbiters, store
bits                                         buffer and scrubber
registers, accumulators and pointer file     AXI slave and its transfers
(to zero)
load-store pipelines                         fault vectors, permanence,
                                             buckets, clear runs
CSRs, interrupt controller and MPU, CYCLE    fault log and fault counters
and ECCCOUNT included
machine_check_o                              debug unit, breakpoints and
                                             watchpoints
AXI master                                   VOTECFG, LEAKPERIOD, FLOGSEL
                                             and the leak counter
===========================================  ===============================

After the soft reset the core is in the reset state with DPC 0, exactly as
after rst_ni. The halt that the soft reset requested is dropped, but a
DCTRL.HALT written while the soft reset is pending is kept, so the core
leaves the reset halted with reason request and fetch_enable_i does not
start it. RESUME or STEP written while a soft reset is pending gets
pslverr. A DMA burst that runs
across the soft reset completes with every beat, because the AXI slave and
the arbiters stay out of reset. The AXI master holds its valid and ready
outputs low during the reset cycles.

Implementation
--------------

nd_debug decodes every APB transfer in its setup phase. A register write or
a command takes effect at the end of that cycle, and the answer is
registered there, so the control, breakpoint, watchpoint, TCMADDR and
GROUND registers answer in the first access cycle. The fault state answers
in the first access cycle too. We drive fault_sel from paddr during the
setup phase (zero while psel is low), the core registers its readout, and
prdata passes fault_rdata through one multiplexer in the access cycle.
The 8-bit select names one word of the fault state:

================  ========================  ==============================
paddr             Select                    Word
================  ========================  ==============================
0x200 to 0x2fc    (paddr - 0x200) / 4       0x00 FAULTVEC, 0x01 FAULTPERM,
                                            0x02 FLOGSTAT, 0x04 + n
                                            BUCKETn, 0x08 + l LSBUCKETl,
                                            0x10 + 4n + c FAULTCOUNTn_c,
                                            0x30 + k GENCOUNTk
0xd00 to 0xdfc    0x40 + (paddr - 0xd00)    record r word 8 + j at
                  / 4                       0x40 + 4r + j
0xe00 to 0xffc    0x80 + (paddr - 0xe00)    record r word w at
                  / 4                       0x80 + 8r + w
================  ========================  ==============================

The vote unit answers the selects of FAULTVEC, FAULTPERM and the buckets,
and the fault log all others.

================================  ============================================
Transfer                          Wait states (pready low)
================================  ============================================
registers, fault state, refused   none
TCMDATA                           3 when the TCM grants at once, plus one per
                                  cycle without a grant
core state                        1 plus the cycles until state_done
================================  ============================================

The TCM window (nd_debug_tcm) has one access in flight. It sends a 64-bit
request to the addressed TCM with pwdata in both halves and the strobes of
the addressed half, and takes the addressed half of the response.

The soft reset runs through three states: idle, waiting for the halt and
the drain, and holding the core in reset. soft_rst_no is registered. It
goes low in the cycle after the one in which halted, sb_empty_i and
ext_idle_i are all high, and stays low for SoftResetCycles cycles.

resume, step and dpc_we are flops gated by dbg.halted, because a core in the
reset state may start on fetch_enable_i between the setup phase and the
pulse.

Testbench
---------

dv/unit/debug runs nd_debug against a behavioural core side of
nd_debug_if and two TCM port models with random grant stalls that answer
every grant two cycles later. Expected values come from this note and the
register map, and the checker in rtl/debug/nd_debug_checker.sv is bound
through the file list. The run prints ``N passed, M failed``.

- reset values of every register, pready low while rst_ni is low and an
  access phase that continues past the reset
- read and write of every register, the outputs to the core and the
  wait states
- pslverr for unlisted addresses, read-only registers, more than one
  DCTRL command bit, RESUME and STEP while the core runs or a soft reset
  waits, halted-only registers, a GROUND write while one waits or naming a
  missing operator, and the registers beyond NumRegs
- HALT in the reset state, while running and while halted, RESUME, STEP,
  DPC with bit 0
- register, accumulator, pointer and CSR accesses with their space and
  index, errors from the core and the raw data of a double error
- GROUND while halted and while running
- the TCM window in both TCMs and both halves, the strobes, the increment
  and wrap of TCMADDR, the hole, uncorrectable words and random traffic
  under grant stalls, with random idle cycles between transfers
- every address of the fault window and the fault log
- the soft reset from a running core with a busy store buffer and AXI
  master, from the reset state, with a DCTRL.HALT written while it waits,
  and after a halt taken before it

=========================================  ==================================
Run                                        Result
=========================================  ==================================
``make unit-debug SEED=N``, N = 1 to 8     every check passed (6,898 to 6,928
                                           checks a run)
``make unit-debug_proof SEED=N``, N = 1    every check passed
to 4
=========================================  ==================================

``make synth-debug`` builds nd_debug alone for 3125 ps with the top-level
port delays on every port: 2,124 cells, 457 of them registers, and a worst
slack of +1034 ps.
