Kernel programs
===============

The kernel programs are hand-scheduled bundle programs in
``dv/tests/cases/kernels``. Every arithmetic operation in them is paired as
:doc:`pairs` requires, so they run fully checked. ``dv/scripts/kernels.py``
writes their input data on fixed seeds, merges it with the assembled program
into one image, and checks the final DTCM with NumPy. The expected values
follow :doc:`arith` with exact integer arithmetic and do not come from the
reference model.

Each kernel reads CYCLE with CSRR in the bundle before its LOOP setup and
again in its last bundle, and stores both values in the parameter block. A
CSR read returns the counter as its bundle reaches C, so the difference is the
number of cycles from the first to the last bundle of the kernel, the LOOP
restart included. The reference model reads CYCLE as zero, so figures exist
only for runs on the RTL.

Before the timed part each kernel writes FAULTVEC from its parameter block,
so that the same program also runs with a marked operator. It also points
TVEC at a bundle that halts, so a machine check ends the run at once with
the outputs written so far.

========  ========  ===============================================
Address   Size      Parameter block
========  ========  ===============================================
0x20000   4         loop count (groups, records or butterflies)
0x20008   4         CYCLE at the start
0x2000c   4         CYCLE at the end
0x20010   4         BANKSTALL at the start (FIR only)
0x20014   4         BANKSTALL at the end (FIR only)
0x20018   4         FAULTVEC value
0x20020   12        FFT only: N, 2N and 3N (bytes of one, two and three
                    quarters)
========  ========  ===============================================

Running
-------

``kernels.py image TEST DIR`` assembles the program and writes
``DIR/TEST.img``. The image is run on the top-level testbench with
``+IMAGE`` or on the reference model with ``ndrun``. ``kernels.py check TEST
DUMP`` then checks a dump of the final DTCM in the same image format and
ends with "N passed, M failed". With ``--timed`` it also requires the cycle
count, and the FIR must reach 3.5 useful MACs per cycle. With
``--same-cycles DUMP`` the cycle count must equal that of an earlier run,
which is how the marked variants are compared with their fault-free run.

===============  =======  ====  ====================  ===================
Test             Program  Seed  Size                  FAULTVEC
===============  =======  ====  ====================  ===================
fir              fir.s    1     4,096 samples         0
fir_short        fir.s    2     64 samples            0
fir_short_mac1   fir.s    2     64 samples            0x0040 (A1 MAC)
arf              arf.s    3     48 records            0
arf_alu2         arf.s    3     48 records            0x0100 (A2 ALU)
arf_alu3         arf.s    3     48 records            0x1000 (A3 ALU)
arf_mac3         arf.s    3     48 records            0x4000 (A3 MAC)
fft              fft.s    4     64 points, one stage  0
fft_mac0         fft.s    4     64 points, one stage  0x0004 (A0 MAC)
fft256           fft.s    5     256 points, one       0
                                stage
fir_traffic      fir.s    1     4,096 samples, DMA    0
                                streams beside it
fir_dma_full     fir.s    1     4,096 samples, DMA    0
                                at its full rate
fft3             fft3.s   4     64 points, one stage  0
fir_short_agu0,  fir.s    2     64 samples            one generator of
-chk1, -agu1,                                         L0 or L1, bit
-chk2                                                 16 + 2l + g
fft3_agu0 to     fft3.s   4     64 points, one stage  one generator,
-agu2, -chk0                                          bit 16 + 2l + g
to -chk2
===============  =======  ====  ====================  ===================

The short FIR, the ARF and the FFT stage run for a few hundred to about two
thousand cycles and are the kernels for the fault campaign. The marked
variants use the data of their base test, so their expected output is the
same.

32-tap complex FIR
------------------

Samples and coefficients are packed complex Q15 words (real part in bits
15:0). The output y[n] is the sum over k of h[k] x[n - k], with x zero before
the first sample. It is rounded convergently to Q15 with saturation (EXTR
with n = 15, rounding 2, saturation 2).

The loop body produces four outputs (n to n + 3) in 132 bundles:

- Bundle 4k + j (k = 0 to 31, j = 0 to 3) is tap k of output n + j. It holds
  CMACR into a(2j) on A0 and A1 and CMACI into a(2j + 1) on A2 and A3, both
  as same-bundle pairs. Tap 0 uses CtlZero, so the accumulators need no
  clearing. An accumulator is used every fourth bundle, which covers the MAC
  latency of 3.
- The 32 coefficients stay in r32 to r63 for the whole run.
- Samples rotate through r2 to r13, x[n + d - 32] in r(2 + d mod 12). One
  doubleword load on L0 brings two new samples every eighth bundle, three
  bundles ahead of their first use.
- Bundles 128 to 131 extract the eight accumulators into r24 to r31. Their
  four doubleword stores go on L1 in the first four bundles of the next pass,
  and after the loop for the last group. The first pass stores zeros into a
  32-byte scratch area ahead of the output.

Each output is a doubleword with the real part in bits 31:0 and the imaginary
part in bits 63:32, both sign-extended Q15. Packing the two halves into one
word would cost three more ALU pairs per output.

The body therefore sustains 512 useful MACs in 132 cycles, or 3.88 per cycle.
The bundles hold four to six syllables, 4.17 on average (200 bits) against
256 bits of fetch.

========================  ===========  =====================================
Region                    Address      Size
========================  ===========  =====================================
coefficients              0x20040      128 bytes
zero history              0x20100      128 bytes
samples                   0x20180      4 bytes per sample, then 32 bytes
                                       of padding read by the last pass
output scratch            0x24400      32 bytes
output                    0x24420      8 bytes per sample
========================  ===========  =====================================

The regions are contiguous and no array is arranged by bank. Sample loads
sweep all eight banks, and output stores drain from the store buffer into the
bank their address selects, so loads meet store-buffer drains and the
scrubber as they come. Loads win against a store buffer that need not drain,
so the FIR alone loses no cycle to bank conflicts. With DMA traffic on the
AXI slave (which wins after 8 lost cycles) the stalls become visible.

Auto-regression filter
----------------------

This is the auto-regression filter (ARF) benchmark of *Reduced Triple Modular
Redundancy for Built-In Self-Repair in VLIW Processors*, section 4 (Figure 6):
16 multiplications and 12 additions per pass. The edges of the published
graph cannot be read from the text of the paper, so we use the common form
of this benchmark, whose critical path is eight operations long (multiply,
add, add, multiply, add, multiply, add, add). The 28 operations are numbered
as in that form.

Every register carries two independent channels in its 16-bit lanes.
Multiplications are MUL2Q (Q15, rounded and saturated) and additions are
ADDS2 (saturating). The gains G1, G2, GG1 and GG2 stay in r40 to r43. Inputs
i1 to i4 are read from a 16-byte record per pass. The filter is recursive:
i5 and i6 are o3 and o4 of the previous pass, starting from a state pair in
memory. Each pass stores o1 to o4 as a 16-byte record, and the first pass
stores the initial state in the 8 bytes before the output.

The paper lets the two copies of an operation run in different cycles, as
long as both finish before any consumer reads the result. Its text does not
list which operations it splits. We split only where it costs nothing: a split
original writes the TRF only, so its consumers wait for the duplicate, and
splitting an operation on the critical path would lengthen the pass. With
multiplications at latency 3 the critical path allows a pass of 17 bundles.

A split duplicate on a marked operator writes its destination only at W
(:doc:`pairs`, Marked operators), which makes its latency 5. Every split
duplicate is therefore placed at least five bundles ahead of its first
consumer, so a marked operator costs no cycles. An earlier schedule split op10
over t12 and t13 with its consumer at t16. With the A3 ALU marked it took 920
cycles instead of 824, and op10 is now a same-bundle pair.

======  ===========================================  ==============
Bundle  Operations (pairs on A0/A1 and A2/A3)        Split halves
======  ===========================================  ==============
t0      op5, op6
t1      op7, op8
t2      op1, op2
t3      op11, op3
t4      op12, op13
t5      op14, op16
t6      op15, op18
t7      op17                                         op4 original
t8                                                   op4 duplicate,
                                                     op9 original
t9      op19                                         op9 duplicate
t10     op20, op22
t11     op21, op24
t12     op23
t13     op10
t14     op25
t15     op26, op27
t16     op28
======  ===========================================  ==============

The split pairs use TRF entries 1 (op4) and 2 (op9). Loads of the next
record and the stores of o1 to o4 share the load-store slots of the same
bundles, so a pass takes 17 cycles.

Radix-4 FFT stage
-----------------

The program computes the first decimation-in-frequency stage of an N-point
FFT on packed complex Q15 data: N/4 butterflies over x[n], x[n + N/4],
x[n + N/2] and x[n + 3N/4], each output multiplied by its twiddle factor.
The quarter distances come from the parameter block into M1 to M3, and the
loads and stores use indexed addressing, so one program serves 64 and 256
points.

The inputs are scaled by 1/4 (SRA2), then combined with ADDS2 and SUBS2. The
rotations by -j and +j are folded into the twiddle table, which holds W1,
-jW1, W2, W3 and +jW3 per butterfly, so y1 and y3 are each the ADDS2 of two
CMULQ products and y2 is a single CMULQ. Twiddles are Q15 values of 32767
times the cosine and sine.

A butterfly takes 14 bundles. CMULQ keeps both lanes of its slot for two
cycles, so the five CMULQ pairs go into alternate bundles. Besides the
bit-exact check, ``kernels.py`` compares the output with the same stage in
floating point and requires a distance below 8 LSB. Truncation of the
scaled inputs alone accounts for up to 3 LSB per part.

fft3 is the same stage scheduled for three load-store slots. The next
butterfly's three twiddle loads share one bundle on three banks, and the
three stores of the remaining outputs share the last bundle. The four
quarters of one butterfly lie in one bank, so their loads keep to one a
bundle. fft3 is checked against the same expected output as fft, and
its cycle count has not yet been recorded. The generator variants
(make vote-marked-gen) must run in the cycle count of their base test.

Results
-------

These are runs of the top-level testbench, where the testbench also compared
the commit trace and the whole DTCM with the reference model. The dump that
``kernels.py`` checks is the DTCM as read back through the AXI slave.

=========  =========  =========  ============  ===============  =========
Test       Bundles    Cycles     Useful MACs   Bank stall       Checks
                                 per cycle     cycles
=========  =========  =========  ============  ===============  =========
fir        135,197    135,179    3.878         0                pass
fir_short  2,141      2,123      3.859         0                pass
arf        831        824                                       pass
fft        244        232                                       pass
fft256     916        904                                       pass
=========  =========  =========  ============  ===============  =========

The FIR exceeds its target of 3.5 useful MACs per cycle. The 11 cycles
above 1,024 passes of 132 bundles are the LOOP restart and the stores of
the last group. With DMA traffic on the AXI slave (random bursts of one to
eight beats into a separate 32 KiB region at 0x38000, no delay between bursts)
the FIR loses 435 cycles to bank conflicts and reaches 3.866 useful MACs per
cycle.

Every marked variant produced the expected output in exactly the cycle count
of its base test. For arf_alu2 and arf_alu3 the testbench also held the
marked ALU's result bus at zero for the whole run.

==============  =========  ===================================
Test            Cycles     Marked operator, forced result
==============  =========  ===================================
fir_short_mac1  2,123      A1 MAC, none
arf_alu2        824        A2 ALU, stuck at zero
arf_alu3        824        A3 ALU, stuck at zero
arf_mac3        824        A3 MAC, none
fft_mac0        232        A0 MAC, none
==============  =========  ===================================

fir_short, arf and fft also pass from a random initial state of nd_top with
testbench seeds 1 to 3. The full FIR passes from a random initial state with
seed 3.

The fault campaign and the recovery sweep on these kernels are described in
:doc:`testplan` (Fault campaign and recovery sweep).

FIR under DMA streams
---------------------

In a payload the FIR shares the DTCM with the system DMA, which brings the
next block of samples in and takes the previous block of outputs out while
the kernel runs. fir_traffic runs the 4,096-sample FIR with that traffic on
the AXI slave, at the rate of one beam of 10 Msample/s at 320 MHz: one
complex Q15 sample in and one output out every 32 cycles. fir_dma_full runs
the same kernel with the DMA at the slave's full rate. The testbench
(dv/tb/tb_stream.sv) issues the streams as a DMA would, in INCR bursts:

============  ======  =========================  =====  ==============
Test          Stream  Region                     Burst  Period
============  ======  =========================  =====  ==============
fir_traffic   in      0x30000, 16 KiB ring       16     1,024 cycles
fir_traffic   out     0x34000, 32 KiB ring       16     512 cycles
fir_dma_full  in      0x20800, 14 KiB ring       256    back to back
fir_dma_full  out     0x34000, 32 KiB ring       256    back to back
============  ======  =========================  =====  ==============

An output takes a doubleword in the kernel's layout, so the out stream of
fir_traffic moves twice the bytes of its in stream. Every written beat goes
to the model, every read beat is compared with it, and a paced burst that
starts later than its slot fails the run. The scrubber runs at its reset
rate, as in every run.

The bank of a doubleword is address bits 5:3, so every stream walks all
eight banks, one bank per beat, and meets the kernel's loads and stores in
whichever bank they use. In fir_dma_full the in stream writes the kernel's
own input samples back over the part of its input buffer from 0x20800 to
0x23FFF (+STREAM_KEEP), so the DMA writes the very rows that the FIR is
reading and the output check still holds. Its bursts are the longest that
AXI allows (256 beats), the read and the write channel run side by side
(+STREAM_SPLIT), and the DMA model's random delays are off (+DMA_DELAY=0).

Bank monitor
~~~~~~~~~~~~

dv/tb/tb_bank_monitor.sv is bound into nd_dtcm in every top-level run. It
only reads the arbiter's requests and grants, and from fetch enable to the
end of the run it counts the following, which it prints at the end of the
simulation:

=================  ========================================================
Count              Cycles counted
=================  ========================================================
L0/L1              both loads want one bank at different rows
core/DMA           a load or the store buffer wants the bank of a DMA
                   request that is not waiting on a buffered store
core/scrubber      a load or the store buffer wants the scrubber's bank
DMA/scrubber       the DMA and the scrubber want one bank
debug              the debug port and any other requester want one bank
DMA wait           a DMA request that is not waiting on a buffered store
                   is not granted
scrubber wait      the scrubber requests and is not granted
=================  ========================================================

A cycle in which three requesters want one bank counts once for each pair.
The longest wait is the longest run of such cycles in a row, which for the
DMA is what make formal-tcm bounds. A DMA request that loses more than 9
cycles in a row fails the run with an error, in every top-level test.
The proof assumes that the DMA holds a request and its fields until the
grant, so the monitor also counts DMA requests whose address or direction
changed while they waited. kernels.py reads the counts from the run log
(``check --banks LOG``) and fails a run whose log lacks them.

Results
~~~~~~~

make kernel-fir-traffic and make kernel-fir-dma-full run fir and the
traffic test under Verilator, split the cycles that the traffic test takes
above fir into bank-conflict stall (BANKSTALL) and other stalls, and report
the monitor's counts. The counting window is 135,242 cycles in both runs.

=========================================  ==============  ================
Figure                                     fir_traffic     fir_dma_full
=========================================  ==============  ================
Cycles (fir: 135,179)                      135,179         135,179
Useful MACs per cycle (target 3.5)         3.878           3.878
Core stall cycles, bank and other          0 and 0         0 and 0
DMA beats (per cycle)                      6,368 (0.047)   131,141 (0.970)
L0/L1 conflicts                            0               0
core/DMA conflicts (loads, store buffer)   162 (148, 14)   3,331 (2,818,
                                                           513)
core/scrubber conflicts (loads, store      836 (537, 299)  901 (645, 256)
buffer)
DMA/scrubber conflicts                     436             1,147
debug conflicts                            0               0
DMA wait, total and longest (cycles)       148 and 1       2,818 and 1
DMA cycles on a buffered store             0               0
scrubber wait, total and longest (cycles)  1,263 and 2     2,048 and 2
=========================================  ==============  ================

The same two runs on the project simulator (TRAFFIC_SIM=project) gave the
same cycle counts and MAC rate and no stall. Their counts differ a little
because the DMA model draws its delays from the simulator's random numbers:
fir_traffic had 6,367 DMA beats, 154 core/DMA conflicts (132 of them with
loads), 853 core/scrubber and 421 DMA/scrubber conflicts and a DMA wait of
132 cycles, longest 1, with the scrubber's wait unchanged. fir_dma_full,
whose DMA model has no delays, gave exactly the counts of the Verilator
run.

Bank conflicts are live in both runs, and they cost the kernel nothing. A
load goes before the DMA and the DMA before a store buffer that need not
drain (:doc:`memory`, Bank arbitration), so every cycle that the DMA waits
is a cycle in which a load has its bank (the DMA wait equals the load/DMA
count in both runs), and the store buffer gives way to the DMA. The FIR's loop loads 18 times in 132 bundles, all on L0,
so the DMA never lost more than one cycle in a row, far from the 8 after
which it goes first and the 9 that make formal-tcm proves. The two load
slots never met in one bank, because L1 only stores in the loop and the
paired loads before it read neighbouring doublewords. The scrubber, which
yields to everyone, waited at most 2 cycles. No DMA request changed while
it waited, in these runs or in any run of make verilator-tests.

At full rate the DMA port was busy in 97% of the cycles. The slave gives
the DTCM one beat per cycle, which the two channels share. The DMA model
starts a burst only when the previous one on its channel is over (the B
response or the last R beat). The two channels take turns at the port and
carried exactly 256 bursts each, so they run in step and are between
bursts at about the same time, for a few cycles every 256 beats.
Overlapping bursts would close that gap, and the model does not issue
them.

The paced run took its longest bursts in 58 cycles for a write and 111 for
a read with the DMA model's delays of up to three cycles a beat, and none
started late.
