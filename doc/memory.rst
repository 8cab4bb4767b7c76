Load-store unit and DTCM
========================

nd_mem holds the two load-store slots (nd_lsu, one per slot), the pointer
file (nd_ptrfile), the four-entry store buffer (nd_stbuf), the 128 KiB DTCM
(nd_dtcm with eight nd_dtcm_bank) and its scrubber (nd_scrub). It talks to
the core through nd_lsu_if, to the AXI slave (dma) and the debug unit
(dbg_tcm) through nd_tcm_if and to the AXI master through nd_ext_if. The
stage rules are those of :doc:`pipeline`, and the syllables are described
in :doc:`isa`.

Pipeline
--------

A load-store syllable goes through the stages below. Stage registers load
on the core's en_<stage>, and every decision that could act on a dead
bundle is qualified with the matching v_<stage>. The bundle in E1 moves on
exactly when en_e1 is high, whatever holds E1 (a lost bank, the copy
compare, a hold at C or an operand wait in the core). A load that got its
data while E1 is held keeps it in the slot until E1 moves.

=====  =================================================================
Stage  Work
=====  =================================================================
R      pointer-file reads for P, M, B and L of the syllable (or the PGET
       source), SECDED correction, forwarding from older bundles
E1     two address generators and their compare, alignment and window
       checks, store-buffer and in-flight store lookup, bank request
E2     DTCM macro read, MPU check of both address copies
E3     SECDED correction of the read word, byte alignment, sign or zero
       extension
E4     load and PGET data final in the E4 register (res_e4, rdy_e4)
C      external access, exceptions (exc_c), load data (res_c)
W      pointer-file write, store-buffer entry, trace (w_store, w_ptr)
=====  =================================================================

A DTCM load therefore has a load-use latency of 3. An external load is
done at C and has rdy_e4 low, so the core must keep its consumers away from
the E4 bypass and take the value from res_c once c_ext_pending has dropped.

Address generation
------------------

Each slot computes its effective address and its updated pointer in two
identical generators. The compare covers both, and a mismatch holds E1 for
one cycle (stall_e1) and evaluates again. A second mismatch for the same
syllable is a machine check with MCAUSE 7, and the syllable then makes no
access and no pointer write. Only LD and ST use the generators.

The two generator instances and their comparator (nd_agu_check) carry the
keep and keep_hierarchy attributes. Synthesis would otherwise be free to
flatten and merge the identical copies, which removes the check.

Pointer registers
-----------------

P0 to P7, M0 to M7, B0 to B7 and L0 to L7 are 32-bit registers with a
7-bit SECDED code each. They reset to zero. R reads them and corrects a
single-bit error on the fly, and a small scrubber rewrites one register per
cycle when it holds a single-bit error. An uncorrectable register that a
syllable actually uses is a machine check with MCAUSE 10.

The architectural registers change only at W. A younger syllable sees the
writes of older bundles still in flight: R forwards from the E2 to W stage
records (the youngest wins), and a write by the bundle that is in E1 while
the reader is in R is picked up from the E2 record in the reader's first E1
cycle. A post-increment stream on one pointer therefore runs one bundle per
cycle. Because the forwarding reads only live stage records, bundles that
the core discards (flush or voting) leave nothing behind.

L0 and L1 of one bundle never write the same pointer register, because
decode rejects such a bundle.

DTCM organisation
-----------------

The DTCM occupies 0x0002_0000 to 0x0003_FFFF in the core view and offsets
0x0_0000 to 0x1_FFFF of the nd_tcm_if port. For a DTCM offset A:

=========  ===============================================================
Field      Meaning
=========  ===============================================================
A[2]       half: 0 for bytes 0 to 3 of the doubleword, 1 for bytes 4 to 7
A[5:3]     bank
A[16:6]    row inside the bank's macros
=========  ===============================================================

Each bank holds two 2048 x 39 macros, one per half. A macro word is
{check[6:0], data[31:0]}: data bits 31:0 hold bytes 0 to 3 of the half in
little-endian order, check bits 5:0 are the Hamming bits of the library
encoder (nd_secded_enc) and check bit 6 is the overall parity. A 32 or
64-bit write needs no read, and a write of fewer bytes of a half is a
read-modify-write.

Bank arbitration
----------------

Every bank grants at most one requester per cycle, in this order:

#. the DMA once it has lost 8 cycles in a row,
#. the debug unit once it has lost 8 cycles in a row,
#. the store buffer when it must drain,
#. the loads, L0 and L1 taking turns when both want different rows (two
   loads of the same row share one read),
#. the DMA,
#. the store buffer,
#. the debug unit,
#. the scrubber.

The store buffer must drain when it is full, when the bundle at C needs
more entries than will be free, when its oldest entry has lost 8 cycles in
a row, or (from the next cycle on) when a load, a DMA or debug access or
an external access waits on it. We added the age rule because a steady DMA stream to
one bank would otherwise keep a buffered store there indefinitely, and with
it a halt or an external access that waits for an empty buffer.

A read-modify-write holds its bank for the read and the write cycle, and
the bank grants nothing in the write cycle. This covers partial
store-buffer drains, narrow DMA writes, scrubber corrections and the
write-back of corrected words.

A load that is held for any reason other than its bank (a partly covered
buffered store, an older store still between E2 and W, a hold at C) takes
back its request, so it cannot keep a bank from the store it waits for. A
load in a bundle that the core holds in E1 for its own reasons requests
until it is granted once and then stops.

The bound checker enforces these waits:

=======================================  =========================
Requester                                Longest wait (cycles)
=======================================  =========================
DMA, ready and not blocked by a store    10
debug, ready and not blocked by a store  11
store buffer, urgent                     4
load, requesting                         48
store buffer, not empty, no drain        16
=======================================  =========================

The DMA, debug and store-buffer bounds follow from the order above. An
aged debug request loses its bank only to an aged DMA request or to the
write cycle of a read-modify-write, so after its 8 lost cycles it can wait
for a locked cycle, one aged DMA grant and the locked cycle behind that
grant. The checker also asserts that an aged DMA request is granted unless
its bank is locked, and an aged debug request unless its bank is locked or
an aged DMA request wants it.

make formal-tcm proves these rules and one grant per bank on nd_dtcm alone,
with free requesters and free RAM data, by k-induction. It proves 9 cycles
for the DMA and 11 for debug, and its covers reach both, so the checker's
10 for the DMA has one cycle to spare. The proof assumes that reset comes
first and that the DMA and the debug unit hold a request and its fields
until the grant.

The load figure is a checker limit, not a proved worst
case. The longest waits seen in the unit tests are 9 cycles for the DMA,
10 for debug and 7 for a load.

Store buffer
------------

Committed DTCM stores enter the buffer at W. An entry is one doubleword
with byte strobes. The two stores of one bundle are combined first (L1 wins
a byte that both write), and a store to a doubleword that already has an
entry is merged into it. The oldest entry may be draining, so a store to
its doubleword takes a new entry instead. Entries drain in
order, one at a time, when their bank is granted. If the bundle at C would
need more entries than are free after the W bundle has entered, C is held
(stall_c). W never finds the buffer full.

A DTCM load in E1 checks the buffer and the older stores in E2 to W:

- No overlap: the load reads its bank.
- All of its bytes in exactly one buffer entry: the data come from that
  entry and no bank is needed.
- Any other overlap with the buffer, or any overlap with an older store in
  E2 to W: the load waits in E1 until the store has drained.

A load in the same bundle as a store to the same bytes reads the old value.

A DMA or debug access to a doubleword that has a buffer entry, or that a
store at W is entering, waits until the entry has drained. An external
access waits until the buffer is empty and no store is at W. sb_empty
reports an empty buffer.

ECC
---

- A single-bit error under a load, a DMA read or a debug read is corrected
  in the read path. The address is handed to the scrubber, which re-reads
  the word in a locked read-modify-write and writes the corrected word
  back.
- The scrubber walks every doubleword in free bank cycles and corrects
  single-bit errors in the same locked way, so a newer store is never
  overwritten. It keeps one reported address and drops further reports
  until it has taken that one. The walk finds the dropped ones later.
- With no other bank traffic the walk reads one doubleword every two
  cycles (read, then check) and spends two more cycles on each correction,
  so one pass over the 16,384 doublewords takes 32,768 cycles plus two per
  corrected word.
- Every corrected half that is written back, and every pointer register the
  pointer scrubber rewrites, gives one pulse on ecc_fix_o (one per cycle,
  queued when several happen at once).
- A double-bit error in a half that a load uses is a machine check with
  MCAUSE 6 on that syllable. The other half is not checked for that load.
- A DMA read with a double-bit error in either half answers with rsp_err.
  A debug read answers with rsp_err only for a bad half that it strobes,
  or for either half when it strobes none, so a bad word does not fail a
  read of the other word of its doubleword.
- A store-buffer drain or a narrow DMA write that must merge into a half
  with a double-bit error writes nothing at all, so the doubleword stays
  detectably bad. For the store buffer, store_ecc_err pulses and the core
  raises the imprecise machine check (MCAUSE 8). A DMA or debug write
  answers with rsp_err. A full write of a half replaces it and removes the
  error.

External accesses
-----------------

An address outside the DTCM and the ITCM goes to nd_ext_if as one transfer
when the bundle is at C, c_ext_go is high, the store buffer is empty, no
store is at W and store_ecc_err is low. c_ext_issued is high for the one
cycle in which nd_mem commits to the transfer, the cycle before ext.req
rises. From then on the transfer is completed even if the bundle
is flushed. C is held (stall_c, c_ext_pending) until the response. A
response with rsp_err is a bus-error exception (cause 5, TVAL the address).
When both slots of a bundle address external memory, the bundle raises the
access exception and nothing is issued. A load or store to the ITCM window
raises the access exception, and a misaligned access the misaligned
exception, both with TVAL set to the address.

DMA and debug ports
-------------------

A port grants in the cycle of the request when the bank is free and the
doubleword is not buffered. Every grant is answered exactly two cycles
later, so responses come in grant order. Narrow writes hold the bank for a
read-modify-write. Addresses use offset bits 16:3 only. While rst_ni is low
a port grants nothing and gives no response, and it grants from the first
cycle after reset.

The debug port (dbg_tcm) has its own age counter and response pipeline, so
a DMA and a debug access to different banks can be granted in the same
cycle. The debug unit writes whole 32-bit halves, but the port treats any
strobe pattern as the DMA port does.

What software and the DMA see
-----------------------------

The outcomes of :doc:`interface` (Requests on one resource) hold, and in
particular:

- A load after a committed store sees the store, whether it is still
  buffered or not.
- A DMA or debug read or write of a doubleword with a buffered core store
  follows that store.
- A narrow DMA write and a core byte store to one word both land.
- An external access is issued only after every older DTCM store is in the
  array.

A reset with rst_ni drops the store buffer, so stores committed in the last
few cycles before it may be lost. The DTCM array keeps its contents.

Soft reset
----------

nd_mem has two resets. The DTCM banks, their arbiters, the store buffer
and the scrubber run on rst_ni. The load-store pipelines, the pointer file,
the external-access state and the correction count run on core_rst_ni,
which is also low during a soft reset. sb_empty_o is high while the store
buffer is empty.

A soft reset waits for a halted core with an empty store buffer and an idle
AXI master, so nothing of the core side is in flight when it starts. The
store buffer and the DMA and debug ports do not depend on the core side, so
a buffered store would still drain and a DMA or debug access runs on
through the reset. Corrections found in the reset cycles are not counted,
because ECCCOUNT is reset with the core.

Debug access and watchpoints
----------------------------

While the core is halted the debug unit reads and writes the pointer file
over dbg_ptr_req, dbg_ptr_we, dbg_ptr_idx (8 times the kind plus the
pointer) and dbg_ptr_wdata. The port answers in the cycle of the request
with the corrected word on dbg_ptr_rdata, or the raw data bits and
dbg_ptr_double for a word with two bad bits. For that cycle it takes the
scrubber's decoder and encoder, so the scrubber waits and nothing is
written back. A write stores fresh check bits.

watch_cfg carries the two watchpoints. Each slot compares the effective
address of a load or store with each watchpoint whose kind is enabled
(((address XOR addr) AND mask) = 0), carries the hits with the access and
returns them on c_watch for the bundle at C. The compare works on the E2
copy of the E1 address, because the adder outputs feed the bank requests
and the E1 hold.

Verification hooks
------------------

========================================================  ================
Path from nd_top                                          Contents
========================================================  ================
u_mem.u_dtcm.g_bank[b].u_bank.g_half[h].u_ram.mem_q[row]  DTCM macro word
                                                          (behavioural RAM
                                                          model only)
u_mem.g_lslot[s].u_lsu.g_agu[k].u_agu.result              64-bit AGU result
                                                          {updated pointer,
                                                          address}, slot s,
                                                          copy k
u_mem.u_ptrfile.regs_q[{kind, index}]                     pointer register
                                                          {check, data}
========================================================  ================

Forcing one copy's result for one cycle while its syllable is in E1 gives a
retry with no visible effect, and holding it gives the machine check.

Testbench
---------

dv/unit/dtcm drives nd_mem stage by stage as the core does, with DMA and
debug bus-functional models and an external device, and checks against a
memory and pointer model written from these notes and :doc:`isa`. The core
side inserts bubbles, holds E1 on its own in 5% of cycles and takes every
trap at C. Each directed case below ends with a comparison of the whole
DTCM array against the model, and the run prints ``N passed, M failed``.
The checker in rtl/lsu/nd_mem_checker.sv is bound through
dv/unit/dtcm/checkers.f.

- two halfword stores to one word in one bundle, and in consecutive
  bundles with a narrow DMA write in between
- post-increment, post-modify and circular streams across the wrap in both
  directions, a pointer written and used in the next bundle, PGET
- a 64-bit load partly covered by a buffered 32-bit store, and a fully
  covered load
- loads of stores still between E2 and W, at distances 1 to 6
- DMA reads and writes of doublewords whose store enters the buffer in the
  same cycle
- a full store buffer, two stores at W, loads and a DMA stream on one bank
- a buffered store under a steady DMA stream to its bank
- a single-bit error in a word that stores hit while it is corrected or
  scrubbed
- single and double errors under loads, DMA reads, a byte store and
  narrow and full DMA writes
- single-bit errors in idle words, one of them just behind the walk, which
  must all be corrected within one pass at the idle rate given under ECC
- a one-cycle flip and a stuck-at on an address-generator copy
- external accesses behind buffered stores, a bus error and two external
  syllables in one bundle
- misaligned and ITCM accesses
- six random watchpoint settings over random traffic, each committed access
  compared with the match worked out from the model's address
- debug reads and writes of all 32 pointer registers, a corrected and a
  double error, and random traffic on pointers written that way
- core_rst_ni for two cycles with read-modify-write stores in the buffer,
  a DMA stream on another bank and debug accesses on a third, each of
  which must be granted during the reset, after which the array must match
  the model and every pointer must read zero
- rst_ni for three cycles in mid-traffic and for one cycle under a DMA
  stream, with a DMA access in the first cycle after
- random traffic (3,000 bundles by default, +BUNDLES=N) with 30% DMA load,
  external accesses and single-bit upsets
- debug reads and writes of doublewords whose store enters the buffer in
  the same cycle, and a debug read of a buffered word while loads keep its
  bank busy (the buffer must be urgent from the next cycle)
- single and double errors under debug reads, a read of the good word next
  to a bad one, and narrow and whole-word debug writes onto a bad word
- debug and DMA streams, loads and stores on one bank, with every strobe
  pattern on the debug port, then a narrow DMA write and a debug read that
  start together behind a load stream, so both age and the DMA goes first
- a debug write in the first cycle after rst_ni
- the random traffic again with 30% debug load and any debug strobes

======================================================  ==================
Run                                                     Result
======================================================  ==================
``make unit-dtcm SEED=N``, N = 1 to 8                   20 passed, 0 failed
the same with +BUNDLES=20000, seeds 11 to 13            20 passed, 0 failed
Verilator build (``--binary --timing --assert``),       20 passed, 0 failed
seeds 1 to 5
both simulators with +define+ND_PROOF, one seed each    20 passed, 0 failed
``make unit-dtcm SEED=N``, N = 1 to 4, with the three   23 passed, 0 failed
cases added for watchpoints, debug pointer access and
the core reset
======================================================  ==================

The first four rows were run before the cases for watchpoints, debug
pointer access and the core reset were added, and have not been repeated
since.

Fourteen one-line faults put into copies of the RTL by hand were
all caught. A fifteenth, which only sends a reported address through the
scrubber's check read first, changes no result and was not caught. Seven
more in the debug port were all caught: no urgency from a waiting debug
access, no aged debug priority, aged debug ahead of an aged DMA, no wait
on a store at W, no wait on the buffer, errors of both halves on every
debug read and no scrubber report from a debug read. The longest debug
wait seen is 10 cycles (an aged DMA grant and its merge). The bound of 11
also needs a locked cycle just as debug ages, which these runs did not
reach.

Limits
------

- Timing at 3.125 ns is not closed for this unit. make synth-mem (nd_mem
  alone with syn/nd_mem.sdc and the RAM macros) left 16.9 ps of negative
  slack by ideal clocks with the debug port, and 71 ps on stall_e1 with the
  soft-reset split, the debug pointer port and the watchpoints added. The
  RTL before these changes missed by 31.3 ps in the same kind of run, and a
  trial without the watchpoint compare gave -71 ps on another path, so the
  differences lie within the run-to-run spread of synthesis rather than in
  the added logic. The path runs from the E1 pointer operands through a
  generator, its circular wrap and the copy compare to stall_e1. No layout
  has been run.
- A load of bytes that an older store still holds between E2 and W waits
  for the store to reach the buffer instead of taking its data from the
  pipeline.
