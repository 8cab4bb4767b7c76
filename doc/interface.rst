Interface
=========

nd_top is the whole block. It has one clock, clk_i, which also clocks the
AXI and APB ports, and one synchronous active-low reset, rst_ni. Every output
is driven from a flop or from a fixed combination of flops, rst_ni and the
handshake inputs of its own channel.

Ports
-----

==================  =====  =====  ==============  ============================
Port                Dir    Width  Reset           Meaning
==================  =====  =====  ==============  ============================
clk_i               in     1                      core clock, 320 MHz target
rst_ni              in     1                      synchronous reset, active
                                                  low
fetch_enable_i      in     1                      start fetching at DPC (0
                                                  after reset), only in the
                                                  reset state
core_halted_o       out    1      1               the core is halted (reset,
                                                  HALT, debug)
machine_check_o     out    1      0               a machine check was taken,
                                                  held until rst_ni or a core
                                                  soft reset
fault_event_o       out    1      0               one-cycle pulse per
                                                  fault-log record written by
                                                  a vote
irq_i               in     64                     level interrupt requests,
                                                  asynchronous, active high
m_axi_awid          out    4                      AXI4 master write address
m_axi_awaddr        out    32
m_axi_awlen         out    8
m_axi_awsize        out    3
m_axi_awburst       out    2
m_axi_awlock        out    1
m_axi_awcache       out    4
m_axi_awprot        out    3
m_axi_awvalid       out    1      0
m_axi_awready       in     1
m_axi_wdata         out    64                     AXI4 master write data
m_axi_wstrb         out    8
m_axi_wlast         out    1
m_axi_wvalid        out    1      0
m_axi_wready        in     1
m_axi_bid           in     4                      AXI4 master write response
m_axi_bresp         in     2
m_axi_bvalid        in     1
m_axi_bready        out    1      0
m_axi_arid          out    4                      AXI4 master read address
m_axi_araddr        out    32
m_axi_arlen         out    8
m_axi_arsize        out    3
m_axi_arburst       out    2
m_axi_arlock        out    1
m_axi_arcache       out    4
m_axi_arprot        out    3
m_axi_arvalid       out    1      0
m_axi_arready       in     1
m_axi_rid           in     4                      AXI4 master read data
m_axi_rdata         in     64
m_axi_rresp         in     2
m_axi_rlast         in     1
m_axi_rvalid        in     1
m_axi_rready        out    1      0
s_axi_awid          in     4                      AXI4 slave write address
s_axi_awaddr        in     32
s_axi_awlen         in     8
s_axi_awsize        in     3
s_axi_awburst       in     2
s_axi_awlock        in     1
s_axi_awcache       in     4
s_axi_awprot        in     3
s_axi_awvalid       in     1
s_axi_awready       out    1      0
s_axi_wdata         in     64                     AXI4 slave write data
s_axi_wstrb         in     8
s_axi_wlast         in     1
s_axi_wvalid        in     1
s_axi_wready        out    1      0
s_axi_bid           out    4                      AXI4 slave write response
s_axi_bresp         out    2
s_axi_bvalid        out    1      0
s_axi_bready        in     1
s_axi_arid          in     4                      AXI4 slave read address
s_axi_araddr        in     32
s_axi_arlen         in     8
s_axi_arsize        in     3
s_axi_arburst       in     2
s_axi_arlock        in     1
s_axi_arcache       in     4
s_axi_arprot        in     3
s_axi_arvalid       in     1
s_axi_arready       out    1      0
s_axi_rid           out    4                      AXI4 slave read data
s_axi_rdata         out    64
s_axi_rresp         out    2
s_axi_rlast         out    1
s_axi_rvalid        out    1      0
s_axi_rready        in     1
paddr               in     12                     APB3 address, byte address
psel                in     1
penable             in     1
pwrite              in     1
pwdata              in     32
prdata              out    32     0
pready              out    1      0
pslverr             out    1      0
==================  =====  =====  ==============  ============================

The Reset column gives the value of an output while rst_ni is low.
core_halted_o, machine_check_o, fault_event_o and prdata come from flops
and take it at the first rising edge at which rst_ni is low. The valid and
ready outputs, pready and pslverr are gated by rst_ni and take it at once.
The master's fixed fields hold the values given below at all times. Its
address, size, protection, data and strobe outputs and the slave's ID,
data, response and last outputs carry no meaning while their valid is low,
and are not defined after power-up.

The AXI master issues single-beat transfers (awlen and arlen zero) with ID
zero, awsize and arsize from the access size, INCR burst type, awlock and
arlock zero, awcache and arcache 4'b0011 and awprot and arprot with bit 0
set in supervisor mode. It has at most one transfer outstanding.

Interrupt inputs
----------------

Each bit of irq_i is a level request that a device holds high until its
handler clears it. The bits may change at any time and are synchronized by
two flops (nd_sync), so a bit that changes close to a rising edge is seen
either at that edge or one edge later. A pulse shorter than a clock period
may be missed. The request is presented at C three cycles after the edge
that samples it, and the timing from there on is given in :doc:`traps`
(Interrupts). While rst_ni is low the synchronizers are cleared.

Memory map
----------

Core view:

===========================  ==================================
Range                        Contents
===========================  ==================================
0x0000_0000 to 0x0000_FFFF   ITCM, fetch only
0x0002_0000 to 0x0003_FFFF   DTCM
every other address          AXI master
===========================  ==================================

AXI slave view: the ITCM at offset 0x0_0000 and the DTCM at offset 0x2_0000.
Only address bits 17:0 are decoded, and addresses in 0x1_0000 to 0x1_FFFF
get DECERR.

Software takes these addresses, the CSR addresses and fields and the APB
offsets below from the C header include/naha_dsp.h, which ``make unit-header``
checks against the RTL.

Reset
-----

rst_ni resets the whole block, and takes effect at the first rising edge at
which it is low. While rst_ni is low, s_axi_awready, s_axi_wready,
s_axi_arready and pready are low, and every valid output is low. The TCM
contents are not changed by reset. After rst_ni rises the core is halted
in the reset state until fetch_enable_i is high or the debug unit resumes
it, and then fetches from DPC, which is ITCM address 0 unless the debug
unit wrote it. The AXI slave and the APB port accept requests from the
first cycle after rst_ni rises.

The core soft reset (DCTRL.SOFTRESET, see :doc:`debug`) resets the core
pipeline, its CSRs and architectural registers, the load-store pipelines
and the AXI master, and keeps the TCMs, the bank arbiters, the store
buffer, the scrubbers, the AXI slave, the fault state and the debug unit.
It takes effect only once the core is halted, the store buffer is empty and
the AXI master has no transfer outstanding, and lasts two cycles. The AXI
slave and the APB port accept transfers throughout. The AXI master, whose
logic is in reset, starts no transfer and keeps m_axi_bready and
m_axi_rready low in those two cycles, which is safe because nothing is
outstanding. Afterwards the core is in the reset state as after rst_ni.

The soft reset clears ECCCOUNT, while the memories go on correcting, so
the count that software reads afterwards is bounded rather than exact. Once
no correction has been made for some cycles, ECCCOUNT lies between N and
N + R:

- N is the number of corrections made after the soft reset ended: ITCM
  repairs, DTCM and pointer-file corrections and corrected register and
  accumulator words. Every one of them is counted.
- R is the number of ITCM repairs that had not been counted when the soft
  reset began, together with those made in its two cycles. The ITCM passes
  its repairs to the counter one per cycle through a queue that runs on
  rst_ni, so those still queued after the reset are counted then, and up to
  two that leave during the reset are lost. R is zero unless the ITCM made
  repairs in the last few cycles before the reset ended.

DTCM and pointer-file corrections made before the soft reset ended, its two
cycles included, are never counted, because their queue is cleared with the
core. The register files are cleared too, so they have nothing queued.

Requests on one resource
------------------------

A core store commits at C and enters the store buffer at W, in the next
cycle. A DMA access is a TCM request of the AXI slave, and a debug access a
TCMDATA transfer. Each is granted whole, so a word is never seen half
written. "Order is free" means that the reference model must accept either
outcome given.

==============================================  ==============================
Case                                            Outcome
==============================================  ==============================
two or three stores of one bundle to the same   the byte of the highest
byte                                            load-store slot is kept (L2
                                                over L1 over L0)
a load and a store of one bundle to the same    the load reads the old value
byte
load after a committed store that is still in   the load sees the store
the store buffer
core load and DMA write to the same word in     order is free: the load
the same cycle                                  returns either the old or
                                                the new word, never a mix
                                                of the two
core load and debug write to the same word in   order is free, as for a DMA
the same cycle                                  write
core load and debug read of the same word in    both return the stored word
the same cycle
DMA write to a word with a buffered core store  the buffered store drains
                                                first, the DMA write lands
                                                on top
DMA read of a word with a buffered core store   the buffered store drains
                                                first, the DMA read sees it
DMA write to a word in the cycle in which a     the DMA write waits for the
store to it enters the store buffer             entry to drain and lands on
                                                top
DMA read of a word in the cycle in which a      the DMA read waits for the
store to it enters the store buffer             entry to drain and sees the
                                                store
DMA write to a word in the cycle in which a     order is free: either write
store to it commits                             lands on top of the other,
                                                each whole
debug read or write of a word with a buffered   the store drains first, the
core store, or with a store that enters the     read sees it and the write
store buffer in the same cycle                  lands on top
debug write to a word in the cycle in which a   order is free, as for a DMA
store to it commits                             write
DMA or debug read of a word in the cycle in     order is free: the read
which a store to it commits, or earlier         returns either the old or
                                                the stored word, never a mix
narrow DMA write and a core byte store to the   each read-modify-write is
same word                                       atomic, both land
debug and DMA request the same DTCM bank in     the DMA goes first unless
the same cycle                                  debug has lost 8 cycles in a
                                                row and the DMA has not, with
                                                the waits of :doc:`memory`
                                                (Bank arbitration)
debug write and DMA write to the same word      order is free, each write
                                                lands whole
fetch and DMA on the ITCM in the same cycle     fetch wins, the DMA waits at
                                                most 8 cycles
fetch and a debug access on the ITCM in the     fetch wins, the debug access
same cycle                                      waits at most 9 cycles, 10
                                                behind an aged partial DMA
                                                write
DMA or debug write to ITCM code that is         order is free until a SYNC
already fetched                                 bundle commits after the
                                                write's response: fetch may
                                                run the old or the new code
                                                before it, and runs the new
                                                code after it
==============================================  ==============================

APB registers
-------------

The APB port reaches the debug unit (:doc:`debug`). Every register is 32
bits wide, paddr bits 1:0 are ignored, and a transfer takes its access
phase with pready high unless the table says otherwise. A transfer gets
pslverr, with no effect and prdata zero unless stated, when it:

- names an address that no table lists,
- writes a read-only register,
- reaches a register marked "halted" while core_halted_o is low or a soft
  reset is pending,
- writes RESUME or STEP while the core runs or a soft reset is pending, or
  sets more than one command bit of DCTRL,
- reads a TCM word with two bad bits, names the hole at 0x1_0000 to
  0x1_FFFF, writes GROUND while a ground command waits, or names an
  operator in GROUND that does not exist (a code of 22 or more, or an
  arithmetic slot or class that the build lacks),
- is an access phase without its setup phase in the cycle before, which
  happens when rst_ni rises during a transfer. pready is then high in the
  first access cycle, and the transfer has no effect.

Control and status:

=======  ========  ====  ===========  ========================================
Address  Name      Mode  Reset        Contents
=======  ========  ====  ===========  ========================================
0x000    DCTRL     RW    0x0000_0000  write: bit 0 HALT, bit 1 RESUME, bit 2
                                      STEP, bit 3 SOFTRESET, at most one set.
                                      Read: bit 0 halt request waiting, bit
                                      3 soft reset waiting
0x004    DSTATUS   RO    0x0000_0001  bit 0 halted (core_halted_o), bits 6:4
                                      halt reason, bits 11:8 breakpoints and
                                      13:12 watchpoints that matched the
                                      halted bundle (bits 13:4 are meaningful
                                      only while halted), bit 16
                                      machine_check_o, bit 17 ground command
                                      waiting, bit 18 soft reset pending
0x008    DPC       RW    0x0000_0000  halted: PC of the first bundle to run,
                                      bit 0 reads zero
=======  ========  ====  ===========  ========================================

DCTRL.HALT sets the halt request, which stays until the core halts. It has
no effect while the core is halted, except in the reset state and while a
soft reset is pending (see :doc:`debug`). DCTRL.SOFTRESET is accepted at
any time, and a second one while the first waits has no further effect.

Breakpoints and watchpoints:

==============  =======  ====  =====  ========================================
Address         Name     Mode  Reset  Contents
==============  =======  ====  =====  ========================================
0x040 + 4i      BPi      RW    0      bits 31:1 bundle PC bits 31:1, bit 0
                                      enable, i from 0 to 3
0x060 + 16j     WPADDRj  RW    0      watched byte address, j 0 or 1
0x064 + 16j     WPMASKj  RW    0      address bits that are compared
0x068 + 16j     WPCTRLj  RW    0      bit 0 loads, bit 1 stores
==============  =======  ====  =====  ========================================

TCM window, usable at any time:

=======  ========  ====  =====  ==============================================
Address  Name      Mode  Reset  Contents
=======  ========  ====  =====  ==============================================
0x100    TCMADDR   RW    0      bits 17:2 word address in the AXI slave view,
                                bits 1:0 read zero
0x104    TCMDATA   RW           the 32-bit word at TCMADDR, then TCMADDR + 4.
                                pready stays low until the TCM answers
=======  ========  ====  =====  ==============================================

Fault state, readable at any time:

==================  ==========  ====  ===========  ===========================
Address             Name        Mode  Reset        Contents
==================  ==========  ====  ===========  ===========================
0x200               FAULTVEC    RO    0            as CSR 0x020
0x204               FAULTPERM   RO    0            as CSR 0x021
0x208               FLOGSTAT    RO    0x0000_0f00  as CSR 0x02c, reading
                                                   clears nothing
0x210 + 4n          BUCKETn     RO    0            as CSR 0x028 + n
0x220 + 4l          LSBUCKETl   RO    0            as CSR 0x025 + l
0x240 + 16n + 4c    FAULTCOUNT  RO    0            as CSR 0x050 + 4n + c
0x280               GROUND      RW    0            write: bits 4:0 operator
                                                   (0 to 15 arithmetic 4n + c,
                                                   16 to 21 generator
                                                   16 + 2l + g), bit 8 set
                                                   retires, clear clears.
                                                   Read: bit 31 command
                                                   waiting, bits 8:0 the last
                                                   command
0x2c0 + 4k          GENCOUNTk   RO    0            as CSR 0x0a0 + k
0xd00 + 16r + 4j    FLOGr_8+j   RO    0            word 8 + j (j 0 to 2) of
                                                   fault-log record r, as
                                                   FLOGWORD(8 + j)
0xe00 + 32r + 4w    FLOGr_w     RO    0            word w (0 to 7) of
                                                   fault-log record r (0 to
                                                   15), as FLOGWORDw
==================  ==========  ====  ===========  ===========================

Core state, halted only (pready may stay low for a few cycles):

==================  ==========  ====  =====  =================================
Address             Name        Mode  Reset  Contents
==================  ==========  ====  =====  =================================
0x400 + 4i          Ri          RW    0      register i, 0 to 63
0x500 + 8a          ACCa_LO     RW    0      accumulator a bits 31:0
0x504 + 8a          ACCa_HI     RW    0      accumulator a bits 39:32 in bits
                                             7:0
0x580 + 32k + 4p    PTRk_p      RW    0      pointer-file register p (0 to 7)
                                             of kind k: 0 P, 1 M, 2 B, 3 L
0x800 + 4a          CSRa        RW    CSR    CSR at address a (0x000 to
                                             0x0ff), with the access rules of
                                             CSRW
==================  ==========  ====  =====  =================================

The Reset column gives the value read after rst_ni. A CSR reads its own
reset value, given in :doc:`traps` (Control and status registers). The core
soft reset returns DSTATUS bits 16 and 13:0, DPC, the registers,
accumulators and pointer file and the CSRs outside the fault state to these
values. It keeps the fault state (the fault window, VOTECFG, LEAKPERIOD and
FLOGSEL) and every other APB register. DSTATUS shows reason 2 (request)
instead of 0 when DCTRL.HALT was written while the soft reset was pending.

In the proof build only registers 0 to 7 exist, and the others get
pslverr. In the proof build ACCa_LO holds accumulator bits 7:0 and ACCa_HI
holds the guard bits 15:8 in its bits 7:0.

Requests meeting on one resource
--------------------------------

A vote of bundle k (see :doc:`pairs`) has three phases. It starts when k
reaches C with a mismatch, the third executions then run while C is held,
and after k commits the bundles younger than k issue again from the replay
buffer (the replay). The rows below name the phase in which a request
arrives. An interrupt is raised when its irq_i bit rises, and requested
while it is enabled, pending and presented at C. The TCM requests of the
debug unit are in the table above. The tables below hold for a vote whose
mismatches are all arithmetic. A vote with a generator mismatch replays k
itself, and its rows follow them.

Ground commands and FAULTVEC writes:

==============================================  ==============================
Case                                            Outcome
==============================================  ==============================
GROUND while the core is halted                 applied in the next cycle
GROUND while the core runs                      applied with the next bundle
                                                that commits outside a vote.
                                                Every younger bundle is
                                                fetched again and decoded
                                                with the new marks
GROUND and a FAULTVEC write in the same bundle  GROUND is applied on top
GROUND waiting when k reaches C, or written     k is voted first. The command
during the third executions of k                is applied with the first
                                                bundle that commits after k,
                                                in the replay or in a trap
                                                handler, or in the next cycle
                                                when the core halts after k
GROUND written during the replay after k        applied with the next bundle
                                                that commits. The rest of the
                                                replay is dropped and fetched
                                                again
GROUND naming an operator that the vote of k    the vote's mark and charge
marks                                           come first and the command
                                                lands on top of them, so a
                                                clear removes the mark and
                                                the bucket level and a retire
                                                makes the mark permanent. The
                                                fault count and the record of
                                                the vote stay
GROUND or a FAULTVEC write applied with a       k is fetched again and decoded
bundle older than k                             with the new marks, so it is
                                                voted only if a pair of it
                                                still has neither member
                                                marked and mismatches
FAULTVEC write in k                             the vote's marks are set
                                                during the third executions,
                                                and the write is applied on
                                                top of them when k commits
FAULTVEC write in a bundle younger than k       applied when that bundle
                                                commits in the replay, on top
                                                of the vote's marks
==============================================  ==============================

Interrupts:

==============================================  ==============================
Case                                            Outcome
==============================================  ==============================
interrupt requested when k reaches C            the vote goes first. The
                                                interrupt is taken at the
                                                boundary after k, with EPC
                                                the next PC of k, if it is
                                                still requested in the cycle
                                                in which k commits
interrupt raised during the third executions    as above, and a request
of k                                            withdrawn before k commits is
                                                not taken
interrupt requested during the replay after k   taken at the next bundle at
                                                C, with EPC its PC.
                                                The rest of the replay is
                                                dropped and fetched again
                                                after RTE
interrupt requested when the vote of k ends in  the machine check is taken
a machine check                                 and the interrupt stays
                                                pending
interrupt and DCTRL.HALT at the same bundle     the halt wins, the interrupt
                                                is taken after resume
interrupt and DCTRL.HALT at the boundary after  the halt wins with DPC the
a vote                                          next PC of k, the interrupt
                                                is taken after resume
interrupt and a breakpoint or watchpoint at     the core halts with reason
the same bundle                                 breakpoint or watchpoint. On
                                                resume the bundle takes the
                                                interrupt, and the match
                                                halts the core again when RTE
                                                returns to the bundle
interrupt requested at a STEP                   the stepped bundle takes it,
                                                and the core halts before the
                                                first handler bundle with DPC
                                                equal to TVEC
interrupt raised during a step                  order is free: either the
                                                stepped bundle commits, the
                                                core halts with reason step
                                                and the interrupt waits for
                                                the next STEP or RESUME, or
                                                the bundle takes it as above
interrupt raised while the core is halted       not taken while halted. Once
                                                requested, it is taken by the
                                                first bundle after RESUME or
                                                STEP
==============================================  ==============================

Debug halts, breakpoints and watchpoints:

==============================================  ==============================
Case                                            Outcome
==============================================  ==============================
DCTRL.HALT requested when k reaches C           the core halts before k with
                                                DPC k and nothing is voted. k
                                                runs again after resume, and
                                                is voted if it mismatches
DCTRL.HALT during the third executions of k     the core halts at the
                                                boundary after k with DPC the
                                                next PC of k, reason request
                                                and no hit bits
DCTRL.HALT during the replay after k            the core halts at the next
                                                replayed bundle at C, with
                                                DPC its PC. The rest of the
                                                replay is dropped
DCTRL.HALT when the vote of k ends in a         the machine check is entered
machine check                                   and the core halts before the
                                                first handler bundle, with
                                                DPC equal to TVEC and reason
                                                request
DCTRL.HALT and a breakpoint or watchpoint at    the reason is breakpoint or
the same bundle                                 watchpoint
breakpoint or watchpoint on k                   the core halts before k with
                                                DPC k and nothing is voted.
                                                On resume k ignores the match
                                                and is voted if it mismatches
breakpoint or watchpoint on a bundle younger    the core halts when the
than k                                          bundle reaches C in the
                                                replay, before it commits
STEP of k                                       k is voted and commits, and
                                                the core halts at the
                                                boundary after it with DPC
                                                the next PC of k and reason
                                                step
==============================================  ==============================

Generator votes, in which k has an access whose two generators differ
with neither marked, k does not commit and the replay starts at k (see
:doc:`pairs`, Generator votes):

==============================================  ==============================
Case                                            Outcome
==============================================  ==============================
interrupt requested when k reaches C            the votes go first. If the
                                                interrupt is still requested
                                                when they end, it is taken at
                                                the boundary before the
                                                replayed k with EPC the PC of
                                                k. The replay buffer is
                                                dropped and k is fetched
                                                again after RTE
interrupt raised during the generator votes     as above, and a request
of k                                            withdrawn before the votes end
                                                is not taken
interrupt requested during the replay from k    taken at the next bundle at
                                                C, k included, with EPC its
                                                PC
interrupt when a generator vote of k ends in    the machine check is taken
a machine check                                 and the interrupt stays
                                                pending
DCTRL.HALT or a breakpoint when k reaches C     the core halts before k with
                                                DPC k and nothing is voted
DCTRL.HALT during the generator votes of k      the core halts at the
                                                boundary before the replayed
                                                k, with DPC the PC of k,
                                                reason request and no hit
                                                bits. k is voted again after
                                                resume if it mismatches
watchpoint matched by k                         dropped with k's other
                                                causes. The replayed k
                                                halts the core only if its
                                                majority address matches
STEP of k                                       k is voted, replayed and
                                                commits, and the core halts
                                                after it with DPC the next PC
                                                of k and reason step
DCTRL.SOFTRESET during the generator votes of   the core halts at the
k                                               boundary before the replayed
                                                k and the reset follows. k is
                                                not committed
GROUND waiting when k reaches C, or written     k is voted first. The command
during the generator votes                      is applied with the first
                                                bundle that commits after the
                                                votes, which is the replayed
                                                k unless a trap comes first,
                                                or in the next cycle when the
                                                core halts before the
                                                replayed k
GROUND written during the replay from k         applied with the next bundle
                                                that commits, the replayed k
                                                included
GROUND naming a generator that the vote of k    the vote's mark and charge
marks                                           come first and the command
                                                lands on top of them. The
                                                fault count and the record
                                                of the vote stay
==============================================  ==============================

Soft reset and open transfers:

==============================================  ==============================
Case                                            Outcome
==============================================  ==============================
DCTRL.SOFTRESET with an AXI slave write burst   the burst completes, every
open (address taken, beats pending)             beat lands and the B response
                                                is sent
DCTRL.SOFTRESET with an AXI slave read burst    the burst completes, every
open                                            beat returns the TCM data
AXI slave request in a soft reset cycle         taken and served as in any
                                                other cycle
DCTRL.SOFTRESET with an AXI master load or      the reset waits for the
store outstanding                               response. The bundle commits
                                                (or takes its bus error), the
                                                core halts before the next
                                                bundle and the reset follows,
                                                so no transfer is abandoned.
                                                A response that never comes
                                                keeps the reset waiting until
                                                rst_ni
DCTRL.SOFTRESET with stores in the store        every buffered store drains
buffer                                          before the reset
first AXI master transfer after the soft reset  an ordinary transfer, no
                                                response is outstanding
APB transfer while a soft reset is pending      as at any time, except that
                                                halted-only registers, RESUME
                                                and STEP get pslverr
first APB transfer after the soft reset         every register answers.
                                                Halted-only registers are
                                                open from the cycle in which
                                                DSTATUS bit 18 reads zero,
                                                and hold their reset values
DCTRL.SOFTRESET during a vote                   the core halts at the
                                                boundary after k and the
                                                reset follows
DCTRL.HALT while a soft reset is pending        kept, so the core leaves the
                                                reset halted with reason
                                                request and fetch_enable_i
                                                does not start it
DCTRL.SOFTRESET while one is pending            no further effect
rst_ni while a soft reset is pending or runs    the block is reset and no
                                                soft reset remains pending
==============================================  ==============================

Verification hooks
------------------

The testbench reaches these points by hierarchical reference from nd_top.

- Every operator result is a net named result: u_core.g_aslot[n].u_aslot
  followed by u_alu.result, u_shifter.result, g_lane[l].u_mac_lane.result
  or, in slots 0 to 2, g_fma.u_fma.result. Beside the last,
  g_fma.u_fma.flags carries the FMA flags and is a net, so that one flag
  bit can be forced alone.
- Every address generator drives its 64-bit result {updated pointer,
  effective address} on a net named result, two per load-store slot l:
  u_mem.g_lslot[l].u_lsu.u_agu.result (the AGU, access l) and
  u_mem.g_lslot[l].u_lsu.u_chk.result (the checker, access l - 1 mod 3).
  A force on either reaches the access, the compare and any third
  generation made in that generator.
- The corrections are made where ECCCOUNT's sources start:
  u_fetch.u_itcm.fix_add (ITCM repairs of the cycle), u_mem.fix_count and
  u_mem.ptr_fix (DTCM and pointer-file corrections) and u_core.file_fix
  (a corrected register or accumulator word passed on). u_fetch.ecc_fix_o
  is the ITCM queue's output, and the count is
  u_core.u_commit.u_csr.ecc_count_q.
- Every nd_tmr_reg keeps its three copies as separate variables,
  <instance>.g_copy[i].copy_q for i from 0 to 2, so one copy can be forced
  on its own. The voted value is <instance>.q_o.
- The voting state sits under u_core.u_commit.u_vote. Per operator (slot n,
  class c) the instances are g_slot[n].g_class[c].u_bucket.u_mark (1 bit),
  .u_perm (1 bit), .u_level (8 bits) and .u_run (8 bits). The sequencer
  state is u_seq.u_state, the third slots, majority flags and machine-check
  code of the bundle being voted are u_pairs. VOTECFG, LEAKPERIOD and the
  leak counter are u_cfg, u_leak_period and u_leak_count. Generator k
  (2l + g) has the same four instances under u_gen.g_gen[k].u_bucket.
- fault_event_o is high for one cycle after each fault-log record is
  written, so it counts records.
- u_mem.sb_empty_o is low while the store buffer holds a store, and
  u_mem.dbg_wait_sb is high while a debug TCM request waits for a buffered
  store to its doubleword.
- soft_rst_n in nd_top is low in the two cycles of a core soft reset.
