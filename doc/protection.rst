Memory protection
=================

nd_mpu checks every instruction fetch and every core load and store against
eight regions. Each region has a base, a limit, an enable bit and separate
read, write and execute permissions for user and supervisor mode. Regions
are programmed through supervisor CSRs.

The MPU as a whole is switched on by MPUCTL bit 0. While that bit is clear,
which it is after reset, every access is allowed in both modes and the
regions are ignored, so code written without the MPU runs unchanged. Software
normally programs the regions first and sets MPUCTL last.

Regions
-------

Addresses are compared in 32-byte granules. A region covers the addresses
from its base to its limit with bits 4:0 all ones, both included. A region
whose limit is below its base covers nothing.

With MPUCTL bit 0 set, the enabled region with the lowest number that
covers an address decides the permission, whether it grants or denies. An
address in no enabled region is allowed everything in supervisor mode and
nothing in user mode.

The mode is the mode of the bundle, which is always current because every
mode change restarts fetch. A write to a region CSR takes effect for the
bundles after the CSRW, for the same reason.

======  ======  =====================================================
Access  Needs   Checked
======  ======  =====================================================
fetch   X       every ITCM line that holds bytes of the bundle
load    R       the effective address of LD
store   W       the effective address of ST
======  ======  =====================================================

Because loads and stores are naturally aligned and at most 8 bytes long,
one access never spans two granules. PSET, PSETI and PGET make no memory
access and are not checked. The AXI slave (DMA) and debug accesses bypass
the MPU.

Violations
----------

A fetch without execute permission is a fetch access exception (cause
0x08) with the bundle PC in TVAL and EPC, as for a bundle that runs outside
the ITCM. A bundle that starts in an executable region and runs into a line
that is not executable takes the same exception with its own PC.

A load or store without permission is an access fault (cause 0x04) with
the effective address in TVAL and the bundle PC in EPC. It ranks with the
other access faults (see :doc:`traps`): a misaligned access or an ITCM data
address of the same syllable, found earlier, wins, and among L0, L1 and L2
the lowest slot gives TVAL. Nothing of the bundle commits. Its stores do not
enter the store buffer, its external access does not start, and a DTCM load
that was denied reports no uncorrectable-word machine check.

Implementation
--------------

Fetch looks up the execute permission of each ITCM line in F2, from the
registered line address, and keeps the result with the line in the fetch
buffer and in the saved loop lines, next to the flag of a line outside the
ITCM. The aligner then marks a bundle that uses such a line.

Each load-store slot checks the address that its access uses (the AGU's,
or the checker's when the AGU is marked) in E2. The check is one stage
after the adder, so it adds nothing to the E1 paths. The result rides with
the syllable to C. A bundle with an unmarked generator mismatch drops it
with its other causes, and its replay checks the majority address.

CSRs
----

Region n (0 to 7) has three CSRs, and MPUCTL takes the fourth address of
region 0. The other addresses 0x083+4n (n from 1 to 7) are undefined. All
of them are supervisor only.

=========  ==========  ====  ===========================================
Address    Name        Mode  Contents
=========  ==========  ====  ===========================================
0x080+4n   MPUBASEn    RW    bits 31:5 first granule, bits 4:0 read zero
0x081+4n   MPULIMITn   RW    bits 31:5 last granule, bits 4:0 read zero
0x082+4n   MPUCFGn     RW    permissions and enable, see below
0x083      MPUCTL      RW    bit 0 MPU enable, other bits read zero
=========  ==========  ====  ===========================================

=====  ======================
Bit    MPUCFGn
=====  ======================
0      user read
1      user write
2      user execute
4      supervisor read
5      supervisor write
6      supervisor execute
7      region enable
=====  ======================

Bits 3 and 31:8 read zero. Every field resets to zero. In the proof build
only the low 8 bits of a CSR are written, so MPUCFGn is complete there but
base and limit reach only address bits 7:5.
