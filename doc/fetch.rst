Fetch unit
==========

nd_fetch holds the 64 KiB ITCM and everything between it and D: the line
fetcher, the fetch buffer and aligner, the branch target buffer (BTB) and the
two hardware loops. It hands one bundle per cycle to D through nd_fetch_if and
serves the AXI slave and the debug unit through nd_tcm_if.

===========  =====================  ==========================================
Port         Type                   Use
===========  =====================  ==========================================
clk_i        input                  core clock
rst_ni       input                  synchronous reset, active low, for the
                                    ITCM, its arbiter and scrubber
core_rst_ni  input                  synchronous reset, active low, for
                                    everything else, low also during a soft
                                    reset
fetch        nd_fetch_if.fetch      bundles to D, redirects, BTB training, run
dma          nd_tcm_if.mem          AXI slave access to the ITCM
dbg_tcm      nd_tcm_if.mem          debug unit access to the ITCM
ecc_fix_o    output                 one-cycle pulse per corrected word written
                                    back, for the ECC counter
===========  =====================  ==========================================

===========  ======  ==============================================
Module       Stage   Contents
===========  ======  ==============================================
nd_fetch     F1, F3  line fetcher, fetch buffer, bundle register
nd_itcm      F1, F2  eight macros, SECDED, arbitration, scrubber
nd_aligner   F3      window shift, stop-bit scan
nd_btb       F3      64 entries, two-bit counters
nd_hwloop    F3      loop counters and bounds, saved start lines
===========  ======  ==============================================

Pipeline
--------

We fetch whole 256-bit lines and cut bundles out of them later, so the line
stream and the bundle stream are decoupled by the fetch buffer.

- F1 picks the next line and arbitrates the ITCM between fetch, the DMA, the
  debug unit and the scrubber.
- F2 reads the eight macros, corrects each 32-bit word with SECDED,
  looks up the line's execute permission in the MPU (see
  :doc:`protection`) and writes the line into the fetch buffer.
- F3 aligns the bundle at the head of the buffer, looks up the BTB and the
  loop ends for it, and writes it into the two-entry bundle queue whose head
  D sees.

SECDED sits in F2 with the macro read, because the aligner alone fills F3.
The BTB is looked up in F3 on the PC of the bundle being aligned rather than
in F1, because a line address does not tell where the bundles in it start.
The unit alone was synthesized for the slow corner at 3.125 ns with the
fakeram macros and met the clock by the synthesis estimate. Its latest paths
run from the bundle PC through the aligner into the buffer shift, and through
the BTB lookup and the ITCM arbitration into the macro inputs.

Fetch buffer
------------

The buffer holds five lines: a three-line window for the aligner and two
landing lines. A line read is issued only when the lines held plus the line
in flight leave room, counted from registers alone. The two landing lines
keep the fetcher busy while the aligner has not yet released a line, so the
line rate is one per cycle whenever the aligner keeps up. When a bundle is
delivered, the lines it leaves behind (zero to two) shift out and the
arriving line is appended.

Bundle queue
------------

The core's ready comes from its issue decision and settles late in the
cycle, so it must not steer the buffer shift. F3 therefore delivers into a
two-entry queue whenever an entry is free by the registered count, and
ready only moves the queue head and count. D reads the head entry through a
2:1 mux. The queue keeps the full rate: a bundle that D takes is replaced in
the same cycle. After D has waited, the second entry holds the next bundle,
so D loses no cycle when it resumes.

The buffer's next state is built both for a bundle that leaves and for one
that stays, and the delivery only picks one of the two. The buffer and
queue data registers load without looking at the redirect, which only
clears the counts, because a redirect empties both.

Alignment
---------

The window is 48 parcels. Bits 4:1 of the bundle PC give its first parcel in
the window, and the aligner shifts 21 parcels (seven syllables) down to that
parcel. The stop bit of syllable k is bit 15 of parcel 3k + 2. The first
syllable with its stop bit set ends the bundle. A syllable counts only when
all three of its parcels are in the window, and the bundle leaves only once
its stop bit has been found. Seven syllables without a stop bit leave as one
seven-syllable bundle, which decode raises as illegal.

syl[0] is the first syllable in memory, and syllables past nsyl are zero.
seq_npc is the next PC without BTB prediction, which is the loop start after
a loop-back. pred_npc is the PC that fetch followed, and pred_taken is set
when that was a BTB target. loop_cnt holds both loop counters after this
bundle.

Branch target buffer
--------------------

The BTB is direct mapped with 64 entries. It is indexed by PC bits 6:1 and
tagged with PC bits 15:7, and it holds a 32-bit target and a two-bit counter
per entry. A hit with the counter at 2 or 3 is predicted taken. PCs at or
above 64 KiB never hit, and a training PC at or above 64 KiB or with bit 0
set is ignored. Training comes at commit
through btb_train, btb_pc, btb_target and btb_taken:

========================  ==================================================
Training                  Effect
========================  ==================================================
hit, taken                counter up (saturating at 3), target replaced
hit, not taken            counter down (saturating at 0)
miss, taken               entry allocated with counter 2 and the target
miss, not taken           nothing
========================  ==================================================

A predicted bundle reads its target line in the first cycle it is at the
head of the window, in place of the next sequential line. If the bundle
leaves in that cycle, the target line arrives in time for the next cycle but
one, so the branch costs one cycle per line that the target bundle touches.
If the bundle could not leave at once (for example because its own last line
was still on its way), the early read is dropped, and the target line is read
after the bundle leaves, which costs one more cycle.

Hardware loops
--------------

nd_hwloop keeps the fetch-side state of the two loops: start PC, end PC (the
start of the last bundle of the body) and count. Counts and bounds are only
loaded by a redirect. Every redirect loads both counts from
redirect_loop.count, and loads the bounds of loop n when
redirect_loop.load_bounds[n] is set, so the LOOP setup reaches fetch as a
redirect to the fall-through PC.

When the bundle at the end PC of a loop with a count above zero leaves, that
count is decremented. If it was above one, the next bundle is the loop start.
Loop 1 is checked first, and loop 0 only when loop 1 does not loop back, so
both loops may end on one bundle. A count of zero is an inactive loop, which
gives the same single pass as a count of one. A BTB-predicted branch in the
last bundle wins over the loop-back, and the count is still decremented.

For a zero-cycle loop-back the first three lines of each loop body are kept
in flops (two loops of three lines). Any line that arrives from the ITCM at
those addresses is saved, so the first pass through the body fills them. On
the loop-back the saved lines refill the window at once and the fetcher
continues from the fourth line. The saved lines are forgotten when a DMA
write is granted anywhere in the ITCM and when the bounds of their loop are
loaded. A loop-back without its saved lines is handled like a branch to the
loop start.

The commit unit sets redirect_loop.keep_lines when it restarts fetch only
because a compare cleared a mark. Such a restart changes neither the ITCM,
the mode nor the MPU regions, so a loop whose start stays in the same line
keeps its saved lines, and the next loop-back costs nothing. Every other
redirect clears keep_lines, because the saved lines carry the execute
permission of the mode and regions under which they were read.

Redirects, run and faults
-------------------------

A redirect discards the bundle queue, the fetch buffer and the line in
flight, and fetching restarts at redirect_pc. The first bundle after a
redirect is at D in the fourth cycle after the redirect cycle, one cycle
later for each further line it touches.

While fetch.run is low no line read is started and no bundle is written
into the queue. Bundles already queued stay valid until D takes them.
After reset the PC is 0, so fetching starts at 0 when run first rises.

Lines at or above 64 KiB are not read. A bundle that starts there, or whose
syllables run into that range before its stop bit, is delivered once with
fetch_fault set, nsyl 1 and zero syllables, and the core traps on it. Fetch
then delivers nothing until the next redirect. A fault bundle takes no BTB
prediction and leaves the loop counters unchanged.

ITCM and SECDED
---------------

The ITCM is eight nd_ram_sp macros of 2048 x 39 bits, one per 32-bit word of
a line, each with its own SECDED encoder and decoder. A DMA access of 64 bits
uses the two macros of its word pair.

==================  ==========================================================
Item                Mapping for ITCM byte offset a
==================  ==========================================================
line (macro word)   a[15:5]
macro w             a[4:2], in u_itcm.g_bank[w].u_ram
storage             u_fetch.u_itcm.g_bank[w].u_ram.mem_q[a[15:5]] from nd_top
data bits           codeword bits 31:0, bytes in little-endian order
check bits          bits 38:32 (Hamming bits 37:32, overall parity bit 38)
==================  ==========================================================

Every fetched word is corrected in F2. ecc_err is set on a bundle when any
32-bit word that holds one of its parcels is uncorrectable. A bundle that
only touches good words of a line is unaffected by a bad word next to it. The
saved loop lines keep the error flags of their words.

ecc_fix_o counts repairs, not corrections on the fly. It pulses once for each
word that is written back corrected, by the scrubber or by a DMA or debug
read-modify-write that merges into a corrected word. A word that fetch reads
many times before it is repaired therefore counts once.

The scrubber walks the ITCM one line per scrub read, taking only cycles that
neither fetch nor the DMA asks for. A read that finds single-bit errors
repairs the lowest of them with a write-back in a later free cycle, and the
walk moves on, so a line with two bad words is repaired over two passes. A
DMA or debug write granted between the scrub read and its write-back cancels
the write-back, so the scrubber never overwrites a newer write. Fetch, DMA
and debug reads that see a single-bit error send their line to the scrubber
as a hint,
which is served before the walk continues. An idle pass over the ITCM takes
4,096 cycles. A stuck bit is written back once per pass and counted each
time.

DMA port
--------

The DMA port accepts one request per grant. Addresses are 8-byte aligned
offsets inside the ITCM window, and only bits 15:3 are used. The debug port
(dbg_tcm) works the same way and shares the stage after the grant with the
DMA port, because the macros take one access per cycle.

=====================================  ========================================
Case                                   Outcome
=====================================  ========================================
fetch and DMA request the same cycle   fetch wins, unless the DMA has lost 8
                                       cycles in a row, so the DMA waits at
                                       most 8 cycles
debug port                             a second port like the DMA port,
                                       after fetch and the DMA, first once
                                       it has lost 8 cycles (after an aged
                                       DMA), so it waits at most 9 cycles,
                                       or 10 when the aged DMA access is a
                                       partial write
response                               exactly 2 cycles after the grant, in
                                       grant order, for reads and writes
read                                   corrected data, rsp_err set when either
                                       word is uncorrectable (for the debug
                                       port, either strobed word, or either
                                       word when none is strobed)
write, each 32-bit half all or         written in the grant cycle
nothing strobed
write with a partly strobed half       read in the grant cycle, merged and
                                       written in the next cycle, which no
                                       other access can take
partial write over an uncorrectable    nothing of the request is written,
word                                   rsp_err set
write with no strobe                   nothing written, response without error
DMA or debug write to code already     fetch sees it after the next redirect
fetched                                (a SYNC bundle), the saved loop lines
                                       are forgotten at once
reset                                  gnt low while rst_ni is low, requests
                                       are accepted from the first cycle after
core reset (core_rst_ni low only)      the port runs on, and fetch keeps its
                                       ITCM request low
=====================================  ========================================

The debug unit writes whole words, so its port never needs a
read-modify-write. A partial debug write is still merged like a DMA write,
and its merge cycle can then hold an aged DMA request for a ninth cycle.

make formal-tcm proves the order, one grant per cycle and the waits on
nd_itcm alone, with free requesters and free RAM data, by k-induction.
Debug waits at most 10 cycles, and the DMA at most 8 when the merge cycle of
a partial debug write is not counted. Its covers reach 10 cycles for debug
and 9 for the DMA behind such a merge. The proof assumes that reset comes
first and that the DMA and the debug unit hold a request and its fields
until the grant.

Rates and penalties
-------------------

========================================  ====================================
Stream                                    Rate or cost
========================================  ====================================
bundles of one to five syllables          one per cycle
six-syllable bundles                      16 in 18 cycles (measured 178 in 200)
seven-syllable bundles                    16 in 21 cycles (measured 152 in 200)
hardware loop-back with saved lines       no cycle (measured over 39
                                          loop-backs of a four-bundle body)
BTB-predicted taken branch                one cycle per line the target
                                          bundle touches (one to three)
redirect                                  first bundle at D in the fourth
                                          cycle, one more per further line
scrub write-back, DMA grant               no fetch cycle for the scrubber, one
                                          cycle per DMA grant and two per
                                          read-modify-write
========================================  ====================================

Verification
------------

dv/unit/fetch/tb_fetch.sv is a self-checking testbench (file list tb.f, top
tb_fetch). It writes each program into the ITCM through the DMA port (one
scenario uses the debug port) and checks every bundle (pc, nsyl, syllables,
seq_npc, pred_taken, pred_npc, loop_cnt, ecc_err, fetch_fault) against a model
of the program description, the loop rules and the BTB written in the
testbench. D stalls at random in most scenarios. Concurrent assertions on the
bundle handshake, the DMA and debug ports, the arbitration order and waits and
the buffer bound are in nd_fetch_checker, bound by nd_fetch_bind
(dv/unit/fetch/checkers.f).

=========================  ====================================================
Scenario                   Checks
=========================  ====================================================
sequential                 850 bundles of one to seven syllables, each length
                           seen across a line boundary
rates                      five-syllable stream at one per cycle, six and
                           seven-syllable rates
loops                      zero-cycle loop-back, one-bundle body, count zero,
                           seven-syllable start over three lines, nested loops
                           ending on one bundle, inner count one
redirect restore           redirects inside a loop with the counters of an
                           earlier bundle
BTB                        allocation, weakened entry, branch in the last
                           bundle of a loop, branch and redirect costs
SECDED                     single errors corrected and written back, double
                           errors on ecc_err (also in a word used only by the
                           last parcel of a bundle), DMA read and partial
                           write over a double error, hint from a DMA read,
                           DMA writes between a scrub read and its write-back
DMA during fetch           random DMA reads and strobed writes under fetch,
                           longest wait at most 8 cycles
code rewrite               loop code rewritten through the DMA port, then a
                           redirect into the last bundle of the body
clear restart              redirects with keep_lines inside a loop body, one
                           to the same start with the next loop-back one
                           cycle after the last bundle, one to a new start
                           entered at its last bundle
reset in mid-traffic       reset under fetch and DMA traffic, a DMA write
                           granted in the first cycle after, then a merge and
                           a read, fetch restarting at 0
fetch fault                the last bundle of the ITCM, then a fault bundle,
                           and a bundle running past the top
core reset                 core_rst_ni low for two cycles under fetch, with
                           random DMA traffic and partial writes running
                           across it. Every DMA response must come and
                           match, at least one grant falls in the reset, and
                           fetch restarts at 0
debug during fetch         DMA and debug reads and writes under fetch, once
                           with whole-word debug writes and once with any
                           strobe, aged debug grants, longest waits at most 8
                           (DMA) and 10 (debug) cycles
debug SECDED               reads of a word with a double error, of its
                           neighbour and without strobes, a partial and a
                           whole-word write onto it, a hint from a debug read,
                           debug writes between a scrub read and its write-back
debug code rewrite         loop code written and rewritten word by word through
                           the debug port, then a redirect into the loop
debug reset                a debug write granted in the first cycle after reset
=========================  ====================================================

The decoder passes the stored data bits of an uncorrectable word
unchanged, so a double error can set or clear a stop bit and move the end
of a bundle. The model reads such words from the macros and follows the
stop bits fetch sees. make unit-fetch-seeds runs seeds 1 to 20, and seeds
1 to 100 passed all 63 checks in the simulator. Three testbench faults
were found on the way: the stop bits above (seeds 2, 4, 5, 9, 12, 17 and
21 of the earlier runs), a redirect in the redirect-restore scenario that
restored counters from before the LOOP setup, which let fetch run past the
end of the program, and a BTB cost check whose branch back to the start
shared a BTB entry with the branch under test. The earlier runs under
Verilator and of the proof build have not been repeated. Verilator -Wall
and slang find nothing in either build. Linted alone, the unit needs the
waivers in dv/unit/fetch/lint.vlt, because its
interfaces have no other side.

Known limits
------------

- The BTB lookup is in F3, not F1, and a branch whose bundle waits for its
  own last line pays one more cycle.
- The saved loop lines cover the first three lines of the body. A loop-back
  costs one cycle when the first two bundles of the body reach into the
  fourth line, which takes long bundles from a late start parcel.
- The unit has been synthesized alone, not placed and routed.
