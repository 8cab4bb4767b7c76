Pipeline
========

The core is a statically scheduled pipeline of eleven stages. A bundle
issues from D as a whole, every operation travels through E1 to E4 whatever
its latency, and a bundle commits as a whole at W in program order. Nothing
architectural changes before W, so every exception, mismatch and trap is
acted on at C, where every older bundle has committed or commits in that
cycle and no younger one has.

========  ==============================================================
Stage     Work
========  ==============================================================
F1        next-PC select, ITCM address, BTB lookup
F2        ITCM read
F3        SECDED correct, fetch buffer, aligner, stop-bit scan
D         routing, decode, errOpc lookup, interlock, replay-buffer write
R         register, accumulator and pointer reads with SECDED, pointer
          forwarding
E1        operand bypass, ALU, shifter, MAC 1, FMA multiply, AGU and
          checker per load-store slot with their compare and the select
          of the address used, bank request, B-slot branch and loop
          resolve
E2        MAC 2, FMA align, DTCM read
E3        MAC 3 (accumulate, round, saturate), FMA add, load SECDED and
          align
E4        MAC 4 (32 x 32 accumulate), FMA normalize and round
C         pair and generator compare outcome, vote, schedule checks,
          exception and trap decision, external access
W         register, accumulator, pointer, TRF and unchecked-bit writes,
          store-buffer entry, CSR update
========  ==============================================================

Unit boundaries
---------------

=========================  ================================================
Unit                       Contents
=========================  ================================================
nd_fetch                   F1 to F3, ITCM, BTB, hardware loops, aligner
nd_core                    D, R, E1 to W control, register and accumulator
                           files, bypass, interlock, replay storage, B slot,
                           the arithmetic slots and the commit unit
nd_aslot (one per slot)    ALU, shifter, two MAC lanes, E2 to C result
                           registers
nd_commit                  pair compare, voting unit (nd_vote), TRF,
                           unchecked bits, schedule checks, exceptions,
                           CSRs, fault vectors
nd_mem                     three load-store slots with two address
                           generators each, pointer file, DTCM, store
                           buffer, scrubber
nd_axi_slv, nd_axi_mst     the two AXI4 ports
nd_irq (in nd_core)        interrupt synchronizers, enables, priorities,
                           priority tree, interrupt level
nd_mpu (in nd_core)        MPU region registers, looked up by nd_mpu_check
                           in fetch and in each load-store slot
=========================  ================================================

The units talk through the interfaces in rtl/pkg (nd_fetch_if, nd_aslot_if,
nd_lsu_if, nd_commit_if, nd_tcm_if and nd_ext_if). Stage registers of a unit
load when the core's en_<stage> for that stage is high. A unit that needs to
know whether a stage holds a live bundle reads the core's v_<stage> bits.
Data registers are not reset and hold whatever a bubble leaves behind.

Stalls and flushes
------------------

Three conditions hold the pipeline, and each freezes its own stage and
every older one while the younger stages drain:

=============  =========================================  ===============
Hold           Cause                                      Bubble into
=============  =========================================  ===============
hold at D      interlock, replay buffer full              R
hold at E1     load lost its bank, load waits on a        E2
               partly covering buffered store
hold at C      external access outstanding, store         W
               buffer without room for the bundle's
               stores
=============  =========================================  ===============

A mispredicted branch or a LOOP setup at E1 discards D and R and restarts
fetch at the resolved PC: five cycles are lost.

A vote holds its bundle at C, discards R to E4 and freezes fetch and D
while the third executions run. After the bundle commits, the discarded
bundles issue again from the replay buffer through D, and fetch resumes
once the buffer is drained (doc/pairs.rst). A trap, RTE, SYNC, CSRW or
HALT at C discards everything younger than C and restarts fetch; for a trap
the bundle at C itself does not commit.

Address generation at E1
------------------------

Both generators of an access work in every E1 cycle of its syllable. The
compare of their 64-bit results runs in each of those cycles and a
mismatch sticks until C, while the access goes on with the selected
result: the AGU's, or the checker's when D found the AGU marked. A bank
grant or store-buffer forward in a held E1 cycle takes that cycle's
address. Nothing is decided at E1, so a mismatch never holds the pipeline
there. The commit unit acts on it at C (:doc:`memory`, Address
generation).

A generator vote holds k at C, discards R to E4 and freezes fetch and D,
as an arithmetic vote does. For each mismatching access the vote unit sends
one third request, at most one a cycle, and the third value comes back two
cycles after its request. The LSU reads the pointer file through the third
generator's own ports without forwarding, which is exact because every
older bundle has committed and nothing younger is in flight. Once every
vote of the episode has updated the fault vectors, the replay starts at k
itself rather than after it: k issues again from the replay buffer as its
oldest entry and passes D with the new marks, and the younger bundles
follow. k then commits with the access made from the majority side, and
k + 1 commits about 11 cycles later than in the fault-free run.

Interlock and bypass
--------------------

D holds a bundle until every source it reads will exist somewhere in the
bypass when the bundle reaches E1. Latency is counted in bundles from the
producer to the first consumer that may issue.

================================================  ========
Producer                                          Latency
================================================  ========
ALU, shifter                                      1
MAC class, 16-bit lanes                           3
MAC32, MUL32                                      4
CMULQ                                             3
load, PGET                                        3
FMA class                                         4
B-slot write (CALL, CALLR, CSRR)                  5
any producer, when the consumer is a B-slot read  until W
================================================  ========

MAC32, MUL32 and CMULQ use both MAC lanes in two passes, so a MAC-class
syllable on the same slot in the next bundle is held in D for one cycle. EXTR takes its
shift amount from the src2 field, which is not a register read.

The bypass feeds E1 from the stage registers E2, E3, E4, C and W, and R
reads the register file with a write-through from W. Only the member of a
pair that will write the destination drives the bypass. A split original
drives nothing, because its destination is not written.

Commit
------

At C the commit unit sees the whole bundle with its results. The bundle
commits unless it has an exception, a schedule violation, a mismatch or a
machine check. At W the bundle writes the register file (eight ports: one
per arithmetic slot, a 64-bit pair per load-store slot, one for B), the
accumulators (one port per arithmetic slot), the pointer file, the TRF,
the unchecked bits and the CSRs, and its stores enter the store buffer.

Commit trace
------------

The core drives a commit trace, nd_pkg::trace_t, on the signal
u_core.trace of nd_top, for the testbench. In the cycle in which a
committing bundle is at W, trace.valid is high with the bundle's PC and every
register, accumulator, pointer and store write of that bundle. A store appears
with its 8-byte aligned address, data in byte lanes and the byte strobe. A
trap decided at C is listed in the next cycle, in the place of W, with
trace.trap high and the cause, MCAUSE, EPC and TVAL, and nothing of the
trapped bundle. trace.valid and trace.trap are never high together.
trace.halt marks the bundle that executed HALT.

A debug halt decided at C is listed in the next cycle like a trap, with
trace.debug high, trace.pc holding DPC (the bundle that did not commit) and
trace.valid and trace.trap low. A halt taken at the boundary after a voted
bundle is listed in the cycle after that bundle's own entry. trace.ground
is high with the committing bundle that carried a ground command, whose
fault-vector change applies to every later bundle.

Register writes are listed per write port (NumWrPorts = 11): ports 0 to 3
for the arithmetic slots, 4 + 2l and 5 + 2l for the low and high word of
load-store slot l, and 10 for B. Stores (trace.store) and pointer writes
(trace.ptr_wr) are listed per load-store slot. Writes to r0 are not
listed.
