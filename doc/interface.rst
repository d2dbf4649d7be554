=====================================
wisent-mbist interface specification
=====================================

wisent-mbist tests up to 64 SRAM and ROM macros that sit outside the block, and
repairs the SRAMs that carry spares. The macros are grouped into clusters of one
shape each. Every cluster has its own March controller, its own broadcast spine
and collars, and its own IEEE 1500 wrapper. Software reaches the block through
APB4 or through the register-access data register of any wrapper, and a tester
reaches it through the IEEE 1149.1 TAP or through each cluster's wrapper serial
port (WSP). A Full build can also test idle memories while the chip runs, leaving
their contents unchanged (`In-field test`_).

The ports and registers below are those of the Full variant (top module
``wm_mbist_full``). The Lean variant (``wm_mbist_lean``) differs from it as given
in `Lean variant`_. You can build a testbench and a reference model from this
specification alone. Where it departs from the plan of record (*wisent-mbist
architecture*), the reason is given in place.

.. contents::
   :local:
   :depth: 1

Build parameters
================

The cluster list is given by packed Verilog-2005 parameter vectors of the top
module. Cluster ``c`` occupies field ``c`` of each vector.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - parameter
     - width
     - meaning
   * - ``NUM_CLUSTERS``
     - integer
     - number of clusters, 1 to 4
   * - ``CL_SHAPE``
     - 2 x 4
     - shape code of each cluster (table below)
   * - ``CL_MEMS``
     - 5 x 4
     - memories in each cluster, 1 to 16
   * - ``CL_STAGES``
     - 32 x 4
     - spine depth of each memory of the cluster, two bits per memory holding
       the number of register stages minus one (1 to 4 stages)
   * - ``IDCODE``
     - 32
     - value of the TAP IDCODE register
   * - ``ROM_SIGNATURE``
     - 32 x 64
     - expected signature of each memory, field ``k`` (bits ``32k+31:32k``)
       for global memory ``k``, used only by R32 memories, default 0
   * - ``INFIELD``
     - integer
     - 1 builds the in-field test (`In-field test`_), 0 leaves it out, default
       0. Full only

Memories carry a global index in cluster order, with cluster 0's memories first
in their order inside the cluster. The global index is 6 bits wide and is the
index used by weights, results, selection masks, fuse records and
``ROM_SIGNATURE``. A build must have at least one memory of each SRAM shape (S72,
T128 and S32), because the top sizes those port groups by their memory counts.
A build can have no ROM. The R32 port group is sized by ``max(NR32, 1)``, so a
build without a ROM keeps one unused field of it, whose outputs are 0 and whose
inputs are ignored.

.. list-table:: Shipped builds
   :header-rows: 1

   * - build
     - clusters (shape x memories)
     - spine depths
   * - default
     - 0: S72 x 8, 1: S72 x 8, 2: T128 x 16, 3: S32 x 16
     - memory ``i`` of a 16-memory cluster has ``i/4 + 1`` stages, memory ``i``
       of an 8-memory cluster has ``i/2 + 1`` stages
   * - reduced
     - 0: S72 x 1, 1: T128 x 1, 2: S32 x 1, 3: R32 x 1
     - 2, 4, 1 and 3 stages

The default build holds no ROM and no in-field test. The reduced build of the
Full variant sets ``INFIELD`` to 1. The ROM of the reduced build is global memory 3,
and the build's parameter files set field 3 of ``ROM_SIGNATURE`` to the signature
of the testbench's ROM image. For your own ROM you compute the field from the
ROM's contents (`ROM collar and signature`_).

Memory shapes
=============

.. list-table::
   :header-rows: 1

   * - code
     - name
     - words x bits
     - ports
     - address bits
     - physical rows
     - column mux
     - spare rows R
     - spare columns C
     - ECC
   * - 0
     - S72
     - 2048 x 72
     - one read/write
     - 11
     - 512
     - 4
     - 2
     - 2
     - SECDED 64+8 in the collar
   * - 1
     - T128
     - 512 x 128
     - one read, one write
     - 9
     - 256
     - 2
     - 1
     - 2
     - none
   * - 2
     - S32
     - 256 x 32
     - one read/write
     - 8
     - 64
     - 4
     - 0
     - 0
     - none
   * - 3
     - R32
     - 2048 x 32 ROM
     - one read
     - 11
     - 256
     - 8
     - 0
     - 0
     - none

Shape R32 is a ROM. It has no write port and no spares, and its controller runs
only the ROM read algorithm, which compresses every word into a signature.

The macros have a synchronous port. Inputs are sampled at the rising edge of
``clk``, and read data is valid during the following cycle. A macro's read data
output holds its last value for as long as the macro (or, for T128, its read
port) is not enabled. The bit-level readout relies on this hold.

Area
----

The standard-cell area of the Full default build must be at most 5% of the summed
area of 16 macros of each shape on ASAP7. The platform's 256 x 32 macro
(``fakeram7_256x32``) is used as it is. The other two shapes are scaled by bit
count from the platform macro of the same port type and depth class.

.. list-table::
   :header-rows: 1

   * - shape
     - platform macro
     - macro area, um2
     - shape area, um2
   * - S72
     - ``fakeram7_2048x39``
     - 3,387
     - 6,253
   * - T128
     - ``fakeregfile_128x64``
     - 281
     - 2,247
   * - S32
     - ``fakeram7_256x32``
     - 351.12
     - 351.12

The sum over 48 macros is 141,620 um2, so the area target is 7,081 um2. It is
judged on the flattened netlist of the complete Full default build, at the slow
corner with the platform's RVT cells, after OpenROAD's ``repair_design`` has
buffered it for fanout, slew and capacitance and ``repair_timing -hold`` has
buffered it for hold at both corners. Timing is read on that same netlist, so
one netlist carries both figures. The default build holds no ROM, so
the R32 shape takes no part in the target.

Scramble tables
---------------

The logical address ``a`` is the value on the macro's address port. It splits
into a row field ``r`` and a column-select field ``s``. The physical row ``pr``
follows from ``r``, with a twist on T128. Data bit ``i`` of a word with column
select ``s`` sits in physical column ``MUX*i + s`` when its class is 0, and in
column ``MUX*i + (MUX-1-s)`` when its class is 1 (mirrored bit-line pairs).

.. list-table::
   :header-rows: 1

   * - shape
     - column select ``s``
     - row field ``r``
     - physical row ``pr``
     - class-1 data bits (class mask)
   * - S72
     - ``{a[0], a[1]}``
     - ``a[10:2]``
     - ``r``
     - odd bits, ``72'hAA_AAAA_AAAA_AAAA_AAAA``
   * - T128
     - ``a[8]``
     - ``a[7:0]``
     - ``{r[7:1], r[0]^r[1]}``
     - bits with ``i[1] = 1``, ``128'hCCCC_..._CCCC``
   * - S32
     - ``a[1:0]``
     - ``a[7:2]``
     - ``r``
     - bits with ``i[2] = 1``, ``32'hF0F0_F0F0``
   * - R32
     - ``a[2:0]``
     - ``a[10:3]``
     - ``r``
     - none, ``32'h0000_0000``

So the physical column parity of data bit ``i`` is ``s[0] ^ class(i)`` on every
shape. Composing an address from its fields is the inverse of the table:
``a = {r, s[0], s[1]}`` on S72, ``a = {s, r}`` on T128 and ``a = {r, s}`` on S32
and R32.

Ports of the Full top
=====================

Clocks, resets and access
-------------------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - domain
     - reset value
     - description
   * - ``clk``
     - in
     - 1
     - 
     - 
     - memory, BIST and APB clock, 450 MHz
   * - ``rst_n``
     - in
     - 1
     - async
     - 
     - core reset, asserted asynchronously, released through a synchronizer
   * - ``func_rst_n``
     - out
     - 1
     - clk
     - 0
     - functional reset for the memories' users, released once power-on repair
       is complete
   * - ``tck``
     - in
     - 1
     - 
     - 
     - test clock, 50 MHz, also WRCK of every wrapper
   * - ``trst_n``
     - in
     - 1
     - async
     - 
     - TAP reset, also resets every wrapper
   * - ``tms``, ``tdi``
     - in
     - 1
     - tck
     - 
     - TAP inputs, sampled at the rising edge of ``tck``
   * - ``tdo``
     - out
     - 1
     - tck
     - 0
     - TAP output, changes at the falling edge of ``tck``
   * - ``tdo_en``
     - out
     - 1
     - tck
     - 0
     - high while the TAP is in Shift-IR or Shift-DR
   * - ``wsp_wrstn``
     - in
     - NC
     - async
     - 
     - WRSTN of each cluster's wrapper, active low
   * - ``wsp_selectwir``, ``wsp_shiftwr``, ``wsp_capturewr``, ``wsp_updatewr``,
       ``wsp_transferdr``, ``wsp_wsi``
     - in
     - NC each
     - tck
     - 
     - WSP controls and serial input of each cluster's wrapper
   * - ``wsp_wso``
     - out
     - NC
     - tck
     - 0
     - serial output of each cluster's wrapper
   * - ``paddr``
     - in
     - 12
     - clk
     - 
     - APB byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - clk
     - 
     - APB controls
   * - ``pwdata``
     - in
     - 32
     - clk
     - 
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - clk
     - 
     - APB write strobes, must be all ones
   * - ``pprot``
     - in
     - 3
     - clk
     - 
     - ignored
   * - ``prdata``
     - out
     - 32
     - clk
     - none
     - APB read data, valid with ``pready`` in a read, not reset
   * - ``pready``
     - out
     - 1
     - clk
     - 0
     - APB ready, low throughout ``rst_n``
   * - ``pslverr``
     - out
     - 1
     - clk
     - 0
     - APB error, valid with ``pready``
   * - ``irq``
     - out
     - 1
     - clk
     - 0
     - level interrupt
   * - ``test_active``
     - out
     - NM
     - clk
     - 0
     - per memory (global index), high while the memory is isolated for test
       or held by its wrapper

NC is ``NUM_CLUSTERS`` and NM the total number of memories.

eFuse macro
-----------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - reset value
     - description
   * - ``efuse_rd``
     - out
     - 1
     - 0
     - read request, one cycle
   * - ``efuse_addr``
     - out
     - 6
     - 0
     - word address of a read (64 words of 32 bits)
   * - ``efuse_rdata``
     - in
     - 32
     - 
     - read data, bit ``j`` of word ``w`` is fuse bit ``32*w + j``
   * - ``efuse_ready``
     - in
     - 1
     - 
     - one-cycle pulse with valid ``efuse_rdata``
   * - ``efuse_pgm``
     - out
     - 1
     - 0
     - program pulse for the bit in ``efuse_bit``
   * - ``efuse_bit``
     - out
     - 11
     - none
     - fuse bit address of a program pulse, stable around it (below)
   * - ``efuse_busy``
     - in
     - 1
     - 
     - high while the macro blows a bit or completes a read

All eFuse signals are in the ``clk`` domain. A read is requested by a one-cycle
``efuse_rd`` with ``efuse_addr`` while ``efuse_busy`` is low. The macro answers
with ``efuse_ready`` 1 to 16 cycles later (the testbench model takes 4). A bit is
programmed by holding ``efuse_pgm`` high with a stable ``efuse_bit`` for the
programmed pulse length, while ``efuse_busy`` is low at the start. ``efuse_busy``
rises in the first cycle of the pulse and falls 1 to 4 cycles after the pulse
ends. A blown bit reads as one and an intact bit as zero.

The programmed pulse length is 8 cycles. The fuse controller waits for
``efuse_busy`` to fall before the next read or pulse, and the testbench's model
checks that no blown bit is programmed again. ``efuse_pgm`` and ``efuse_rd`` are
gated with ``rst_n``, so they fall as soon as ``rst_n`` is asserted, without
waiting for a ``clk`` edge, and stay low throughout the reset.

``efuse_bit`` changes only at a ``clk`` edge that ends two cycles in which no
program pulse was under way, a pulse that ``rst_n`` cut counting as under way
for the whole cycle in which it fell. It is therefore stable for at least one
``clk`` cycle before a pulse, throughout the pulse, and for at least one full
``clk`` period after ``efuse_pgm`` falls, whatever ends the pulse, an ``rst_n``
assertion included. The macro can take the bit address at any time while
``efuse_pgm`` is high or as it falls. ``efuse_bit`` has no asynchronous reset.
While ``rst_n`` is asserted with ``clk`` running it becomes 0 within three
``clk`` edges.

In-field handshake ports
------------------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - reset value
     - description
   * - ``ift_req``
     - out
     - NIFT
     - 0
     - request for memory ``m`` in bit ``m`` (global index)
   * - ``ift_gnt``
     - in
     - NIFT
     - 
     - grant of memory ``m`` in bit ``m``

Both are in the ``clk`` domain. NIFT is NM when ``INFIELD`` is 1 and 1
otherwise. A build without in-field test keeps one bit of each, drives
``ift_req`` at 0 and ignores ``ift_gnt``. The handshake is given in
`Handshake`_.

Per-memory port groups
----------------------

Every shape has one port group, packed over the memories of that shape in
global index order. ``N72``, ``N128``, ``N32`` and ``NR32`` are the memory counts
per shape, and the R32 group has ``max(NR32, 1)`` fields. Field ``k`` of a port
of width ``N*w`` belongs to the shape's ``k``-th memory.
Functional ports (prefix ``f``) face the memory's user, macro ports (prefix
``m``) face the macro. Every port is in the ``clk`` domain.

.. list-table:: S72 (2048 x 72 with SECDED)
   :header-rows: 1

   * - port
     - dir
     - width per memory
     - description
   * - ``f72_me``, ``f72_we``
     - in
     - 1
     - functional enable and write enable
   * - ``f72_addr``
     - in
     - 11
     - functional address
   * - ``f72_wdata``
     - in
     - 64
     - functional write data, encoded to 72 bits by the collar
   * - ``f72_rdata``
     - out
     - 64
     - corrected read data, safe value 0
   * - ``f72_sec``, ``f72_ded``
     - out
     - 1
     - single error corrected, double error detected, safe value 0
   * - ``m72_me``, ``m72_cken``
     - out
     - 1
     - macro enable and enable of the macro's clock gate
   * - ``m72_we``
     - out
     - 1
     - macro write enable
   * - ``m72_addr``
     - out
     - 11
     - macro address
   * - ``m72_din``
     - out
     - 72
     - macro write data
   * - ``m72_dout``
     - in
     - 72
     - macro read data
   * - ``m72_rr_valid``
     - out
     - 2
     - row repair valid, one per spare row
   * - ``m72_rr_addr``
     - out
     - 2 x 9
     - physical row replaced by each spare row
   * - ``m72_cr_valid``
     - out
     - 2
     - column repair valid, one per spare column
   * - ``m72_cr_io``
     - out
     - 2 x 7
     - data bit (I/O) replaced by each spare column

.. list-table:: T128 (512 x 128, one read and one write port)
   :header-rows: 1

   * - port
     - dir
     - width per memory
     - description
   * - ``f128_re``, ``f128_raddr``
     - in
     - 1, 9
     - functional read enable and address
   * - ``f128_rdata``
     - out
     - 128
     - functional read data, safe value 0
   * - ``f128_we``, ``f128_waddr``, ``f128_wdata``
     - in
     - 1, 9, 128
     - functional write enable, address and data
   * - ``m128_re``, ``m128_rcken``, ``m128_raddr``
     - out
     - 1, 1, 9
     - read port enable, its clock-gate enable, read address
   * - ``m128_dout``
     - in
     - 128
     - read port data
   * - ``m128_we``, ``m128_wcken``, ``m128_waddr``, ``m128_din``
     - out
     - 1, 1, 9, 128
     - write port enable, its clock-gate enable, write address and data
   * - ``m128_rr_valid``, ``m128_rr_addr``
     - out
     - 1, 8
     - row repair
   * - ``m128_cr_valid``, ``m128_cr_io``
     - out
     - 2, 2 x 7
     - column repair

.. list-table:: S32 (256 x 32, no spares)
   :header-rows: 1

   * - port
     - dir
     - width per memory
     - description
   * - ``f32_me``, ``f32_we``, ``f32_addr``, ``f32_wdata``
     - in
     - 1, 1, 8, 32
     - functional request
   * - ``f32_rdata``
     - out
     - 32
     - functional read data, safe value 0
   * - ``m32_me``, ``m32_cken``, ``m32_we``, ``m32_addr``, ``m32_din``
     - out
     - 1, 1, 1, 8, 32
     - macro request
   * - ``m32_dout``
     - in
     - 32
     - macro read data

.. list-table:: R32 (2048 x 32 ROM, no spares)
   :header-rows: 1

   * - port
     - dir
     - width per memory
     - description
   * - ``fr32_me``
     - in
     - 1
     - functional read enable
   * - ``fr32_addr``
     - in
     - 11
     - functional address
   * - ``fr32_rdata``
     - out
     - 32
     - functional read data, safe value 0
   * - ``mr32_me``, ``mr32_cken``
     - out
     - 1
     - macro enable and enable of the macro's clock gate
   * - ``mr32_addr``
     - out
     - 11
     - macro address
   * - ``mr32_dout``
     - in
     - 32
     - macro read data

A ROM port has no write enable, no write data and no repair ports. In a build
without a ROM the one field of the R32 group drives 0 on ``fr32_rdata``,
``mr32_me``, ``mr32_cken`` and ``mr32_addr`` and ignores its inputs.

Outside test the collar passes every functional request to the macro port in
the same cycle and returns read data combinationally. ``m*_cken`` equals the
enable it belongs to. The S72 collar writes ``enc(f72_wdata)`` and returns the
decoded word. A T128 functional read and write of one address in one cycle reach
the macro unchanged, and the macro returns the old word (read before write).

The repair ports are driven by the memory's repair segment, as given in
`Repair segments and repair ports`_.

Collar isolation
----------------

A memory is isolated while its collar is enabled for a run (see `Spine op word`_),
while its cluster is held by its wrapper (WS_SAFE, WS_CLAMP or WS_INTEST in
effect, and on S72 one more cycle after WS_INTEST, see `INTEST register (S72
clusters)`_), while fuse programming or a REPAIR_SEL read accesses its repair
segment, or while the in-field sequencer keeps it isolated after a lost test
(`Ending early`_). The power-on load isolates no memory (`Power-on repair and
func_rst_n`_). ``test_active`` is high exactly while the memory is isolated.

Isolation starts in two steps. At the ``clk`` edge at which ``test_active``
rises, functional requests are dropped and the macro port switches to the test
side. A functional read that the macro accepted at that same edge returns its
own data in the following cycle as usual. From the next edge on, and until
``test_active`` falls, the functional read data and the S72 error flags hold 0.
Isolation ends in one step. At the edge at which ``test_active`` falls,
functional requests reach the macro again and the functional outputs follow the
macro's read data (through the decoder on S72). In the first cycle after that
edge the outputs show whatever the macro's read data output holds, as in any
cycle that follows no functional read.

While a memory is isolated:

* ``test_active`` is high,
* functional requests are dropped,
* from the second cycle on, the functional read data and the S72 error flags
  hold 0,
* the macro port carries only test operations, or under a wrapper hold the
  values given in `Wrapper boundary register`_, and is disabled during a
  segment access of fuse programming or a REPAIR_SEL read.

The wrapper hold reaches the collars through registered copies and fuse
programming's isolation through a registered copy per memory, so the macro
port, the request drop and ``test_active`` change together at one ``clk`` edge
for every cause of isolation.

SECDED code
-----------

The S72 collar stores a (72,64) Hsiao code. Codeword bits 63 to 0 are the data
bits and bits 71 to 64 the check bits ``c[7:0]``. Each data bit ``d[j]`` has an
8-bit column ``h[j]`` of odd weight:

* ``h[j]`` for ``j`` from 0 to 55 is the ``j``-th 8-bit value of weight 3 in
  ascending order (``h[0] = 8'h07``, ``h[1] = 8'h0B``, ``h[55] = 8'hE0``),
* ``h[56 + n]`` for ``n`` from 0 to 7 is ``8'h1F`` rotated left by ``n`` bits
  (``8'h1F``, ``8'h3E``, ``8'h7C``, ``8'hF8``, ``8'hF1``, ``8'hE3``, ``8'hC7``,
  ``8'h8F``).

Check bit ``c[k]`` is the XOR of every ``d[j]`` whose column has bit ``k`` set,
so each check bit covers 26 data bits. The decoder forms the syndrome ``syn``,
the recomputed check bits XOR the stored ones.

.. list-table::
   :header-rows: 1

   * - ``syn``
     - result
   * - 0
     - no error
   * - equal to ``h[j]``
     - data bit ``j`` in error, corrected, ``sec`` high
   * - weight 1
     - check bit in error, data unchanged, ``sec`` high
   * - any other value
     - uncorrectable, ``ded`` high, data uncorrected

Every double error gives a syndrome of even weight and is detected. The plan of
record's extended Hamming code needs a 72-input overall parity tree, which this
code avoids.

Test access
===========

TAP
---

The TAP is an IEEE 1149.1 controller with a 4-bit instruction register.
Capture-IR loads ``0001``. Test-Logic-Reset (entered by ``trst_n`` or by TMS)
loads IDCODE and resets the segment-select register. ``tdo`` is driven from a
flop clocked on the falling edge of ``tck``.

.. list-table::
   :header-rows: 1

   * - opcode
     - instruction
     - data register between TDI and TDO
   * - ``0001``
     - IDCODE
     - 32-bit IDCODE, default ``32'h1574_D001``
   * - ``1111``
     - BYPASS
     - 1-bit bypass, captures 0
   * - ``0100``
     - WM_SEGSEL
     - segment select, NC bits
   * - ``0101``
     - WM_WIR
     - the selected wrappers in series, SelectWIR high
   * - ``0110``
     - WM_WDR
     - the selected wrappers in series, SelectWIR low
   * - ``0111``
     - WM_XFR
     - as WM_WDR, but Capture-DR drives TransferDR instead of CaptureWR
   * - others
     - BYPASS
     - 1-bit bypass

The segment-select register holds one bit per cluster. It resets to ``1``
(cluster 0 alone), captures its current value and loads at Update-DR. Bit ``c``
is shifted out ``c``-th.

While the instruction is WM_WIR, WM_WDR or WM_XFR, the TAP owns the wrappers of
the selected clusters. Their WSP inputs are then taken from the TAP and their
external WSP inputs are ignored. The selected wrappers are chained from TDI into
the highest selected cluster, through the lower selected clusters in descending
order, and out of cluster 0's side to TDO, so the lowest selected cluster's bits
come out first. With no cluster selected, a 1-bit bypass stands in the path. The
TAP drives the owned wrappers as follows, each signal being sampled at the rising
edge of ``tck`` like an external WSP.

.. list-table::
   :header-rows: 1

   * - WSP signal
     - WM_WIR
     - WM_WDR
     - WM_XFR
   * - SelectWIR
     - 1
     - 0
     - 0
   * - ShiftWR
     - state Shift-DR
     - state Shift-DR
     - state Shift-DR
   * - CaptureWR
     - state Capture-DR
     - state Capture-DR
     - 0
   * - TransferDR
     - 0
     - 0
     - state Capture-DR
   * - UpdateWR
     - state Update-DR
     - state Update-DR
     - state Update-DR

A DR scan under WM_XFR that goes Capture-DR, Exit1-DR, Update-DR without
shifting therefore performs Transfer followed by Update. Preceded by an Update
under WM_WDR, it gives the Update-Transfer-Update sequence. Ownership changes at
Update-IR and at a segment-select update. Wrappers that are not owned follow their
external WSP at all times.

Wrapper
-------

Every cluster has an IEEE 1500 wrapper clocked by ``tck``, with a 3-bit WIR, a
1-bit WBY, a WBR segment and the register-access register WDR_REG. The cell
behaviour follows *Design of NoC Resource Node Wrapper Based on IEEE 1500*,
section 3.2 (safe value, clamp and the two-bit cell with transfer), and *IEEE 1500
Wrapper Design of the ALTECC_DECODER IP Core*, section 1.4 (WIR structure).

A wrapper is reset asynchronously while ``wsp_wrstn[c]`` or ``trst_n`` is low.
Reset loads WS_BYPASS, clears the WBR cells and the INTEST register, and ends any
pending register access on the ``tck`` side. Test-Logic-Reset of the TAP entered
through TMS does not reset the wrappers, so an SoC test access mechanism can use
the external WSPs while the TAP idles.

With SelectWIR high, ShiftWR shifts the WIR, CaptureWR loads the current
instruction into it, and UpdateWR makes the shifted value the current
instruction. With SelectWIR low, the instruction selects the data register.

.. list-table::
   :header-rows: 1

   * - WIR
     - instruction
     - data register
     - effect
   * - ``000``
     - WS_BYPASS
     - WBY
     - none
   * - ``001``
     - WS_PRELOAD
     - WBR segment
     - shifts and updates the cells with no effect at the ports
   * - ``010``
     - WS_SAFE
     - WBY
     - cluster held, macro enables at their safe value 0
   * - ``011``
     - WS_CLAMP
     - WBY
     - cluster held, macro enables at their WBR update values
   * - ``100``
     - WS_INTEST
     - WBR segment
     - cluster held, macro enables 0, ECC logic driven from the INTEST register
       (S72 clusters)
   * - ``101``
     - WM_REGACC
     - WDR_REG
     - register access
   * - ``110``, ``111``
     - as WS_BYPASS
     - WBY
     - none

The WBY captures 0. The mode bits (SAFE, CLAMP, INTEST) reach the ``clk`` domain
through two-flop synchronizers and one registered copy per cluster, so a hold
takes effect at the collars three to four ``clk`` cycles after the UpdateWR
edge. The controller sees the hold one cycle earlier, from the synchronizers,
for the abort and the start refusal.

Wrapper boundary register
-------------------------

Each memory port has one two-bit transfer cell. S72, S32 and R32 memories have
one port, T128 memories two (read port first, then write port). The cells follow
the cluster's memory order, so on an R32 cluster cell ``k`` belongs to the
cluster's memory ``k`` and drives its ``mr32_me`` and ``mr32_cken``. Cell ``k``
has a main bit, a preparation bit and an update bit. The segment is a vector
``seg`` whose bit 0 is next to WSO. ``seg[2k]`` is the main bit and
``seg[2k+1]`` the preparation bit of cell ``k``, for ``P`` cells. On S72
clusters the 77-bit INTEST register follows at ``seg[2P]`` upwards.

.. list-table::
   :header-rows: 1

   * - operation
     - condition (SelectWIR low, rising edge of ``tck``)
     - action
   * - shift
     - ShiftWR, instruction WS_PRELOAD or WS_INTEST
     - ``seg[i] <= seg[i+1]``, top bit from WSI, WSO is ``seg[0]``
   * - capture
     - CaptureWR, instruction WS_INTEST
     - INTEST register data field loaded (below), cells unchanged
   * - transfer
     - TransferDR, instruction WS_PRELOAD, WS_CLAMP or WS_INTEST
     - main and preparation bits of every cell swap
   * - update
     - UpdateWR, instruction WS_PRELOAD, WS_CLAMP or WS_INTEST
     - update bit of every cell loads its main bit

The update bit drives both the enable and the clock-gate enable of its macro
port while WS_CLAMP is in effect. Each update bit passes a two-flop ``clk``
synchronizer before it reaches the collar's enable multiplexer, so the enable
changes on a ``clk`` edge two to three cycles after the UpdateWR edge and the
path from the synchronizer on is timed normally. The plan of record drove the
enables combinationally from ``tck`` and excluded the path from timing. That
breaks the Update-Transfer-Update sequence, whose whole purpose is to toggle the
enable while the memory clock runs.

Under WS_CLAMP the macro port carries the clamped enables, a write enable of 0
on single-port SRAM shapes, and the collar's held test address and data (address
alone on R32). These are the address and class values of the last READ or WRITE
that reached the collar's spine stage. Every READ and WRITE passes every spine
stage of the cluster, so a test of any memory of the cluster changes them for
all its collars. They are not reset, so they are undefined
until such an op has passed. On T128 the write-port cell clamps ``m128_we`` and
``m128_wcken`` together, so a clamp with the write cell at 1 writes the held
test data to the held test address.

INTEST register (S72 clusters)
------------------------------

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 71:0
     - DATA
     - stimulus, and captured response
   * - 75:72
     - COLLAR
     - collar (memory inside the cluster) whose ECC logic is exercised
   * - 76
     - SELECT
     - 0 captures the encoder output, 1 the decoder output

While WS_INTEST is in effect, the encoder of the collar chosen by COLLAR takes
DATA[63:0] in place of ``f72_wdata`` and its decoder takes DATA[71:0] in place of
``m72_dout``. Every collar of the cluster is held, so this is not seen at the
functional ports, and COLLAR also chooses the collar whose response is captured.
Capture loads DATA with the encoder's 72-bit codeword when SELECT is 0, or with
``{6'b0, ded, sec, data[63:0]}`` from the decoder when SELECT is 1. COLLAR and
SELECT are not changed by capture. The stimulus reaches the ECC logic on a static
bus, and the response path back to the capture flops is a ``tck``-domain path
through combinational logic only.

Each S72 collar has its own INTEST enable flop, which switches its encoder and
decoder inputs to the stimulus. The enable is set at a ``clk`` edge while the
collar's INTEST hold is in effect, the collar is the one COLLAR names and its
functional outputs are already held (`Collar isolation`_), so it rises one cycle
after the output hold starts. It clears at the first ``clk`` edge after any of
these ends. The enable and one cycle after it keep ``test_active`` and the
output hold up, so when WS_INTEST ends an S72 collar leaves isolation one or
two ``clk`` cycles later than after WS_SAFE or WS_CLAMP. A value of the
stimulus therefore never reaches ``f72_rdata``, ``f72_sec`` or ``f72_ded``.
The timing constraints carry one exception for this, a false path from each
collar's enable flop to its own three functional outputs. INTEST needs ``clk``
running and the core out of reset.

The response is defined once the chosen collar's enable is set, two ``clk``
cycles after WS_INTEST takes effect at the collars or after a change of
COLLAR reaches them, which is long before the CaptureWR of any scan that
follows the update. A capture taken while WS_INTEST is not in effect at the
collars returns the decode of the macro's read data, or with SELECT 0 the check
bits of the functional write data above zero data bits.

WDR_REG and the register crossing
---------------------------------

WDR_REG is 44 bits long. A request is shifted in as follows.

.. list-table::
   :header-rows: 1

   * - bits
     - request field
     - captured field
   * - 0
     - must be 0
     - CAPTURED, 1
   * - 32:1
     - write data
     - read data of the last access (0 after a write, and 0 whenever ERROR
       is set)
   * - 33
     - word address bit 0
     - ERROR of the last access
   * - 34
     - word address bit 1
     - REFUSED, an update was refused since the last capture
   * - 42:35
     - word address bits 9:2
     - 0
   * - 43
     - WRITE
     - 0

The word address is the APB byte address divided by four. UpdateWR issues the
access. A four-phase request and acknowledge crosses to the core, both idle at
zero. The shift register holds address and data stable until the acknowledge
returns, and the core reads them directly.

While an access is pending (request high, or acknowledge not yet seen low again),
the register ignores ShiftWR, CaptureWR and UpdateWR and WSO shows 0. A scan whose
capture or any shift meets a pending access is refused whole, and its update is
not issued. A scan whose first bit out is 0 was therefore not captured and not
issued, and you must retry it. A scan without a capture (an external WSP doing
shift and update only, or a scan under WM_XFR) sees no such bit. Every refused
update sets REFUSED, that of a scan refused at its capture included, and the
next accepted capture shows and clears it, so you can check scans without a
capture afterwards with one scan that captures. WRSTN and
``trst_n`` clear REFUSED. With ``clk`` at
least four times ``tck``, an access completes within 6 ``tck`` cycles after
Update-DR, so 6 cycles in Run-Test/Idle between scans avoid refusals.

The core's reset state is brought into ``tck`` through a flop pair that ``rst_n``
sets asynchronously and ``tck`` clears. A pending access that sees it ends at
once with ERROR set, whether or not the core performed it. An Update while it is
set is answered the same way without a request. Because the flag is set
asynchronously, a reset pulse between two ``tck`` edges, or a reset during which
``tck`` is stopped, is still seen at the next ``tck`` edge. The plan's
synchronizer sampled the reset level and missed such pulses, leaving the request
high and the core waiting for it to fall.

ERROR is also set in the next capture when the core was reset after the last
access completed, because the reset clears the read data that the capture would
show. The first capture after power-up therefore shows ERROR. The flag clears at
the next issued request.

When several WSP controls are high at one ``tck`` edge, WDR_REG takes UpdateWR
before CaptureWR before ShiftWR, and the WBR takes ShiftWR before TransferDR.

After its own reset the core accepts a request only once it has seen the request
low. After a ``tck``-side reset (``trst_n`` or WRSTN), the register stays busy
for three ``tck`` cycles and then until the acknowledge is seen low, so a request
left high by the reset cannot be taken for a new one.

Register map
============

All registers are 32 bits wide and word aligned in a 4 KB space. APB and the four
WDR_REG ports reach the same map through one arbiter. Bits not listed read 0 and
ignore writes. Reset values apply at ``rst_n``.

Access types: RW read/write, RO read only (writes refused), WO write only (reads
return 0), W1C write one to clear, RP read with pop side effect (writes refused).

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 14 52

   * - offset
     - name
     - type
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x574D_0100
     - block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - [2:0] NUM_CLUSTERS, [10:4] number of memories, [16] FULL (1 in Full,
       0 in Lean), [17] INFIELD (1 with in-field test), [25:18] shape code of each cluster, cluster ``c`` in
       ``[19+2c:18+2c]`` (0 for an absent cluster)
   * - 0x008
     - RUN_CTRL
     - WO
     - 
     - [0] START, [1] ABORT_ALL, [7:4] ABORT per controller
   * - 0x00C
     - STATUS
     - RO
     - 0x100 after power-on repair
     - [3:0] BUSY per controller, [7:4] DONE per controller, [8] REPAIR_READY,
       [9] FUSE_BUSY, [10] ABORTED
   * - 0x010
     - RUN_ERR
     - RO
     - 0
     - [2:0] reason of the last refused start, cleared by an accepted start
   * - 0x014
     - IRQ_STATUS
     - W1C
     - 0
     - [3:0] DONE per controller, [4] FAIL, [5] UNREPAIRABLE, [6] OVERFLOW,
       [7] FUSE_DONE, [8] FUSE_ERR, [9] ABORT, [10] IFT_FAIL, [11] IFT_OTHER
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x01C
     - BUDGET
     - RW, P
     - 0x3FF
     - [9:0] power budget
   * - 0x020
     - RUN_SEL0
     - RW, P
     - 0
     - select mask of memories 0 to 31
   * - 0x024
     - RUN_SEL1
     - RW, P
     - 0
     - select mask of memories 32 to 63
   * - 0x028
     - FUSE_CTRL
     - WO, F
     - 
     - [0] PROGRAM
   * - 0x02C
     - FUSE_STATUS
     - RO
     - 0
     - [11:0] USED, [16] NO_ROOM, [17] VERIFY_ERR, [18] BAD_INDEX, [19] SKIPPED
   * - 0x030
     - REPAIR_SEL
     - RW, F
     - 0
     - [5:0] MEMORY, [8] GO (reads as busy)
   * - 0x034
     - REPAIR_DATA0
     - RO
     - 0
     - spare rows 0 and 1 of the segment read by REPAIR_SEL, in bits [15:0]
       and [31:16]
   * - 0x038
     - REPAIR_DATA1
     - RO
     - 0
     - spare columns 0 and 1, in bits [15:0] and [31:16]
   * - 0x040 + 4n
     - WEIGHT0 to WEIGHT7
     - RW, P
     - 0x1111_1111 (0 in the fields of absent memories)
     - weight of memory ``8n + j`` in bits ``[4j+3:4j]``
   * - 0x060 + 4n
     - RESULT0 to RESULT7
     - RO
     - 0
     - result code of memory ``8n + j`` in bits ``[4j+3:4j]``
   * - 0x080 + 4n
     - PROG0 to PROG23
     - RW, S
     - 0
     - [19:0] program store element ``n``
   * - 0x0E0
     - IFT_CTRL
     - RW
     - 0
     - [0] ENABLE, [1] KICK (reads 0), [2] LOSS_ACK (reads 0)
   * - 0x0E4
     - IFT_PERIOD
     - RW
     - 0
     - [15:0] PERIOD, tick period in units of 16,384 cycles
   * - 0x0E8
     - IFT_WAIT
     - RW
     - 0x1000
     - [19:0] WAIT, grant wait in cycles
   * - 0x0EC
     - IFT_ELIG0
     - RW
     - 0
     - in-field eligible mask of memories 0 to 31
   * - 0x0F0
     - IFT_ELIG1
     - RW
     - 0
     - in-field eligible mask of memories 32 to 63
   * - 0x0F4
     - IFT_FAIL0
     - W1C
     - 0
     - in-field fail bits of memories 0 to 31
   * - 0x0F8
     - IFT_FAIL1
     - W1C
     - 0
     - in-field fail bits of memories 32 to 63
   * - 0x0FC
     - IFT_STATUS
     - RO
     - 0
     - [0] BUSY, [1] LOST, [6:4] OUTCOME, [13:8] MEMORY, [31:16] COUNT

Protection P refuses a write while any controller is busy. Protection S refuses
a write while any busy controller runs a program from the store. Protection F
refuses a write while any controller is busy, while STATUS.FUSE_BUSY is set,
while a REPAIR_SEL read is in progress, before STATUS.REPAIR_READY, and while
IFT_STATUS.BUSY is set. The in-field registers at 0x0E0 to 0x0FC exist only in
a build with in-field test and are described in `In-field registers`_.

A REPAIR_SEL write with GO set reads the repair segment of memory MEMORY into
REPAIR_DATA0 and REPAIR_DATA1, each spare in a 16-bit field: [8:0] ADDRESS, [12]
VALID, [13] PENDING, [14] TEST. Spares that the shape does not have, and
memories without spares, read 0. GO reads 1 until the data is in place, at most
128 cycles. The read is one chain access (`Repair segments and repair ports`_),
so the memory is isolated for its duration. The fuse bits and the segment of a
memory are written only by the hardware, so FUSE_STATUS, REPAIR_DATA0 and
REPAIR_DATA1 are read only. REPAIR_DATA0 and REPAIR_DATA1 read 0 again after a
power-on load or a fuse programming, until the next REPAIR_SEL read. The flags
of FUSE_STATUS stay set until ``rst_n``. A refused write changes nothing and
answers with PSLVERR, or with ERROR in WDR_REG. Fields of the memories and
clusters that a build does not have read 0 and ignore writes.

Controller registers
--------------------

Controller ``c`` (cluster ``c``) has its registers at ``0x100 + 0x40*c``.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 10 56

   * - offset
     - name
     - type
     - reset
     - fields
   * - +0x00
     - CFG
     - RW, B
     - 0, 0x4 on R32
     - [5:0] ALGO, [7:6] ORDER, [9:8] BACKGROUND, [10] STOP_ON_FAIL,
       [11] STOP_AT_EN, [15:12] PAUSE_SHIFT, [16] REPAIR
   * - +0x04
     - PAUSE
     - RW, B
     - 0x100
     - [15:0] pause count used by pause elements whose own count is 0
   * - +0x08
     - DIAG_START
     - RW, B
     - 0
     - [15:0] N, logging starts at the Nth failing cycle (0 acts as 1)
   * - +0x0C
     - STOP_AT
     - RW, B
     - 0
     - [10:0] ADDRESS, [15:11] ELEMENT, [18:16] OP
   * - +0x10
     - DIAG_HEAD
     - RO
     - 0
     - FIFO head: [10:0] ADDRESS (logical address of the failing read, 0 for a
       SIGCHECK entry), [15:11] ELEMENT, [18:16] OP, [31] VALID
   * - +0x14
     - DIAG_MAP
     - RP
     - 0
     - FIFO head: [15:0] failing-collar bitmap. A read pops the head
   * - +0x18
     - DIAG_STATUS
     - RO
     - 0
     - [2:0] COUNT, [3] OVERFLOW, [4] STOPPED, [5] FILLED, [31:16] DROPPED
   * - +0x1C
     - READOUT_CTRL
     - RW, R
     - 0
     - [3:0] COLLAR, [5:4] WINDOW, [8] GO (reads as busy)
   * - +0x20
     - READOUT_DATA
     - RO
     - 0
     - fail bits of the last readout window, MISR bits on a ROM collar
   * - +0x24
     - CTRL_STATUS
     - RO
     - 0
     - [2:0] STATE, [7:3] ELEMENT, [8] BUSY, [9] WRAPPER_ABORT
   * - +0x28
     - REPAIR_STATUS
     - RO
     - 0
     - last memory repaired by the controller: [3:0] MEMORY (index in the
       cluster), [6:4] OUTCOME, [11:8] NEW spares, [15:12] BAD spares,
       [19:16] SUPERSEDED spares

Protection B refuses a write while that controller is busy. Protection R refuses
a write unless the controller is stopped (DIAG_STATUS.STOPPED) and no readout
sweep is running. A DIAG_MAP read
of an empty FIFO returns 0 and pops nothing. Offsets +0x2C to +0x3C of every
controller block are unmapped.

The register block of a controller that the build does not have (``c`` equal to
or above NUM_CLUSTERS) answers like that of an idle controller with no fields.
Every register reads 0 without an error, and a DIAG_MAP read pops nothing. A
write to CFG, PAUSE, DIAG_START or STOP_AT is accepted and has no effect. A
write to READOUT_CTRL is refused, because that controller is never stopped,
and a write to DIAG_MAP or a read-only register is refused as for any
controller. The
controller's bits in RUN_CTRL, STATUS, IRQ_STATUS and IRQ_ENABLE read 0 and
ignore writes. APB and WDR_REG get the same answers, a refusal showing as
PSLVERR or as ERROR.

CTRL_STATUS.STATE: 0 idle, 1 admitting, 2 setup, 3 running, 4 pause, 5 drain,
6 stopped, 7 repair phase.

REPAIR_STATUS.OUTCOME: 0 none, 1 repaired, 2 CAM overflow, 3 no cover,
4 verify rerun failed, 5 not reproduced, 6 aborted. Its spare masks have bits
0 and 1 for spare rows 0 and 1 and bits 2 and 3 for spare columns 0 and 1.
NEW and SUPERSEDED are 0 unless OUTCOME is 1. BAD gives the spares that the
spare pass found bad, and is 0 when OUTCOME is 6. An accepted start clears it, and
every memory's repair updates it when the memory's repair ends.

Arbitration and write order
---------------------------

The arbiter serves one access per cycle, APB first and then WDR_REG of cluster
0, 1, 2 and 3. Accesses that arrive in the same cycle are performed in that
order in consecutive cycles, so when APB and a WDR write one register in the
same cycle, the WDR's value is the one that remains. Two WDRs writing one
register leave the higher cluster's value. A read returns the value after every
access performed before it.

When hardware sets an IRQ_STATUS bit in the cycle in which a W1C write clears
it, the bit stays set. A DIAG_MAP pop and a new FIFO entry in one cycle both take
effect. A write to a register is never combined with a hardware update of the
same field, because every writable field is either protected while hardware
changes it or written by hardware only (RO).

APB
---

APB4 is served in the ``clk`` domain with one wait state. ``pready`` is low in
the first cycle of the access phase and high in the second, with registered
``prdata`` and ``pslverr``. A write is performed at the ``clk`` edge at which
``pready`` rises, one edge before the transfer completes. The read-data register
has no reset, to save the reset flops, and loads at the grant of every access.
So ``prdata`` is unknown until the first access and is defined only when
``pready`` completes a read. PSLVERR answers an unmapped address, a write with
``pstrb`` other than ``4'hF``, a write to an RO register, a refused write and a
refused start. A read is answered with PSLVERR only for an unmapped address, and
its ``prdata`` is then 0. With a write, ``prdata`` carries no defined value,
whether or not PSLVERR is set. While ``rst_n`` is asserted, and until its
synchronized release, ``pready`` is low. A transfer that is in its access phase
then waits and completes once the core is out of reset.

Memory results and status
-------------------------

.. list-table:: Result codes (RESULT registers)
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 0
     - NOT_RUN
     - not selected, or selected but never admitted (weight above the budget,
       abort or stop before admission)
   * - 1
     - PASS
     - every read of the completed run matched, or on a ROM the signature
       check matched
   * - 2
     - FAIL
     - at least one read failed, or on a ROM the signature check failed
   * - 3
     - REPAIRED
     - failed, repaired, and the verify rerun passed
   * - 4
     - UNREPAIRABLE
     - failed, and the repair phase found no proven repair
   * - 5
     - ABORTED
     - the run ended early without a fail
   * - 6
     - QUEUED
     - selected and waiting for admission
   * - 7
     - TESTING
     - admitted, run or repair phase in progress
   * - 10
     - FAIL, not reproduced
     - failed its batch, but the repair phase's main pass captured no fail
       cell. Bit 3 is the not-reproduced flag beside code 2

An accepted start sets every selected memory of a built cluster to QUEUED and
every other memory to NOT_RUN.

Microcode and algorithms
========================

A March element is a 20-bit word.

.. list-table::
   :header-rows: 1

   * - bits
     - normal element
     - pause element
   * - 19
     - PAUSE = 0
     - PAUSE = 1
   * - 18
     - LAST, the program ends after this element
     - LAST
   * - 17
     - DOWN, address order descending
     - reserved
   * - 16:14
     - NOPS, number of ops (1 to 6, 0 acts as 1 and 7 as 6)
     - reserved
   * - 15:0
     - 
     - COUNT (bits 15:0), 0 means the controller's PAUSE register
   * - 13:12
     - reserved
     - 
   * - 11:0
     - op ``j`` in bits ``[2j+1:2j]``: bit ``2j+1`` WRITE, bit ``2j`` INVERT
     - 

A pause element keeps every memory idle for ``COUNT * 2^PAUSE_SHIFT`` cycles,
and a length of 0 acts as 1.
A program ends after its LAST element. A program in the store also ends after
element 23.

CFG.ALGO selects the program. Values 0 to 4 are the built-in algorithms below,
and ``32 + k`` starts at program store element ``k`` (0 to 23). Other values are
invalid and a start with them is refused. An R32 controller accepts ROM read
only, and the controllers of the other shapes accept every valid value but ROM
read (`ROM runs`_). The element index reported in the diagnosis FIFO and in
STOP_AT counts from 0 at the program's first element, pause elements included.

.. list-table:: Built-in algorithms (``D`` is the background, ``~D`` its inverse)
   :header-rows: 1

   * - ALGO
     - name
     - elements
     - ops per address
   * - 0
     - MATS+
     - ⇑(wD) ⇑(rD,w~D) ⇓(r~D,wD)
     - 5
   * - 1
     - March C-
     - ⇑(wD) ⇑(rD,w~D) ⇑(r~D,wD) ⇓(rD,w~D) ⇓(r~D,wD) ⇑(rD)
     - 10
   * - 2
     - March SS
     - ⇑(wD) ⇑(rD,rD,wD,rD,w~D) ⇑(r~D,r~D,w~D,r~D,wD)
       ⇓(rD,rD,wD,rD,w~D) ⇓(r~D,r~D,w~D,r~D,wD) ⇑(rD)
     - 22
   * - 3
     - March SS-R
     - the first five elements of March SS, then pause, ⇑(rD,w~D), pause,
       ⇑(r~D)
     - 24
   * - 4
     - ROM read
     - ⇑(r) ⇓(r)
     - 2

Every ⇕ element of the usual notation runs ascending. The pause elements of
March SS-R have COUNT 0 and so take their length from the PAUSE register. The
reads of ROM read compare nothing. The ROM collar compresses them into its
signature, and the controller checks the signature after the last element.

Address orders and backgrounds
------------------------------

The engine counts ``n`` through the ``W`` words of the memory, ascending from 0
or descending from ``W-1`` as the element says. CFG.ORDER maps the count to the
logical address. ``RB`` and ``CB`` are the widths of the row and column-select
fields.

.. list-table::
   :header-rows: 1

   * - ORDER
     - name
     - mapping
   * - 0
     - fast-row
     - ``r = n[RB-1:0]``, ``s = n[AW-1:RB]``, address composed from ``r`` and ``s``
   * - 1
     - fast-column
     - ``s = n[CB-1:0]``, ``r = n[AW-1:CB]``, address composed from ``r`` and ``s``
   * - 2
     - complement
     - ``h = {1'b0, n[AW-1:1]}``, address ``h`` when ``n[0]`` is 0, ``~h``
       when it is 1
   * - 3
     - reserved
     - acts as fast-row

Every bit of a test word takes one of two class values, ``X`` for class-0 bits
and ``Y`` for class-1 bits. With ``p = pr[0]`` and ``q = s[0]`` of the op's
address:

.. list-table::
   :header-rows: 1

   * - BACKGROUND
     - name
     - X
     - Y
   * - 0
     - solid
     - 0
     - 0
   * - 1
     - checkerboard
     - ``p ^ q``
     - ``~(p ^ q)``
   * - 2
     - row stripe
     - ``p``
     - ``p``
   * - 3
     - column stripe
     - ``q``
     - ``~q``

Both values are inverted when the op's INVERT bit is set. A write stores the
expanded word, and a read expects it. The S72 collar writes all 72 bits raw,
bypassing the encoder.

Spine op word
-------------

The controller sends one op word per cycle down its cluster's spine: a 2-bit op,
the logical address and the class values X and Y.

.. list-table::
   :header-rows: 1

   * - op
     - name
     - action at an enabled collar
   * - 0
     - IDLE
     - none
   * - 1
     - READ
     - macro read, compare one cycle after the data returns
   * - 2
     - WRITE
     - macro write of the expanded word
   * - 3
     - COMMAND
     - command in the address field (below)

.. list-table:: Command field (address bits)
   :header-rows: 1

   * - bits 6:4
     - command
     - bits 3:0
   * - 0
     - NOP
     - 
   * - 1
     - ENABLE, the collar joins the batch and is isolated
     - collar index
   * - 2
     - RELEASE_ALL, every collar leaves the batch
     - 
   * - 3
     - SIGCHECK, every enabled ROM collar returns its signature check, SRAM
       collars ignore it
     - 
   * - 4
     - TRANSPARENT, the collar joins the batch in transparent mode and is
       isolated (`Transparent mode`_). Only in-field batches send it
     - collar index
   * - 5 to 7
     - reserved, no effect
     - 

The ENABLE commands precede the first read or write of a batch and come before
the test-time window opens. An R32 controller sends one SIGCHECK in the cycle
after its last read, and RELEASE_ALL follows the drain.

Collar latencies
----------------

An op in the controller's issue register in cycle ``t`` reaches a collar with
``S`` stages as follows. ``L`` is the largest stage count of the cluster.

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - ``t``
     - op in the controller's issue register
   * - ``t + S``
     - op in the collar's input register and on the macro port
   * - ``t + S + 1``
     - macro read data valid
   * - ``t + S + 2``
     - compare result registered in the collar
   * - ``t + L + 3``
     - fail bit in the controller's return register (fail latency ``L + 3``)

The compare result is ``|((dout ^ expected) & iosel)``. The expected word is
loaded by each READ and held otherwise, and ``iosel`` is all ones during a run.
Every collar delays its result by ``L - S`` cycles, so every fail of a cluster
returns ``L + 3`` cycles after issue, and the controller names it from a copy of
its counters that runs ``L + 3`` cycles behind issue. A ROM collar's read takes
the same path without a compare (`ROM collar and signature`_), and a SIGCHECK
issued in cycle ``t`` returns its result in the slot of a read issued in cycle
``t``. In a build with in-field test the second return line of an SRAM collar
has the same delay as its fail line (`Transparent mode`_).

ROM collar and signature
------------------------

Each R32 memory has a ROM collar. Outside test it passes ``fr32_me`` and
``fr32_addr`` to the macro in the same cycle, drives ``mr32_cken`` equal to
``mr32_me``, and returns ``mr32_dout`` on ``fr32_rdata``. Isolation starts in two
steps and ends in one, as on the SRAM collars. ``fr32_rdata`` is valid only in
the cycle after a functional read that the macro accepted, the read accepted at
the isolating edge included. In every other cycle outside the output hold it
shows whatever the macro's read data output holds, so after isolation ends it
shows the word of the last test read until the first functional read returns.

For test the collar has the test multiplexer on the read port and the output
hold of `Collar isolation`_, and in place of the compare a 32-bit
multiple-input signature register (MISR) with the polynomial
``x^32 + x^22 + x^2 + x + 1`` in internal-XOR form. The MISR takes the data of
every test read in the cycle in which an SRAM collar would compare it (cycle
``t + S + 1`` of `Collar latencies`_), with bit ``i`` of ``mr32_dout`` entering
bit ``i``:

``misr <= {misr[30:0], 1'b0} ^ (misr[31] ? 32'h0040_0007 : 32'h0) ^ mr32_dout``

The ENABLE command that names the collar clears the MISR to 0. Apart from test
reads nothing else changes it, so it keeps its value through idle ops,
RELEASE_ALL and later runs until the collar's next ENABLE. It has no reset. It
is undefined from power-up until the collar's first ENABLE, and ``rst_n`` leaves
it unchanged. A read that a wrapper hold drops (`Wrapper boundary register`_)
does not reach the macro and does not update it.

The expected signature of global memory ``k`` is field ``k`` of
``ROM_SIGNATURE``. It is the MISR after the 4,096 reads of ROM read, starting
from 0. You can compute it from a hex image of the ROM (2,048 words of 8 hex
digits, address 0 first) with ``scripts/rom_signature.py IMAGE``, which prints
the value in hex using the reference model's MISR.

The collar's fail line carries the following, per slot of `Collar latencies`_:

.. list-table::
   :header-rows: 1

   * - slot
     - fail line
   * - a test read that reached the macro
     - 0, a ROM read never fails on its own
   * - a SIGCHECK
     - 1 when the MISR differs from the memory's expected signature, 0 when
       it matches
   * - any other cycle, the slot of a read that a hold dropped included
     - OR of the MISR bits that ``iosel`` selects

The controller uses the last kind in a readout sweep, where the one-hot
``iosel`` of window 0 puts MISR bit ``j`` into bit ``j`` of READOUT_DATA. The
collar takes ``iosel`` bits 31 to 0 only, so windows 1 to 3 read 0. The slot of
a dropped read falls after the batch has ended early, and the controller drops
what it carries (`ROM runs`_).

Runs
====

Scheduler and run control
-------------------------

Each memory has a 4-bit power weight. A write of RUN_CTRL.START begins a run
over the memories selected in RUN_SEL. Each controller takes the selected
memories of its cluster in ascending order and forms batches. At most one memory
is admitted per cycle for the whole block, the controllers being offered the
admission slot in turn. A memory is admitted to its controller's open batch when
the weight of all memories under test plus its own stays within BUDGET. A memory
whose weight alone exceeds BUDGET is never admitted and ends NOT_RUN. It is
skipped at its turn and does not close the open batch. A controller closes its
batch and runs it when its next memory does not fit, or when it has no memory
left. The admission slot rotates over the controllers in ascending order,
starting with controller 0 after a start, and a controller with no candidate
ready passes its turn. Batches therefore depend on timing only when several
controllers compete for a budget that cannot hold all their memories. A
controller whose batch is empty and whose next memory does not fit waits for
other batches to end.

A batch runs as follows: ENABLE commands for its collars, the algorithm (with
SIGCHECK after it on an R32 controller), a drain of ``L + 3`` cycles,
RELEASE_ALL, the result update, the repair phase of its failing memories when
CFG.REPAIR is set (`Repair phase`_), then the release of the batch's weight.
When a controller has no memory left, or an abort or a wrapper hold ends its
run, it sets STATUS.DONE[c] and IRQ_STATUS.DONE[c] and goes idle. A controller
of a built cluster with no selected memory therefore sets DONE a few cycles
after the start. A run is active while any controller is busy. The test-time
window of a batch runs from its first read or write to its done.

A start is refused, with RUN_ERR set and PSLVERR (or ERROR), when:

.. list-table::
   :header-rows: 1

   * - RUN_ERR
     - cause
   * - 1
     - a run is active
   * - 2
     - power-on repair has not finished (STATUS.REPAIR_READY low)
   * - 3
     - fuse programming or a REPAIR_SEL read is in progress (STATUS.FUSE_BUSY,
       or REPAIR_SEL.GO reading 1)
   * - 4
     - CFG.ALGO is invalid for a controller with a selected memory, or an R32
       controller with a selected memory has CFG.ORDER or CFG.BACKGROUND other
       than 0
   * - 5
     - a selected memory's cluster is held by its wrapper
   * - 6
     - an in-field test is in progress (IFT_STATUS.BUSY)

When several causes hold at once, RUN_ERR takes the lowest of their codes. A
refused start changes nothing else. An accepted start clears RUN_ERR,
STATUS.DONE, STATUS.ABORTED, every FIFO, DIAG_STATUS and READOUT_DATA.

ABORT_ALL and ABORT[c] stop the named controllers at the next op. The spine
drains, RELEASE_ALL is sent, memories of the batch end ABORTED (or FAIL if they
failed), queued memories end NOT_RUN, STATUS.ABORTED is set, and when the last
aborted controller is idle IRQ_STATUS.ABORT is set. An abort of an idle
controller has no effect. When WS_SAFE, WS_CLAMP or WS_INTEST takes effect on a
cluster, its controller is aborted in the same way and CTRL_STATUS.WRAPPER_ABORT
is set until the next start.

An abort or hold stops the engine only while it still issues ops. Once the last op
of the algorithm is in the issue register (cycle ``t``, see `Collar latencies`_),
the spine drains in full, but a hold drops every op that has not yet reached its
collar. The result of a batch that was not stopped earlier therefore depends on
the cycle in which the controller sees the stop. For a hold this is one cycle
before it takes effect at the collars (`Wrapper`_).

.. list-table::
   :header-rows: 1

   * - stop seen by the controller
     - memories of the batch
   * - up to ``t + L - 1``
     - ABORTED, or FAIL if a compared read failed
   * - ``t + L`` or later
     - PASS or FAIL, every read of the run compared

An abort drops no op but follows the same rule, so a batch ends PASS only when no
stop arrived while an op was still ahead of a collar. STATUS.ABORTED,
IRQ_STATUS.ABORT and, for a hold, WRAPPER_ABORT are set in both cases. On an
R32 controller the SIGCHECK is the last op, so ``t`` is the cycle in which it is
in the issue register, and a batch that ends early ends without a check
(`ROM runs`_).

Pause elements issue no ops, so a stop in a pause after the last op follows the
same rule however many pauses close the program, and a stop in a pause that a
normal element follows ends the batch early. When the prefetched element does
not settle which case applies, the controller reads on through the program
after the stop without issuing, until it meets a normal element or the last
one. The drain then starts a few cycles later for each pause element it reads.

Test time
---------

An algorithm of ``k`` ops per address over ``W`` words completes its batch in at
most ``k*W + 8*(E + 1)`` cycles, where ``E`` is the number of normal elements.
The start and the final drain count as transitions. Pause durations are excluded.
The engine issues one op per cycle, fetches the next element while the current
one runs, and spends at most two idle cycles per element transition. For ROM read
(``k`` = 2, ``W`` = 2048, ``E`` = 2) the bound is 4,120 cycles, the SIGCHECK
counting in the final transition.

Diagnosis
---------

A failing cycle is a cycle in which the returning fail bits of the batch's
collars, for a read or a SIGCHECK, are not all zero. Failing cycles are numbered
from 1 in each batch. The failing cycle numbered N (DIAG_START) and every later
one write a FIFO entry of element, op, address and failing-collar bitmap, while
the FIFO (4 entries) has room.

With STOP_ON_FAIL clear, an entry that finds the FIFO full is dropped,
DIAG_STATUS.DROPPED counts it (saturating at 65535), OVERFLOW is set and
IRQ_STATUS.OVERFLOW is set. With STOP_ON_FAIL set, the engine stops issuing when
an entry fills the FIFO. Ops already issued complete and their fails update the
results but are neither logged nor counted. DIAG_STATUS.FILLED is set, the batch
ends as an abort does, STATUS.ABORTED and IRQ_STATUS.ABORT included, and the
controller's remaining memories end NOT_RUN. A memory of the stopped batch ends
FAIL if any op issued before the stop failed on it, including ops still in
flight at the stop, and ABORTED otherwise. A rerun with N advanced by four then
logs the next four fails.

With STOP_AT_EN set, the engine stops after issuing the op named by STOP_AT
(element, logical address, op index) and issues only IDLE ops from then on. After
the fail latency it sets DIAG_STATUS.STOPPED. The collars stay isolated, the
macro holds its read data and the collar holds its expected word. A write of
READOUT_CTRL with GO set then sweeps ``iosel`` one-hot over bits
``32*WINDOW`` to ``32*WINDOW + 31`` of the chosen collar, each bit for ``L + 3``
cycles, and collects the chosen collar's compare results into READOUT_DATA
(bit ``j`` for data bit ``32*WINDOW + j``, 0 beyond the word width). GO reads 1
until the sweep is done. The readout is meaningful only when STOP_AT names a
read. You end the stop by writing RUN_CTRL.ABORT for the controller, after which
its memories end FAIL or ABORTED as for any abort.

ROM runs
--------

CFG of an R32 controller resets to 0x4, which selects ROM read (ALGO 4) in
fast-row order (ORDER 0) over the solid background (BACKGROUND 0). This is the
only setting that an R32 controller runs. PAUSE and PAUSE_SHIFT have no effect
on ROM read, and CFG.REPAIR reads 0 (`Repair`_).

ROM read runs in fast-row order, so count ``n`` reads address
``{n[7:0], n[10:8]}``. The up element reads ``0x000``, ``0x008``, ... ``0x7F8``,
``0x001``, ... ``0x7FF``, and the down element reads the same addresses in
reverse order, ending at ``0x000``. Each ROM collar of the batch clears its MISR
at its ENABLE and takes the 4,096 reads. In the cycle after the last read the
controller issues SIGCHECK, and each ROM collar returns its check in a read's
slot. A failing check is a failing cycle (`Diagnosis`_). It counts against
DIAG_START and, when logged, writes one FIFO entry naming the check as element 2
(one past the last element), op 0, address 0, with the bitmap of the collars
whose check failed. A ROM whose check fails ends FAIL and one whose check matches
ends PASS, as an SRAM does after its reads.

While an R32 controller has a selected memory, a start with any other value of
ALGO, ORDER or BACKGROUND is refused with RUN_ERR 4. This covers the other
built-in algorithms, user programs, every background and every order. ORDER 3
is refused too, although it acts as fast-row on the other shapes. A start with
ALGO 4 on an S72, T128 or S32 controller with a selected memory is refused in
the same way.

An abort or a wrapper hold that the controller sees up to cycle ``t + L - 1``,
``t`` being the cycle in which the SIGCHECK is in the issue register, ends the
batch early (`Scheduler and run control`_), and the ROMs of the batch end
ABORTED. From the cycle after the controller sees such a stop, it drops every
fail that the batch returns, which is then neither logged nor counted. A stop
before the SIGCHECK's issue keeps it from being issued, and a later one lets it
run but drops its result. The controller does this because a hold drops every
read that has not yet reached a collar, so the MISR misses those reads and their
slots carry MISR bits, and a good ROM would otherwise end FAIL. The plan of
record did not cover this case. From ``t + L`` on the check counts, and the ROMs
end PASS or FAIL. A failing check whose FIFO entry fills the FIFO under
STOP_ON_FAIL also counts, and the batch then ends as any stop-on-fail stop
does.

Diagnosis of a ROM uses STOP_AT and the readout. STOP_AT names a read of ROM
read by ELEMENT (0 or 1), OP 0 and its logical ADDRESS. The engine stops after
that read and issues no SIGCHECK, and once DIAG_STATUS.STOPPED is set a readout
of window 0 of a ROM collar returns its MISR after the named read, the partial
signature. The final signature is read with STOP_AT on element 1, op 0, address
0, the last read of the down element. A STOP_AT that names no read of ROM read
(ELEMENT 2 or more, or OP other than 0) never matches, and the run ends as
without it, check and result included. You end a stop with RUN_CTRL.ABORT, and
the ROMs of the batch then end ABORTED.

You find the first read that returned a wrong word by reruns. Compare the
partial signature after a read with the one the reference model gives for the
expected image. The MISR is linear, so once a read has returned a wrong word the
partial signatures of that read and of every later read differ from the
reference unless several errors cancel. A binary search over the 4,096 reads
therefore finds the first wrong read, and with it the address, in 12 runs.

Interrupts
----------

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. DONE[c] is
set when controller ``c`` goes idle at the end of its run, aborted or not, FAIL
when any memory's result becomes FAIL, OVERFLOW when a FIFO entry is dropped and
ABORT as above. UNREPAIRABLE is set when a memory's result becomes UNREPAIRABLE,
FUSE_DONE when fuse programming ends without error, and FUSE_ERR when
programming stops on an error or a decode finds an impossible record. IFT_FAIL
is set when an in-field test ends FAIL, and IFT_OTHER when one ends with any
outcome but PASS or FAIL (`Outcomes`_). An in-field test sets no other bit.

Resets, errors and collisions
=============================

Each reset alone
----------------

.. list-table::
   :header-rows: 1

   * - reset
     - tck side
     - core side
   * - ``trst_n``
     - TAP in Test-Logic-Reset, every wrapper reset. A pending register access
       is dropped on the ``tck`` side.
     - a run goes on. The core completes the access it has already seen, at most
       once, then waits for the request to fall. A wrapper hold ends. An
       in-field test goes on, and a lost test still waits for LOSS_ACK.
   * - ``wsp_wrstn[c]``
     - wrapper ``c`` reset, as above
     - as for ``trst_n``, for cluster ``c`` only
   * - ``rst_n``
     - a pending access ends with ERROR. Updates are answered with ERROR until
       the core is out of reset. Shifting goes on.
     - everything reset, runs lost, ``pready`` low, ``func_rst_n`` low, every
       memory out of isolation. ``ift_req`` falls, which does not mean restored
       (`Handshake`_)

No port accepts a transfer while the logic behind it is in reset. APB waits with
``pready`` low. WDR_REG answers with ERROR. The TAP and the wrappers do nothing
while their reset is asserted.

tck stopped
-----------

The core never waits on ``tck``. A ``tck`` that stops in mid-shift leaves every
run untouched, and the shift resumes with the next ``tck`` edge.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - meeting
     - outcome
   * - APB and WDR write one register in one cycle
     - APB performed first, WDR second, the WDR's value remains
   * - two WDRs write one register in one cycle
     - lower cluster first, the higher cluster's value remains
   * - W1C write and hardware set of one IRQ bit
     - the bit stays set
   * - program store write during a run that uses the store
     - refused (PSLVERR or ERROR), no effect
   * - configuration write to a busy controller
     - refused, no effect
   * - start during an active run
     - refused with RUN_ERR 1
   * - test op and functional request at one collar
     - the functional request is dropped while the memory is isolated
   * - T128 functional read and write of one address in one cycle
     - passed to the macro unchanged, the read returns the old word
   * - test reads and writes of one address on T128
     - never in one cycle, the engine issues one op per cycle
   * - run start and fuse programming
     - each refused while the other is active (RUN_ERR 3, or PSLVERR)
   * - run start or FUSE_CTRL write during the power-on load
     - refused (RUN_ERR 2, or PSLVERR)
   * - REPAIR_SEL read and a run or fuse programming
     - each refused while the other is in progress, a start with RUN_ERR 3
   * - abort or wrapper hold during a chain access of the repair phase
     - the access completes, then the segment is restored
   * - run start, FUSE_CTRL or REPAIR_SEL write during an in-field test
     - refused, a start with RUN_ERR 6
   * - in-field tick or kick and an accepted run start, FUSE_CTRL or
       REPAIR_SEL write in one cycle
     - the write wins, the tick stays pending
   * - in-field tick during a run, repair phase, fuse programming, REPAIR_SEL
       read, power-on load or wrapper hold
     - held back until they end
   * - functional request to a memory between the rise of its grant and the
       fall of its request
     - a system error. Dropped by the collar once the memory is isolated

Error table
-----------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - APB access to an unmapped address
     - PSLVERR, no effect
   * - write to a protected register
     - PSLVERR or ERROR, no effect
   * - register request while the core is in reset, or core reset during a
       request
     - ERROR, no late or repeated access
   * - start refused (RUN_ERR 1 to 6)
     - PSLVERR or ERROR, nothing started
   * - SAFE, CLAMP or INTEST while a run is active on the cluster
     - controller aborted, WRAPPER_ABORT set
   * - abort
     - engine stops at the next op, spine drains, memories ABORTED
   * - memory weight above the budget
     - NOT_RUN
   * - diagnosis FIFO full
     - stop with STOP_ON_FAIL, else drop and count
   * - WDR_REG scan while an access is pending
     - not captured, not issued (first bit out 0)
   * - CAM overflow, including in mid-element
     - memory UNREPAIRABLE, its remaining sub-runs skipped, the batch's other
       memories go on
   * - spare found bad in the spare pass
     - spare never used
   * - no cover, or failed verify rerun
     - memory UNREPAIRABLE, segment restored
   * - abort or wrapper hold in the repair phase
     - memory ABORTED, segment restored before isolation ends
   * - fuse records do not fit
     - NO_ROOM and FUSE_ERR, nothing blown
   * - fuse read-back mismatch
     - VERIFY_ERR and FUSE_ERR, programming stops
   * - torn or bad-parity record at decode
     - skipped, SKIPPED set, decoding goes on
   * - record naming a memory without spares
     - skipped, BAD_INDEX and FUSE_ERR set, decoding goes on
   * - ``rst_n`` during fuse programming, also in mid-pulse
     - at most one torn record, skipped by later decodes
   * - in-field signature or ROM check mismatch
     - outcome FAIL, IFT_FAIL bit and interrupt, no FIFO entry, RESULT
       unchanged
   * - no grant within the grant wait
     - request withdrawn, outcome NOT_GRANTED
   * - in-field memory weight above the budget
     - outcome NOT_RUN, no request
   * - grant falls during an in-field test, or abort
     - test ends early with original contents (`Ending early`_), outcome
       PREEMPTED or ABORTED
   * - wrapper hold during the test pass of an in-field test
     - outcome LOST, memory kept isolated and request high until LOSS_ACK
   * - wrapper hold elsewhere in an in-field test
     - outcome ABORTED, memory released with original contents
   * - ``rst_n`` during an in-field test
     - ``ift_req`` falls with ``func_rst_n`` low, contents undefined

Power-on repair and func_rst_n
==============================

``func_rst_n`` stays low while ``rst_n`` is asserted. After the synchronized
release of ``rst_n`` the fuse controller reads the 64 words of the eFuse array,
decodes the records (`Fuse records`_) and applies each one to its memory's
repair segment. It then sets STATUS.REPAIR_READY and releases ``func_rst_n`` in
the same cycle. ``func_rst_n`` is released in every case, whatever the fuse
contents, so a bad fuse never hangs boot. A run start before REPAIR_READY is
refused with RUN_ERR 2, and FUSE_CTRL and REPAIR_SEL writes are refused.

The power-on load writes the segments without isolating the memories, because
``func_rst_n`` already holds their users. ``test_active`` stays low for the
clearing pass and for every segment access of the load, and the collars pass
functional requests to the macros as in functional use. The repair ports of
every repairable memory can change at any rising edge of ``clk`` from the
assertion of ``rst_n`` to the rise of ``func_rst_n``, and hold from then on
until the memory is next isolated. You must keep every user of the memories in
reset with ``func_rst_n``, or otherwise quiet, until ``func_rst_n`` rises. A
wrapper hold raises ``test_active`` of its cluster's memories during the load as
at any other time.

The load reads the 64 words
one after another and decodes each record one bit per cycle. It then applies a
record with good parity by one chain access, which reads the old segment and
writes the merged one. From the synchronized release of ``rst_n`` to the rise of
``func_rst_n`` it takes at most

``64 * (T + 4) + A * (3*L + 24) + 64 * S + 64 + C`` cycles,

where ``T`` is the eFuse read latency (4 cycles in the testbench's model, up to
16), ``A`` the number of records applied, ``L`` the segment length of each
applied record's memory, ``S`` the number of records skipped (torn, bad
parity or impossible) and ``C`` the clearing pass of the longest chain that
receives an applied record, ``N*L`` for a chain of ``N`` memories (0 when ``A``
is 0). Each applied record takes ``L + 16`` cycles to decode and one chain
access of at most ``2*L + 8`` cycles, because decoding waits for the access to
end. The first access of each chain waits for the chain's clearing pass after
reset, and the reads stop meanwhile. With a blank array and ``T = 4`` the bound
is 576 cycles. Each applied S72 record adds at most 156 cycles and each T128
record 117, and ``C`` is 352 for an S72 chain and 496 for a T128 chain of the
default build (44 and 31 in the reduced build). The bound holds for arrays
written by fuse programming, whose records follow one another from bit 0. A 0
bit between two records in one word costs one more cycle.

Repair
======

Memories of the S72 and T128 shapes carry spare rows and spare columns
(`Memory shapes`_). A run whose controller has CFG.REPAIR set finds the failing
cells of every failing memory, chooses spares for them, writes them into the
memory's repair segment and proves the repair by a rerun. Fuse programming
later makes the proven spares permanent. CFG.REPAIR of a cluster whose shape
has no spares reads 0 and ignores writes.

Repair segments and repair ports
--------------------------------

Each repairable cluster has one repair chain with one segment per memory, in the
cluster's memory order. A segment holds one field per spare, spare rows first:

.. list-table::
   :header-rows: 1

   * - bits of a field
     - name
     - meaning
   * - 0
     - VALID
     - the spare is in service and drives its repair port
   * - 1
     - PENDING
     - the spare is proven and not yet programmed into the fuses
   * - 2
     - TEST
     - the spare is a test mapping of the spare pass, or a tentative spare
       awaiting its verify rerun
   * - 3 and up
     - ADDRESS
     - physical row (9 bits on S72, 8 on T128) for a spare row, I/O index
       (7 bits) for a spare column

A segment is ``L`` bits long, 44 on S72 and 31 on T128. Its fields drive the
memory's repair ports directly, ``rr_valid[k]`` and ``rr_addr[k]`` from spare row
``k`` and ``cr_valid[j]`` and ``cr_io[j]`` from spare column ``j``. The ports change
only at the rising edge of ``clk``, while the memory is isolated (`Collar
isolation`_) or while ``func_rst_n`` is low, and stay static otherwise.

A field whose VALID is clear is out of service whatever its other bits hold. Two
such states are named:

.. list-table::
   :header-rows: 1

   * - VALID
     - PENDING
     - TEST
     - state
   * - 0
     - 0
     - 0
     - unused, or out of service for good (ADDRESS kept)
   * - 0
     - kept
     - 1
     - superseded, awaiting the verify rerun of the spare that replaces it
   * - 1
     - 0 or 1
     - 0
     - in service, PENDING set until the spare is in the fuses
   * - 1
     - 0
     - 1
     - test mapping of the spare pass, or tentative spare awaiting its verify

The chain is bit-serial. Each segment is a shift register with one bypass
multiplexer on the serial line and one clock gate, and only its VALID bits are
reset. An access (a read, or a read and a write of one memory's segment) is a
rotation of a ring made of the target memory's segment and a merge window of
``L`` bits, one bit per cycle for ``2*L`` cycles, one full turn. Every other
segment is bypassed and holds its bits and its ports. In the first ``L`` cycles
the segment shifts into the window and fills with zeros from the top, so the
target's repair ports carry shifting values and end out of service. In the
second ``L`` cycles the window shifts back into the segment, and the new bits of
a write are merged as they pass. The window holds the segment's old contents at
the end, which is what a read returns. An access takes at most
``2*L + 8`` cycles from request to completion. Outside the power-on load, the
unit that requested it keeps the target memory isolated until it completes. A
wrapper hold neither refuses nor delays a REPAIR_SEL read or fuse programming,
and the access isolates its memory as any other access does. The power-on load
applies every record to its memory, held or not, while ``func_rst_n`` is low.

After ``rst_n`` the chain clears every segment by shifting zeros through all of
them, ``N*L`` cycles for ``N`` memories, while ``func_rst_n`` is still low.
Every access waits for it. Reset clears the VALID bits at once, so no repair port
is driven valid while ``rst_n`` is asserted. The other bits are not reset, so
during the clearing pass the repair ports carry the shifting bits, and a
``rr_valid`` or ``cr_valid`` port can be high for some cycles before its
segment holds zeros.

Each repairable memory also has a pending flag outside its segment, set when a
write leaves a field with VALID and PENDING set and cleared when a write leaves
none. Fuse programming uses it to find the memories it must read.

For the macro, while ``rr_valid[k]`` is high every access to physical row
``rr_addr[k]`` uses spare row ``k`` instead, a lower ``k`` winning if two match.
While ``cr_valid[j]`` is high, data bit ``cr_io[j]`` of every word is stored in
spare column ``j``, a lower ``j`` winning likewise. Spare rows have the same
sense amplifiers and spare columns as the main array, and spare columns share
the word lines of every row, spare rows included. The cell where spare row
``k`` meets spare column ``j`` is therefore one cell of spare column ``j``.

The chain has one owner at a time. The controller owns it during a run, and the
fuse controller otherwise (power-on load, fuse programming, REPAIR_SEL reads). Fuse
programming and REPAIR_SEL reads isolate the memory whose segment they access
from the cycle before its first shift to the end of the access.
``test_active`` of the memory is then high and its user must be quiet, as for a
run. Fuse programming accesses only memories whose pending flag is set, which
are the memories repaired since the last power-on or programming. You must stop
the users of those memories before you start programming. Every other memory
stays in functional use throughout.

Repair phase
------------

A run with repair works in two phases for each batch. The batch first runs as
for pass/fail (`Scheduler and run control`_), all its memories at once, and that
run alone is the one that the test-time target measures. The batch's memories
then leave isolation, those that passed get PASS, and those that failed keep
TESTING. Then each failing memory of the batch, in ascending order, is repaired
alone in its cluster. The batch's weight stays reserved until the last of them
is done, so the repair phase is always within the budget. A batch that ended
early (abort, STOP_ON_FAIL fill, STOP_AT, a wrapper hold) gets no repair phase.

A memory's repair isolates it from the first step to the last and runs these
steps in order:

#. Read the segment. The spares with VALID set are used, the others unused.
#. Spare pass, first mapping, skipped when no spare is unused. Test-map every
   unused spare: unused spare rows in ascending ``k`` take the lowest physical
   rows that no used spare row serves, and unused spare columns in ascending
   ``j`` take the lowest I/Os that no used spare column serves. They are written
   with VALID and TEST set. Run the sub-runs of a pass.
#. Spare pass, second mapping, only when at least one spare row and at least one
   spare column are unused. Each test-mapped spare row moves to the next lowest
   physical row that no used spare row serves and the first mapping did not
   take, and each test-mapped spare column likewise to the next I/O. The
   sub-runs cover only the groups that hold a test-mapped spare column's I/O in
   either mapping (group sub-runs of those groups, then one-hot sub-runs inside
   those of them that failed). This reads the cells that the first mapping hides
   behind a crossing: a spare row's cells at the I/Os of the first mapping's
   spare columns, and a spare column's cells at the rows of the first mapping's
   spare rows.
#. Write the segment back as read in step 1.
#. Main pass. Run the sub-runs with the used spares in place, filling the fail
   CAM. An overflow ends the repair as UNREPAIRABLE and skips the remaining
   sub-runs.
#. If the CAM holds no fail cell, the fail did not reproduce. The memory ends
   FAIL with the not-reproduced flag (result code 10).
#. Redundancy analysis (`Redundancy analysis`_). Without a cover the memory ends
   UNREPAIRABLE.
#. Write the tentative segment: the new spares with VALID and TEST set, PENDING
   clear, and every superseded spare marked superseded (VALID clear, TEST set,
   PENDING and ADDRESS as read in step 1).
#. Verify rerun: one run of the algorithm over the whole word.
#. If the rerun passes, write the final segment: the new spares with VALID and
   PENDING set and TEST clear, and every superseded spare out of service for
   good (VALID, PENDING and TEST clear, ADDRESS kept). The memory ends REPAIRED.
   Otherwise write the segment back as read in step 1, which puts every
   superseded spare back in service with its PENDING bit as it was. The memory
   ends UNREPAIRABLE.

A pass runs sub-runs of the configured algorithm, order and background. The
first ``G`` sub-runs compare one group of eight I/Os each (``iosel`` set on bits
``8g`` to ``8g+7``, ``G`` being 9 on S72 and 16 on T128). Then, for every group
that failed, eight sub-runs compare one I/O each, in ascending I/O order. Every
failing read of a one-hot sub-run on I/O ``i`` gives one fail cell, the
physical row of the read's address and I/O ``i``. Cells therefore arrive
I/O-major, and within a sub-run in the order of the algorithm's reads, with
repeats. A sub-run is timed like a batch run, ENABLE excepted, and the memory
stays isolated between sub-runs.

The diagnosis FIFO, the failing-cycle count, STOP_ON_FAIL and STOP_AT apply to
the pass/fail batches only. Sub-runs and the verify rerun log nothing and count
nothing.

An abort (ABORT_ALL, ABORT[c]) or a wrapper hold on the cluster during any step
stops the sub-run at the next op. A chain access in progress completes. The
segment is then written back as read in step 1, which clears every test-mapped
and tentative spare and restores every superseded one, before the memory leaves
isolation and before BUSY falls. The memory ends ABORTED, and the batch's later
failing memories end FAIL. An abort that arrives during the final write of a
passing verify is the one exception to an exact write-back. Every flag returns
to its value of step 1, but the fields of the new spares keep their new ADDRESS
with VALID clear, because no copy of the old addresses is kept by then. The hold
may end while that chain access is still in progress. The cluster's other
memories then return to functional use at once, because their segments are never
part of the rotation and their repair ports do not move.

Fail CAM and spare records
--------------------------

Each repairable cluster has one fail CAM and one set of spare records beside
its controller, serving the memory under repair. The requirements ask for a
fail CAM per collar. It is built per cluster instead, because per-collar storage
(about 4,400 bits for 32 repairable memories) cannot fit the area target. The
feature stands. The CAM is sized so that every map that the memory's spares can
repair fits, and an overflow means the memory is unrepairable.

With ``R`` spare rows and ``C`` spare columns, the CAM has ``R + R*C`` row
entries, each holding a physical row, up to ``C`` failing I/Os and a must-repair
flag, and ``C`` column entries, each holding an I/O. It takes one fail cell per
cycle, back to back, and never stalls the engine.

* A cell on a must-repair row or column is dropped.
* A cell whose row has an entry adds its I/O to the entry's lowest free I/O
  slot, unless present.
* A row whose stored and new I/Os exceed ``C`` becomes must-repair and keeps no
  I/Os.
* An I/O held by row entries of more than ``R`` rows, this cell's row counted,
  becomes a must-repair column. It is removed from every row entry, and a row
  entry left with no I/O and no must-repair flag is freed. This is evaluated
  before a new row is refused.
* A cell of a new row takes the lowest free row entry.
* More must-repair rows than ``R``, more must-repair columns than ``C``, or a
  new row with no free entry is an overflow. Every later cell is ignored.

Both rules hold in any arrival order, so every map that the spares can repair
fits.

In the spare pass the cells go to the spare records instead. Let a spare row
``k`` serve physical row ``r`` and a spare column ``j`` serve I/O ``i`` (test
mapping or used spare). A fail cell (row, I/O) is attributed as follows:

.. list-table::
   :header-rows: 1

   * - cell
     - record
   * - on a row served by spare row ``k`` and an I/O served by spare column ``j``
     - forbidden pair ``(k, j)``, never used together
   * - on a row served by test-mapped spare row ``k``, other I/O
     - crossing I/O of spare row ``k``
   * - on an I/O served by test-mapped spare column ``j``, other row
     - crossing row of spare column ``j``
   * - anything else
     - ignored

A spare row records up to ``C`` distinct crossing I/Os and a spare column up to
``R`` crossing rows. One more makes the spare bad, and a bad spare is never
used.

Redundancy analysis
-------------------

The analysis uses the available spares, those unused and not bad. Each
must-repair row takes a spare row and each must-repair column a spare column.
The remaining available spares are then tried in every order of rows and
columns over the remaining fail cells, one cell per cycle in CAM entry order,
every order in parallel. A cell not yet covered takes the next spare of the
order. Every assignment of physical spares to the chosen lines is checked. An
assignment is rejected when

* a new spare row has a crossing I/O that no spare column in service after the
  repair serves, or a new spare column has a crossing row that no spare row
  in service after the repair serves,
* two spares in service after the repair form a forbidden pair.

Before an assignment is rejected for an uncovered crossing line, the analysis
tries to serve that line with a spare that the assignment leaves free: a spare
column on a crossing I/O of a new spare row, or a spare row on a crossing row of
a new spare column. Each distinct uncovered line takes one serving spare, also
when two new spares share it. Where there is a choice, the free spare with the
lower index is tried first. A serving spare joins the assignment only if the
assignment with it passes both checks above. Its own crossing lines must be
covered by a line of the order, a must-repair line, another serving spare or a
used spare kept in service, and
it must form no forbidden pair. An assignment that needs serving spares is
accepted with them, and they are written like the other new spares.

Within a covering order the first accepted assignment wins, and an order whose
assignments are all rejected hands over to the next order, so the result
depends only on the CAM contents and the records. A new spare on
a line that a used spare serves supersedes that spare (step 8 of `Repair
phase`_). Orders are taken with rows before columns. Within an order, the new
and serving spares of one kind take their lines with the lower spare index on
the lower line, and the candidate assignments are tried one per cycle in the
order new rows, new columns, serving rows, serving columns. A new spare that
forms a forbidden pair with a used spare rejects the assignment. The analysis
does not move a used spare to another physical spare to avoid such a pair,
although exhaustive search counts that as a repair.

``make bira`` runs the analysis on two sets of 2,000 random repairable maps per
shape against exhaustive search: maps whose defects fall on the main array and
the spares in proportion to their cell counts, and maps with at least one defect
on a spare. Each set must repair at least 99.5%, and every miss is printed.

Repair time
-----------

The repair of one memory takes at most

``S * (k*W + 8*(E+2) + P) + 6 * (2*L + 8) + 256`` cycles,

where ``S`` is the number of sub-runs of all passes plus one for the verify
rerun, ``k``, ``W`` and ``E`` are as in `Test time`_, ``P`` is the summed pause
length of the algorithm and ``L`` the segment length. The middle term covers the
six chain accesses of a repair (read, first and second mapping, write-back,
tentative write, final write or restore), and the constant covers the analysis.
The ``8*(E+2)`` of each sub-run carries its element transitions and the step to
the next sub-run. A pass with ``F`` failing groups has ``G + 8*F``
sub-runs. One failing cell outside the second mapping's group costs
``2*(G + 8) + 1 + 1`` runs (two passes, a second mapping over one group, the
verify rerun), and a dead word line, which fails every group of every pass,
``2*(G + 8*G) + (1 + 8) + 1``.

Fuse records
------------

Fuse data is a list of records without a header, read in ascending bit order.
Bits before a record that are 0 are skipped. A record is:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - value
   * - START
     - 1
     - 1
   * - COMMIT
     - 1
     - 1 once the record is complete
   * - INDEX
     - 6
     - global memory index, least significant bit first
   * - MASK
     - ``R + C``
     - one bit per spare, rows first, set for each spare the record names
   * - ADDRESS
     - 9 or 8 per named row, 7 per named column
     - the spare's address, least significant bit first, in mask order
   * - PARITY
     - 1
     - makes the number of ones in INDEX, MASK, ADDRESS and PARITY odd

The longest record (S72, four spares) is 45 bits. A record whose START is set
but whose COMMIT is not is torn. A committed record whose INDEX names no memory
with spares is impossible. The decoder skips 45 bits from the START of a torn or
impossible record, and skips a committed record with bad parity by its length.
A torn or bad-parity record sets FUSE_STATUS.SKIPPED, and an impossible one sets
FUSE_STATUS.BAD_INDEX and IRQ_STATUS.FUSE_ERR. Decoding goes on after each.

A record is applied to its memory's segment. Each named spare gets VALID set,
its address, and PENDING and TEST clear. Any other spare of the same kind that
serves the same line is taken out of service. A spare taken out of service,
here or by a supersede in the repair phase, keeps its ADDRESS with VALID clear,
and REPAIR_DATA shows it so. Records are applied in order, so
a later record overrides an earlier one on the same spare or line, which
reproduces the supersede rule, and the decoded contents equal the merged
repair.

Fuse programming
----------------

A write of FUSE_CTRL.PROGRAM starts programming. It is refused (PSLVERR or
ERROR) while a run is active, while FUSE_BUSY is set, and before REPAIR_READY.
A run start during programming is refused with RUN_ERR 3. STATUS.FUSE_BUSY is
high until programming ends.

The controller first decodes the array again to find the append point, the bit
after the last record (a torn or impossible record counting 45 bits). This
decode sets BAD_INDEX and FUSE_ERR again for an impossible record. It then reads
the segment of every memory whose pending flag is set (`Repair segments and
repair ports`_), and only those, and forms one record per such memory naming its
spares that are VALID and PENDING, in ascending global index. Every other memory
stays in functional use during programming, and no segment but those is ever
rotated. A memory being read or written is isolated, with ``test_active`` high,
from the cycle before its first shift until its access ends. If the
records do not fit between the append point and bit 2,047, it sets NO_ROOM and
FUSE_ERR and blows nothing. Otherwise, for each record: blow START, then every
one bit of INDEX, MASK, ADDRESS and PARITY in ascending order, read the record
back and compare, blow COMMIT, read it back, then clear the PENDING bits of the
spares it names. A mismatch sets VERIFY_ERR and FUSE_ERR and stops. At the end
FUSE_DONE is set. No bit is programmed twice, and a bit that reads 1 is never
programmed. FUSE_STATUS.USED gives the append point after programming, or after
the power-on decode.

A reset during programming leaves at most one torn record, which the next
decode skips, and the next programming appends beyond it. A ``rst_n`` that is
asserted during a program pulse cuts the pulse short, and whether that bit
blows depends on the macro. The block makes no assumption about it, and either
outcome decodes safely:

.. list-table::
   :header-rows: 1

   * - bit of the cut pulse
     - reads 1 afterwards
     - reads 0 afterwards
   * - START
     - torn record, skipped
     - no record there, the next programming starts its record at that bit
   * - INDEX, MASK, ADDRESS or PARITY
     - torn record, skipped
     - torn record, skipped
   * - COMMIT
     - complete record, applied by the power-on load, because COMMIT is pulsed
       only after the record has read back correctly
     - torn record, skipped

A bit that reads 0 counts as intact, so a later programming may pulse it again.
The reset clears every segment, PENDING bits included, and the power-on load
rebuilds the segments from the committed records alone, so the spares of a torn
record are lost until a later run with repair finds them again.

In-field test
=============

A build with ``INFIELD`` set to 1 tests its memories while the chip runs. The
in-field sequencer in the core borrows one idle memory at a time from the system
through the handshake on ``ift_req`` and ``ift_gnt`` (`In-field handshake
ports`_), tests it on the memory's own controller with fixed settings, and
hands it back. An SRAM is tested by transparent March C- with signature
prediction and holds exactly its original words afterwards. A ROM is tested by
ROM read and its signature check. Software sets the period and the eligible
memories, and learns of a failing memory from its sticky fail bit and an
interrupt.

The in-field test keeps its results apart from those of the other runs. It
writes no diagnosis FIFO entry, counts no failing cycle, and leaves the RESULT
registers, STATUS, RUN_ERR, DIAG_STATUS, READOUT_DATA, REPAIR_STATUS and
IRQ_STATUS bits 9 to 0 as they were, so the results of the last boot or
manufacturing run stay readable. CTRL_STATUS.STATE and ELEMENT show the in-field
batch, and CTRL_STATUS.BUSY and STATUS.BUSY stay low. The controller's registers
can be written during an in-field test, which does not use them. A memory that fails in the field is not repaired
there. You repair it at the next boot-time run with CFG.REPAIR.

Handshake
---------

Memory ``m`` (global index) has its own ``ift_req[m]`` and ``ift_gnt[m]``. The
block samples ``ift_gnt[m]`` at every rising edge of ``clk``, and "sampled high"
below means the value of the grant at such an edge. A test takes four phases:

#. The block raises ``ift_req[m]`` at an edge at which it samples
   ``ift_gnt[m]`` low.
#. Once the system has stopped accessing memory ``m``, it raises
   ``ift_gnt[m]``. The first edge after the rise of the request at which the
   block samples the grant high is the grant edge ``G``.
#. The block isolates the memory, tests it and restores it. ``test_active[m]``
   rises after ``G`` and falls at least one edge before the request falls.
#. The block drops ``ift_req[m]``. The fall hands the memory back with every
   word as it was when the grant rose. The system then drops ``ift_gnt[m]``
   and may access the memory again.

From the edge at which the system raises ``ift_gnt[m]`` while the request is
high until the edge at which ``ift_req[m]`` falls, memory ``m`` must stay idle,
whatever the grant does in between. The collar drops functional requests only
while ``test_active[m]`` is high, so a request between the rise of the grant
and the isolation would reach the macro. It is a system error, and the
testbench's checker flags every functional request in that window.

The grant wait ``WAIT`` (IFT_WAIT, 0 acts as 1) bounds the wait for the grant
in cycles. If the request rises at edge ``R``, the block takes a grant sampled
high at any of the edges ``R + 1`` to ``R + WAIT``. If it samples the grant low
at all of them, ``ift_req[m]`` falls at edge ``R + WAIT`` and the test ends
NOT_GRANTED, so a request that is not granted stays high for exactly ``WAIT``
cycles. The sequencer then waits for the next tick.

.. list-table:: Ordering rules
   :header-rows: 1

   * - case
     - block
   * - grant high when the request is due (grant before request)
     - The request is held back, and it rises at the first edge at which the
       block samples the grant low. A grant that was high before the request
       is never taken as a grant. If the grant is still high at the edge
       ``P + WAIT``, ``P`` being the edge at which the memory was picked
       (`Ticks and memory choice`_), the test ends NOT_GRANTED without a
       request.
   * - grant rises while the request is low, also at the edge at which the
       request falls
     - ignored. You must drop it before the block can request that memory
       again.
   * - grant falls after ``G`` while the request is high (preemption), also
       one cycle after ``G``
     - The test ends early (`Ending early`_). The memory stays idle until
       ``ift_req[m]`` falls.
   * - grant rises again after a preemption, before the request falls
     - ignored, the test still ends early
   * - ``rst_n`` asserted with the request high
     - ``ift_req`` is reset asynchronously and falls with ``func_rst_n``. This
       fall does not mean that the memory was restored. A memory that was in
       the test pass holds some inverted words.

Ticks and memory choice
-----------------------

While IFT_CTRL.ENABLE is set and IFT_PERIOD is not 0, the period timer makes a
tick every ``PERIOD * 16384`` cycles. The timer restarts at the edge at which
ENABLE is set and at every write of IFT_PERIOD, and the first tick comes
``PERIOD * 16384`` cycles after that edge. A write of IFT_CTRL with KICK set
asks for one test at once, and has an effect only while ENABLE is set (set by
the same write included). A tick or a kick makes a test request pending. At
most one is pending, and a tick or kick that finds one pending is merged into
it. Clearing ENABLE drops a pending request and stops the timer, and a test in
progress runs to its end.

A pending request is taken at the next edge unless something holds it back. It
is held back while any of these is in progress: a run with its repair phases (STATUS.BUSY not 0,
or a start accepted in the cycle before), fuse programming, a REPAIR_SEL read,
the power-on load (STATUS.REPAIR_READY low), a wrapper hold on any cluster, or
an in-field test (IFT_STATUS.BUSY). Run starts, FUSE_CTRL and REPAIR_SEL writes
and pending requests are arbitrated in one place, in the register access cycle.
A start or a FUSE_CTRL or REPAIR_SEL write that is accepted in the cycle in
which a request could be taken wins, and the request stays pending. So a
controller or a repair chain never has two owners.

IFT_STATUS.BUSY rises at the edge ``T`` at which the request is taken. The
sequencer then looks for the next memory whose IFT_ELIG bit is set, examining
one memory per cycle. It starts at the memory after IFT_STATUS.MEMORY, wraps
from the last memory of the build to memory 0, and examines IFT_STATUS.MEMORY
itself last. Before the first test after ``rst_n`` (IFT_STATUS.OUTCOME 0) it
starts at memory 0. The memory found after skipping ``j`` others is picked at
edge ``P = T + 1 + j``, where IFT_STATUS.MEMORY takes its index and
IFT_STATUS.OUTCOME reads 0 until the test ends. If no memory is eligible, BUSY
falls at edge ``T + NM`` and nothing else changes.

The test is a batch of the picked memory alone on its controller. No run can
be active during an in-field test, so the memory is admitted when its weight
alone is at most BUDGET. A memory whose weight exceeds BUDGET ends NOT_RUN at
edge ``P`` without a request. Otherwise the request rises at edge ``P + 1``
when the block samples the grant low there. The plan of record admitted the
memory through the scheduler. The sequencer checks the weight itself, which
gives the same admission and leaves the scheduler and the RESULT registers out
of the in-field test.

Transparent mode
----------------

In a build with ``INFIELD`` at 1, every SRAM collar has a second return line
beside its fail line, with the same delay, so both reach the controller's
return register ``L + 3`` cycles after the op was issued (`Collar
latencies`_). The spine command TRANSPARENT (command 4, `Spine op word`_) makes
the named collar join the batch in transparent mode, isolated as by ENABLE.
RELEASE_ALL ends the mode. In transparent mode a collar changes two things.

* A READ returns two bits of the word that the macro returned, in the read's
  slot: the parity (XOR) of the whole raw word on the fail line, and bit 0 of
  the raw word on the second line. The raw word is the 72-bit codeword on S72,
  read past the decoder, so the contents need not be valid codewords. There the
  parity can be taken as the XOR of the decoder's syndrome bits, which equals
  the codeword's parity because every column of the code has odd weight.
* A WRITE writes the complement of the macro's read data in the cycle in which
  the write is on the macro port, which is the data of the read on the port one
  cycle earlier. The S72 collar writes all 72 bits raw through the test
  multiplexer, and the T128 collar sends the read port's data, inverted, to the
  write port. The op's X and Y values are ignored.

The expected word is unknown in an in-field test, so the collar compares
nothing. Outside transparent mode the second line is 0. ROM collars have no
second line and ignore TRANSPARENT. In a build with ``INFIELD`` at 0 the second
line and every transparent function are absent, and command 4 has no effect.

Transparent March C-
--------------------

An SRAM is tested by transparent March C- (TMC-), a fixed program of ten
elements in two passes over the same element and address sequence. The
prediction pass reads alone and leaves the memory unchanged. In the test pass
each ``w~`` writes the complement of the word its read has just returned, so
every word is inverted four times. The array holds its original words again
after elements 6 and 8 and at the end.

.. list-table::
   :header-rows: 1

   * - element
     - pass
     - element word
     - ops
     - a read sees
   * - 0
     - prediction
     - ``20'h04000``
     - ⇑(r)
     - original word
   * - 1
     - prediction
     - ``20'h04000``
     - ⇑(r)
     - original word, bit 0 of its stream inverted
   * - 2
     - prediction
     - ``20'h24000``
     - ⇓(r)
     - original word
   * - 3
     - prediction
     - ``20'h24000``
     - ⇓(r)
     - original word, bit 0 of its stream inverted
   * - 4
     - prediction
     - ``20'h04000``
     - ⇑(r)
     - original word
   * - 5
     - test
     - ``20'h0800C``
     - ⇑(r, w~)
     - original word
   * - 6
     - test
     - ``20'h0800C``
     - ⇑(r, w~)
     - inverted word
   * - 7
     - test
     - ``20'h2800C``
     - ⇓(r, w~)
     - original word
   * - 8
     - test
     - ``20'h2800C``
     - ⇓(r, w~)
     - inverted word
   * - 9
     - test
     - ``20'h44000``
     - ⇑(r)
     - original word

The element words use the microcode of `Microcode and algorithms`_, where
``w~`` is a WRITE with INVERT set. The run uses fast-row order and no pause,
with 14 ops per address over 10 elements. It takes none of the controller's
registers (CFG, PAUSE, DIAG_START, STOP_AT). TMC- has no CFG.ALGO value, so a
start by software or over a wrapper cannot select it. Element indices in this
part count from 0 as in the diagnosis FIFO, so the test pass's elements 1 to 5
of the plan of record are elements 5 to 9 here.

Signatures
----------

The sequencer has two 32-bit signature registers, the predicted signature and
the actual one, both cleared at the launch. Each takes the two bits of a read
as two serial steps, the parity first and then bit 0. One step with input bit
``b`` uses the polynomial ``x^32 + x^22 + x^2 + x + 1`` of the ROM MISR in
internal-XOR form:

``sig <= {sig[30:0], 1'b0} ^ (sig[31] ? 32'h0040_0007 : 32'h0) ^ {31'b0, b}``

The predicted signature takes every read of the prediction pass, with bit 0
inverted for the reads of elements 1 and 3. Those are the reads whose partners
in the test pass (elements 6 and 8) read the inverted word. Every word width is
even, so the inversion leaves the parity unchanged. The actual signature takes
every read of the test pass as returned. A test that runs to its end passes
when the two signatures are equal and fails otherwise. A fault that changes one
bit of a read changes its parity, and a fault that inverts a whole word changes
bit 0.

A fault-free memory therefore gives the same stream in both passes, read by
read. The reference model computes both signatures from the memory's contents
and its faults.

ROM in-field test
-----------------

A ROM is tested by ROM read (`ROM runs`_) with the ENABLE command and the
SIGCHECK after the last read, and without a prediction pass. It passes when the
check matches ``ROM_SIGNATURE`` and fails otherwise. The check writes no FIFO
entry.

Outcomes
--------

Every test that picks a memory ends with one outcome in IFT_STATUS.OUTCOME, and
IFT_STATUS.MEMORY names the memory.

.. list-table::
   :header-rows: 1

   * - code
     - outcome
     - meaning
     - interrupt
   * - 0
     - NONE
     - no test has ended since ``rst_n``, or a test is in progress
     - 
   * - 1
     - PASS
     - the test ran to its end and the signatures (or the ROM check) matched
     - 
   * - 2
     - FAIL
     - the test ran to its end and the signatures (or the ROM check)
       differed. IFT_FAIL bit ``m`` is set.
     - IFT_FAIL
   * - 3
     - NOT_GRANTED
     - no grant within the grant wait
     - IFT_OTHER
   * - 4
     - PREEMPTED
     - the grant fell before the test ended
     - IFT_OTHER
   * - 5
     - ABORTED
     - an abort, or a wrapper hold outside the window of LOST, ended the test
     - IFT_OTHER
   * - 6
     - LOST
     - a wrapper hold ended the test while words may be inverted
     - IFT_OTHER
   * - 7
     - NOT_RUN
     - the memory's weight exceeds BUDGET
     - IFT_OTHER

A test ends at the edge at which its request falls, or when it raised none, at
the edge at which it ended NOT_RUN or NOT_GRANTED. The outcome, the fail bit,
COUNT and the interrupt are recorded at that edge, and BUSY falls there. A LOST
test is recorded at the edge at which its controller ends the batch, and BUSY
falls only after LOSS_ACK. A test that ends early checks nothing, and its
outcome says why it ended.

Ending early
------------

A preemption is a grant sampled low at an edge ``Q`` after ``G`` while the
request is high. An abort is a write of RUN_CTRL with ABORT_ALL, or with ABORT
of the controller of the memory under test, performed after the pick and before
the controller ends the batch. An abort during the search has no effect. An
abort before ``G`` ends the test ABORTED at once, and
a raised request falls one edge after the edge at which the write is performed.
A preemption or an abort after ``G`` sends a stop to the controller, which
stops as follows.

.. list-table::
   :header-rows: 1

   * - the controller sees the stop
     - the test
   * - during setup, the prediction pass, or before the first op of element 5
     - ends at the next op
   * - from the first op of element 5 to the end of element 8
     - runs on unchecked to the end of element 6 or 8, whichever comes first,
       where the words are original, and then ends
   * - in element 9, or on a ROM
     - ends at the next op
   * - after the last op of the test was issued
     - runs to its end, and the outcome is PASS or FAIL

"Ends at the next op" means that the controller issues no read or write from the
cycle in which it sees the stop, drains the spine and sends RELEASE_ALL. The
words of the memory are then its original ones. ``ift_req[m]`` falls at most
``4W + 32`` cycles after ``Q`` on an SRAM of ``W`` words and at most 32 cycles
after ``Q`` on a ROM, counted from the edge ``Q``, or from the edge at which
the abort write is performed, to the edge at which the request falls. The outcome is PREEMPTED or ABORTED as the
stop's first cause was. A stop after the test's last op leaves the outcome PASS
or FAIL.

A wrapper hold (WS_SAFE, WS_CLAMP or WS_INTEST) on the memory's cluster stops
the controller as for any batch (`Scheduler and run control`_) and drops the ops
that have not reached the collar, which can leave words inverted in the test
pass. The window of LOST runs from the cycle in which the first WRITE of
element 5 is in the controller's issue register until ``L - 1`` cycles after the
last WRITE of the test was there, and the controller sees the hold in the same
cycle as the sequencer.

* A hold seen in that window ends the test LOST. From the edge after the hold
  is seen, the sequencer keeps the memory isolated on its own
  (keep-isolated), so ``test_active[m]`` stays high after RELEASE_ALL and after
  the hold ends, and ``ift_req[m]`` stays high. IFT_STATUS.LOST and BUSY stay
  set. You acknowledge the loss by writing IFT_CTRL.LOSS_ACK. The keep-isolated
  signal falls at the edge at which that write is performed, ``test_active[m]``
  one edge later
  unless the wrapper still holds the cluster, and ``ift_req[m]`` one edge after
  that. BUSY and LOST then fall. The words of the memory are undefined, and you
  must rewrite them before you use them.
* A hold seen before the window, after it, or during a ROM test ends the test
  ABORTED, and the request falls as after any early end. The memory's words are
  original. If the hold still lasts, ``test_active[m]`` stays high because of
  it, so the request can fall while the memory is held.
* A hold on the memory's cluster that the sequencer sees after the pick and
  before ``G`` ends the test ABORTED at once, and a raised request falls at the
  next edge.

LOSS_ACK has no effect when LOST is clear. A preemption, an abort or a grant
change while LOST is set is ignored. ``rst_n`` ends every in-field test at
once, as given in the ordering rules. The plan of record let a loss end at
once with the request's fall, which would hand back a partly inverted memory
as intact.

In-field test time
------------------

An SRAM test has ``k = 14`` ops per address over ``E = 10`` elements, so it
ends within ``14W + 8*11`` cycles, and a ROM test within ``2W + 8*3`` cycles,
as measured for the other runs (`Test time`_): from the controller's first read
to the edge at which the controller ends the batch, the drain and RELEASE_ALL
included. The handshake, the search and the setup commands come before that
window. Every read of the prediction pass follows the one before it without an
idle cycle, and both bits of a read return in its own slot.

In-field registers
------------------

The in-field registers sit at offsets 0x0E0 to 0x0FC (`Global registers`_). None
is protected, and a write takes effect at once except as stated here.

* IFT_CTRL. ENABLE starts and stops the in-field test (`Ticks and memory
  choice`_). KICK and LOSS_ACK act when written as 1 and read 0.
* IFT_PERIOD. PERIOD is in units of 16,384 cycles (36.4 us at 450 MHz). 0 stops
  the ticks, so only kicks start tests.
* IFT_WAIT. WAIT is the grant wait in cycles. A write takes effect at the next
  pick.
* IFT_ELIG0 and IFT_ELIG1. Bit ``m`` makes memory ``m`` eligible. Bits of
  memories that the build does not have read 0 and ignore writes.
* IFT_FAIL0 and IFT_FAIL1. Bit ``m`` is set when a test of memory ``m`` ends
  FAIL and stays set until you write 1 to it. A set and a clear in one cycle
  leave it set.
* IFT_STATUS. BUSY is high from the take to the end of the test (`Outcomes`_).
  LOST is high while a loss waits for LOSS_ACK. OUTCOME and MEMORY give the last test.
  COUNT counts the tests that ended PASS or FAIL and wraps from 65535 to 0.

While BUSY is set, a run start is refused with RUN_ERR 6, and FUSE_CTRL and
REPAIR_SEL writes are refused (PSLVERR or ERROR). These writes do not set
RUN_ERR, as the other refusals of FUSE_CTRL do not, although the plan of record
gave the cause for fuse programming too. You read IFT_STATUS.BUSY instead.

Builds without in-field test
----------------------------

In a build with ``INFIELD`` at 0, and in Lean, offsets 0x0E0 to 0x0FC answer as
unmapped addresses, BUILD.INFIELD and bits 10 and 11 of IRQ_STATUS and
IRQ_ENABLE read 0, RUN_ERR never takes 6, ``ift_req`` is 0 and ``ift_gnt`` is
ignored. None of the in-field logic is built, so the area of the default builds
is unchanged.

Lean variant
============

``wm_mbist_lean`` is the variant for memories that are tested but not repaired.
It has the TAP, one WSP per cluster, the controllers, scheduler, diagnosis and
collars of the Full variant, ROM collars and ROM read included, and no APB, fail
CAM, redundancy analysis, repair chain, fuse controller, repair ports, eFuse
port or in-field test (`Builds without in-field test`_). Its IDCODE is
``32'h1574_E001`` and BUILD.FULL reads 0. Software reaches
its registers through WDR_REG only. The registers FUSE_CTRL, FUSE_STATUS,
REPAIR_SEL, REPAIR_DATA0, REPAIR_DATA1 and REPAIR_STATUS do not exist in Lean
and answer as unmapped addresses, and CFG.REPAIR reads 0 and ignores writes.
STATUS.REPAIR_READY and ``func_rst_n`` rise together three ``clk`` cycles after
the synchronized release of ``rst_n``, when the registered copies of the wrapper
modes carry the wrappers' state. A wrapper hold kept across a core reset
therefore isolates its memories before the first functional access after the
reset, and a run start before REPAIR_READY is refused with RUN_ERR 2. Full needs
no such wait, because its ``func_rst_n`` and REPAIR_READY wait for the power-on
load. STATUS.FUSE_BUSY reads 0, and IRQ_STATUS.UNREPAIRABLE, FUSE_DONE and
FUSE_ERR are never set. Its ports are those of the Full top less the APB, eFuse,
repair and in-field handshake ports, so it keeps the R32 port group and the ``ROM_SIGNATURE``
parameter.

Lean is shipped in the two builds of the Full variant (`Build parameters`_). Its
default build keeps the four clusters of the Full default, so the areas of the two
variants differ only by the logic that Lean omits. The spare rows and columns of
its S72 and T128 memories are left unused. A product whose memories have no spares
sets its own cluster list through the same parameters. The reduced build has one
memory of each of the four shapes, the ROM included, as in Full.
