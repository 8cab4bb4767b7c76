AXI ports
=========

The block has two AXI4 ports, both clocked by clk_i with 64-bit data,
32-bit addresses and 4-bit IDs. nd_axi_slv lets the system DMA read and
write both TCMs. nd_axi_mst carries the core's loads and stores to
addresses outside the TCMs. Port names and widths are listed in the
interface notes.

Slave port
----------

Address decode
~~~~~~~~~~~~~~

Only address bits 17:0 are decoded, so the window repeats every 256 KiB.

=====================  ======================================
Bits 17:0              Target
=====================  ======================================
0x0_0000 to 0x0_FFFF   ITCM, offset = bits 15:0
0x1_0000 to 0x1_FFFF   nothing, the burst answers DECERR
0x2_0000 to 0x3_FFFF   DTCM, offset = bits 16:0
=====================  ======================================

A legal AXI burst never crosses a 4 KiB boundary and the windows are 64 KiB
aligned, so we decode once per burst from its start address.

Bursts
~~~~~~

We accept every legal AXI4 burst:

- INCR of 1 to 256 beats, including a start address that is not aligned to
  the transfer size
- WRAP of 2, 4, 8 or 16 beats
- FIXED of 1 to 16 beats
- transfer sizes of 1, 2, 4 and 8 bytes

Each beat becomes one 64-bit access to the TCM. Write strobes go to the TCM
as the master drives them, and a beat whose strobes are all low is still
sent. A read beat returns the whole 64-bit word, so lanes outside the
transfer carry the neighbouring bytes. An awsize or arsize above 3 is
illegal on this bus and is served as 8 bytes. AxLOCK, AxCACHE and AxPROT
are ignored. An exclusive access is served as a normal one and answers
OKAY, which tells the master that the exclusive sequence failed.

Ordering
~~~~~~~~

R beats leave in the order of their AR handshakes and B responses in the
order of their AW handshakes, whatever the ID. This is stricter than AXI
asks, and masters must not rely on it.

Reads and writes are not ordered against each other. A read of bytes that a
write still in progress is changing may see the old or the new value on each
beat. B is sent only after the TCM has answered every beat of the burst, so
a read issued after the B response sees the write.

Errors
~~~~~~

=============================  ==========================================
Case                           Response
=============================  ==========================================
burst in 0x1_0000 to 0x1_FFFF  every R beat DECERR with zero data, or one
                               B with DECERR. Write data is accepted and
                               dropped
TCM rsp_err on a read beat     SLVERR on that beat, data undefined, the
                               other beats are unaffected
TCM rsp_err on a write beat    SLVERR for the burst. The TCM suppresses
                               that word, and the other beats are written
=============================  ==========================================

Structure and throughput
~~~~~~~~~~~~~~~~~~~~~~~~

AW and AR each enter a two-entry queue, and W beats a four-entry queue, so
the ready signals come straight from flops. One write burst and one read
burst are active at a time, each issuing at most one beat per cycle. Each
TCM port takes one request per cycle. When the read and the write burst
want the same TCM, they take turns.

The TCMs answer each grant once, in grant order, after a latency that may
vary. Up to 8 grants per TCM wait for their answer. Read beats take a slot
in an 8-entry buffer when they issue, and the TCM answer fills it later, so
R stays in issue order even when the ITCM and DTCM answer at different
speeds. Each write burst takes one of 8 response slots from its start until
its B handshake.

A burst streams at one beat per cycle while the TCM grants every cycle, as
long as the TCM read latency is at most 6 cycles (a read slot is held for
the latency plus two cycles). A read from one TCM and a write to the other
stream side by side at full rate. The first TCM request of a read burst
goes out two cycles after its AR handshake.

Reset
~~~~~

While rst_ni is low, awready, wready, arready, bvalid, rvalid and the TCM
requests are low. Reset drops every burst in progress without a response.
Write beats that the TCM granted before reset have landed and the rest have
not, so the memory may hold part of an interrupted write burst. The TCM
contents are otherwise kept. AW, W and AR are accepted from the first cycle
after rst_ni rises.

The core soft reset does not reach this port, so DMA traffic continues
through it.

Master port
-----------

The master issues single-beat transfers and has at most one outstanding.

=====================  ====================================================
Field                  Value
=====================  ====================================================
AWID, ARID             0
AWLEN, ARLEN           0
AWSIZE, ARSIZE         access size (0 to 3)
AWBURST, ARBURST       INCR
AWLOCK, ARLOCK         0
AWCACHE, ARCACHE       4'b0011
AWPROT, ARPROT         bit 0 = supervisor_i when the request is taken, other
                       bits 0
WSTRB, WDATA           as given by the load-store unit, lane-aligned
WLAST                  1
=====================  ====================================================

The load-store unit holds ext.req until ext.ack, which is given in the same
cycle whenever no transfer is open. AW and W (or AR) are raised in the next
cycle, together, so a slave that waits for write data before taking the
address still makes progress. bready or rready is high while the response
is awaited. rsp_valid pulses for one cycle in the cycle after the B or R
handshake. It carries rsp_err for SLVERR and DECERR, and for a load the
rdata word unchanged. ext.idle is low from the cycle after ack until the
rsp_valid cycle, both included. idle_o is ext.idle with ext.req low as
well, so it is also low in the cycle in which a transfer is asked for. The
debug unit waits for idle_o before a soft reset.

BID, RID and RLAST are not checked.

While rst_ni is low, awvalid, wvalid, arvalid, bready and rready are low,
and an open transfer is abandoned. Because bready and rready stay low
afterwards, the interconnect must be reset together with the block, so that
no late response to the abandoned transfer is taken for the next one.

At the top the master's rst_ni is the core reset, which the soft reset also
pulls low. A soft reset starts only with idle_o high, so it abandons
nothing, and the interconnect needs no reset then.

Verification
------------

Protocol assertions sit in nd_axi_checker, which is bound to both ports.
It checks that valid stays high until ready and the payload is stable
while it waits, that every burst is legal, that wlast closes each write
burst, that B and R answer only outstanding requests, that rlast closes
each read burst per ID, that no valid is unknown after reset and that the
side under test is quiet during reset. nd_axi_fifo_checker is bound to
every queue and checks overflow and underflow.

Both testbenches keep their own reference and compare against it.

tb_axi drives nd_axi_slv from a master model with random valid and ready
delays on every channel, against two TCM models with random grant stalls,
a response latency of 1 to 8 cycles and a fixed set of words that answer
rsp_err. Expected addresses, lanes and responses follow the equations of
the AXI specification, and reads compare against a byte-wide reference
memory. Bursts that are in flight together never touch the same bytes
unless both are reads. The test runs:

- one 256-beat read from the ITCM and one 256-beat write to the DTCM side
  by side, with every grant given, and checks that each takes 256 cycles
  from first to last beat
- INCR bursts of every length from 1 to 256 beats at every size, WRAP
  bursts of 2, 4, 8 and 16 beats and FIXED bursts of 1 to 16 beats
- DECERR and SLVERR bursts in both directions
- 1,600 random bursts with mixed IDs, sizes, unaligned starts, aliased
  upper address bits and random strobes
- eight resets, each taken while a read and a write burst are both part
  way through, each followed by an AW, W and AR in the first cycle after
  reset. Bytes of interrupted writes are unknown to the reference until
  written again.
- four resets of exactly one clock edge, each taken while a write and a
  read burst are active in the slave and a TCM answer is still due. A
  write to each TCM follows. Every written byte must be found in the TCM
  model, and both ranges are read back after their B responses.

tb_axi_mst drives nd_axi_mst as the load-store unit would, against a
slave model with random ready and response delays and SLVERR and DECERR
regions. It checks every AW, W and AR field, that AW and W rise together,
the returned data and error, ext.idle and idle_o in every cycle, the
valid and ready outputs low in every reset cycle, and twelve resets with a
transfer open, each followed by a request in the first cycle after reset.

The two tops are tb_axi (file list dv/unit/axi/tb.f) and tb_axi_mst
(dv/unit/axi/tb_axi_mst.f). Each prints its result as a closing line of
passed and failed checks, and exits with an error if any check or assertion
failed. The test target of the Makefile runs both.

============  ======================  =======  ======
Testbench     Build                   Passed   Failed
============  ======================  =======  ======
tb_axi        simulator, seed 1       6218     0
tb_axi_mst    simulator, seed 1       9883     0
tb_axi_mst    simulator, seed 1,      14696    0
              with the idle_o and
              reset-output checks
============  ======================  =======  ======

Both testbenches also build and pass under Verilator with assertions on, in
the normal build and with ND_PROOF. The Verilator and ND_PROOF runs have
not been repeated since idle_o was added.

A trial synthesis of each port on its own, with ASAP7 RVT cells at the slow
corner, a 3.125 ns clock and 900 ps input and output delays, met timing:

============  ======  =====  ===========
Module        Cells   Flops  Area (um2)
============  ======  =====  ===========
nd_axi_slv    4463    1278   643
nd_axi_mst    630     179    86
============  ======  =====  ===========

Not covered:

- strobes outside the lanes of a narrow transfer, awsize above 3 and
  exclusive accesses, which the master model never drives
- reordering between IDs, which this slave never does, so the per-ID
  checks in nd_axi_checker have only seen in-order traffic
- formal proofs of the checker properties
- the soft reset, which is a top-level case
