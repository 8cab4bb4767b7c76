Interface
=========

nd_top is the whole block. It has one clock, clk_i, which also clocks the
AXI and APB ports, and one synchronous active-low reset, rst_ni. Every output
is driven from a flop or from a fixed combination of flops, rst_ni and the
handshake inputs of its own channel.

Ports
-----

==================  =====  =====  ==========================================
Port                Dir    Width  Meaning
==================  =====  =====  ==========================================
clk_i               in     1      core clock, 320 MHz target
rst_ni              in     1      synchronous reset, active low
fetch_enable_i      in     1      start fetching from ITCM address 0
core_halted_o       out    1      the core is halted (reset, HALT, debug)
machine_check_o     out    1      a machine check was taken, held until
                                  rst_ni
fault_event_o       out    1      one-cycle pulse per fault-log record
                                  written by a vote
irq_i               in     64     level interrupt requests, asynchronous
m_axi_aw*           out           AXI4 master write address: awid (4),
                                  awaddr (32), awlen (8), awsize (3),
                                  awburst (2), awlock, awcache (4),
                                  awprot (3), awvalid; awready in
m_axi_w*            out           wdata (64), wstrb (8), wlast, wvalid;
                                  wready in
m_axi_b*            in            bid (4), bresp (2), bvalid; bready out
m_axi_ar*           out           arid, araddr, arlen, arsize, arburst,
                                  arlock, arcache, arprot, arvalid;
                                  arready in
m_axi_r*            in            rid, rdata (64), rresp, rlast, rvalid;
                                  rready out
s_axi_*             mixed         AXI4 slave with the same channels and
                                  widths, directions reversed
paddr               in     12     APB3 address, byte address
psel                in     1
penable             in     1
pwrite              in     1
pwdata              in     32
prdata              out    32
pready              out    1
pslverr             out    1
==================  =====  =====  ==========================================

The AXI master issues single-beat transfers (awlen and arlen zero) with ID
zero, awsize and arsize from the access size, INCR burst type, awlock and
arlock zero, awcache and arcache 4'b0011 and awprot and arprot with bit 0
set in supervisor mode. It has at most one transfer outstanding.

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

Reset
-----

rst_ni resets the whole block, and takes effect at the first rising edge at
which it is low. While rst_ni is low, s_axi_awready, s_axi_wready,
s_axi_arready and pready are low, and every valid output is low. The TCM
contents are not changed by reset. After rst_ni rises the core is halted
until fetch_enable_i is high, then fetches from ITCM address 0. The AXI
slave accepts requests from the first cycle after rst_ni rises.

Requests on one resource
------------------------

==============================================  ==============================
Case                                            Outcome
==============================================  ==============================
two stores of one bundle to the same byte       L1's byte is kept
load and store of one bundle to the same byte   the load reads the old value
load after a committed store that is still in   the load sees the store
the store buffer
DMA write to a word with a buffered core store  the buffered store drains
                                                first, the DMA write lands
                                                on top
DMA read of a word with a buffered core store   the buffered store drains
                                                first, the DMA read sees it
core load and DMA write to the same word in     order is free: the load
the same cycle                                  returns either the old or
                                                the new word, never a mix
                                                of the two
fetch and DMA on the ITCM in the same cycle     fetch wins, the DMA waits at
                                                most 8 cycles
DMA write to ITCM code that is already fetched  fetch sees the new code only
                                                after a SYNC bundle
narrow DMA write and a core byte store to the   each read-modify-write is
same word                                       atomic, both land
==============================================  ==============================

APB registers
-------------

The debug unit is not built yet. Until it is, every APB transfer completes
in its access phase with pready high, prdata zero and pslverr high.

Verification hooks
------------------

The testbench reaches these points by hierarchical reference from nd_top.

- Every operator result is a net named result: u_core.g_aslot[n].u_aslot
  followed by u_alu.result, u_shifter.result or g_lane[l].u_mac_lane.result.
- Every nd_tmr_reg keeps its three copies as separate variables,
  <instance>.g_copy[i].copy_q for i from 0 to 2, so one copy can be forced
  on its own. The voted value is <instance>.q_o.
- The voting state sits under u_core.u_commit.u_vote. Per operator (slot n,
  class c) the instances are g_slot[n].g_class[c].u_bucket.u_mark (1 bit),
  .u_perm (1 bit), .u_level (8 bits) and .u_run (8 bits). The sequencer
  state is u_seq.u_state, the third slots, majority flags and machine-check
  code of the bundle being voted are u_pairs. VOTECFG, LEAKPERIOD and the
  leak counter are u_cfg, u_leak_period and u_leak_count.
- fault_event_o is high for one cycle after each fault-log record is
  written, so it counts records.
