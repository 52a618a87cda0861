Firth-J2K interface specification
=================================

Firth-J2K reads planar frames from DRAM and writes JPEG 2000 Part 1 codestreams
into per-channel output rings in DRAM, for up to eight channels. Software
configures each channel through registers, queues frames with descriptors and
collects a completion entry for each frame. This document gives everything that
is visible at the block's ports: the signals, the registers, the DRAM formats,
the codestream and the rules that apply where requests meet. The reference
model and the tests are written from it.

Ports
-----

The block has one clock and one reset. All other ports are synchronous to
``clk``.

.. list-table::
   :header-rows: 1
   :widths: 25 8 10 57

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 575 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axil_aw*``
     - in/out
     - 
     - AXI4-Lite write address: ``awvalid``, ``awready``, ``awaddr[15:0]``, ``awprot[2:0]``
   * - ``s_axil_w*``
     - in/out
     - 
     - AXI4-Lite write data: ``wvalid``, ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``
   * - ``s_axil_b*``
     - in/out
     - 
     - AXI4-Lite write response: ``bvalid``, ``bready``, ``bresp[1:0]``
   * - ``s_axil_ar*``
     - in/out
     - 
     - AXI4-Lite read address: ``arvalid``, ``arready``, ``araddr[15:0]``, ``arprot[2:0]``
   * - ``s_axil_r*``
     - in/out
     - 
     - AXI4-Lite read data: ``rvalid``, ``rready``, ``rdata[31:0]``, ``rresp[1:0]``
   * - ``m_axi_aw*``
     - out/in
     - 
     - AXI4 write address: ``awvalid``, ``awready``, ``awid[5:0]``, ``awaddr[31:0]``, ``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``
   * - ``m_axi_w*``
     - out/in
     - 
     - AXI4 write data: ``wvalid``, ``wready``, ``wdata[127:0]``, ``wstrb[15:0]``, ``wlast``
   * - ``m_axi_b*``
     - in/out
     - 
     - AXI4 write response: ``bvalid``, ``bready``, ``bid[5:0]``, ``bresp[1:0]``
   * - ``m_axi_ar*``
     - out/in
     - 
     - AXI4 read address: ``arvalid``, ``arready``, ``arid[5:0]``, ``araddr[31:0]``, ``arlen[7:0]``, ``arsize[2:0]``, ``arburst[1:0]``
   * - ``m_axi_r*``
     - in/out
     - 
     - AXI4 read data: ``rvalid``, ``rready``, ``rid[5:0]``, ``rdata[127:0]``, ``rresp[1:0]``, ``rlast``
   * - ``irq``
     - out
     - 8
     - One level interrupt per channel

The AXI4 master has no lock, cache, protection, QoS or user signals. The
interconnect drives them with its defaults. ``awprot`` and ``arprot`` of the
slave are ignored.

Reset
-----

``rst_n`` resets the whole block and is sampled at the rising edge of ``clk``.
From the first rising edge of ``clk`` at which it is low, and as long as it
stays low, every valid and ready output of both AXI ports is low and ``irq``
is low, so no transfer is accepted or started. The master port's valids come
straight from flops, so no path runs from ``rst_n`` to them. The AXI interconnect and
the DRAM model must be reset together with the block, because transactions in
flight are forgotten.

After reset every register holds its reset value, every queue is empty, no
pending configuration copy exists, both frame contexts of every channel are
free, every output-ring pointer is zero and every adapted slope threshold is
zero. RAM contents survive reset, but the block never reads a RAM word before
writing it. ``awready``, ``wready`` and ``arready`` of the slave may stay low
in the first cycle after ``rst_n`` rises. An access presented in that cycle is
accepted no later than the following cycle and is performed on the reset
state. The master's ``rready`` and ``bready`` are high from the second cycle
after ``rst_n`` rises.

Register interface
------------------

The AXI4-Lite slave performs one access at a time. Write address and write data
are accepted independently and in either order, possibly in different cycles.
The write is performed once both are held, and ``bvalid`` follows. A read is
accepted when no read is outstanding. If a complete write and a read are both
waiting in the same cycle, the write is performed first, so the read returns
the written value. A new write is not accepted until the previous write
response has been taken, and a new read not until the previous read data has
been taken.

Address bits 1:0 are ignored. Byte strobes apply to every register that holds
a value, ``INT_STATUS`` included, where only strobed bytes are cleared.
Writes to ``WO`` registers act on any write, whatever the strobes, and take
their fields from ``wdata``. A write of ``OUT_RING_BASE`` or
``OUT_RING_SIZE`` clears the ring pointers even with no strobe set. Only the
fields of the register tables are stored. Other bits read as zero, and frame
contexts hold the field bits only. Writes to ``RO`` registers and to unmapped
offsets are ignored with response OKAY. Reads of ``WO`` registers and of
unmapped offsets return zero with OKAY. The head-entry registers
(``COMPL_TAG`` to ``COMPL_STATUS``) read zero while the completion queue is
empty.

A write answered with SLVERR has no effect. The cases are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - SLVERR when
   * - ``DESC_PUSH``
     - the channel's descriptor queue holds four descriptors, or ``APPLY`` is
       set while the channel's pending copy is still unused
   * - ``COMPL_POP``
     - the completion queue is empty
   * - ``RWL`` registers
     - ``CH_CTRL.ENABLE`` is set or ``CH_STATUS.BUSY`` is set. ``BUSY`` is
       set while the channel has frames in flight and while one of its frame
       starts is being taken.
   * - ``OUT_RING_RDPTR``
     - the new value is not a multiple of 16 or not below ``OUT_RING_SIZE``

.. include:: registers.rst

Channel operation
-----------------

A channel is configured by writing its shadow registers (access ``RWS``), its
scratch rings and its output ring, and is then enabled with
``CH_CTRL.ENABLE``. Software queues a frame by writing the descriptor staging
registers and then ``DESC_PUSH``. The push copies the staging registers into
the tail of the channel's four-entry descriptor queue. With ``APPLY`` set it
also copies every shadow register into the channel's pending copy.

A frame starts when the block takes the head descriptor of an enabled channel.
This happens only while the channel has a free frame context (two per channel)
and while its completion entries in use plus its frames in flight are fewer
than four. At the start:

1. The head descriptor is popped.
2. If it was pushed with ``APPLY``, the pending copy becomes the channel's
   active configuration and the pending copy is free again. If
   ``CFG_THRESHOLD.LOAD`` is set in it, the adapted threshold is loaded from
   ``CFG_THRESHOLD.VALUE``, unless the frame fails the check of step 4: a
   frame rejected with CONFIG loads nothing, and the updates from earlier
   frames still apply to later ones.
3. The active configuration, the ring registers, the descriptor and the
   channel's frame sequence number (a 32-bit count of the channel's frame
   starts since reset, from zero) are copied into the frame context
   (the table of frame-context words above). Every unit takes its settings for
   the frame from this snapshot and never from the live registers.
4. The configuration is checked (see Errors). A failing frame writes nothing
   and completes with status CONFIG.

Writes to shadow registers after a push never affect frames already queued.
Before the first ``APPLY`` the active configuration is the reset value of the
shadow registers. Clearing ``CH_CTRL.ENABLE`` stops new frames from starting.
Frames in flight run to completion, and queued descriptors stay queued.

Every started frame produces exactly one completion entry. The entries of a
channel are pushed in the order in which its frames finish. A frame rejected
with CONFIG finishes at its start, so its entry can precede the entries of
earlier frames that are still in flight. The tag identifies the frame.

``COMPL_STATUS.VALID`` shows that the head entry is valid, and ``COMPL_POP``
removes it. ``COMPL_LENGTH`` is zero unless the status is OK. ``COMPL_OFFSET``
is the ring offset where the codestream starts (for a frame that wrote nothing,
the write pointer at its completion).

Interrupts
----------

``INT_STATUS`` holds sticky event bits. ``DONE`` is set with every completion
entry, ``CONFIG``, ``BUDGET``, ``AXI`` and ``RING`` with the entry of a frame
that ended with that status, and ``CODER_OVERFLOW`` and ``CLIP`` when the
condition is detected and again with the completion entry of a frame that had
it. A frame has CLIP when a coefficient of one of its tiles was clipped by the
quantizer or saturated in the 9/7 transform. Its completion entry shows CLIP
whatever the status, except CONFIG, for which no tile is transformed. Writing
one to a bit clears it. ``irq[c]`` is high
while any bit of channel c's ``INT_STATUS`` is set together with its
``INT_ENABLE`` bit. ``irq`` is registered, so it follows a change of the
status or enable one cycle later.

Output ring
-----------

Each channel writes its codestreams into its output ring, a region of
``OUT_RING_SIZE`` bytes at ``OUT_RING_BASE``. ``OUT_RING_WRPTR`` and
``OUT_RING_RDPTR`` are byte offsets from the base. Equal pointers mean the ring
is empty. The block uses the base and size from the frame context and ignores
bits 3:0 of both. Each codestream starts on a 16-byte boundary and occupies
consecutive bytes, wrapping from the end of the ring to its start. The bytes
after EOC up to the next 16-byte boundary are undefined.

A frame's codestream starts at the write pointer as it stands once the
channel's previous frame has completed, so it follows the previous EOC, or
takes the place of a previous frame that was not committed. The main header is
written when the frame's first tile-part starts. A frame that ends with BUDGET
or AXI before its first tile-part (status from rate control, or a poisoned
frame) writes nothing.

The write pointer moves only when a whole frame has been written and every
write response of the frame has returned. It then moves to the 16-byte
boundary after the frame's EOC, modulo the ring size. The move happens no
later than the cycle in which the frame's completion entry is pushed, so
software that sees the entry also sees the new write pointer. Software reads
the codestream from the offset and length of the completion entry and then
moves the read pointer.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Status
     - ``COMPL_OFFSET``
     - ``COMPL_LENGTH``
   * - OK
     - where SOC starts
     - bytes from SOC to EOC, both included
   * - BUDGET, AXI, RING
     - the write pointer, which is where the codestream would have started
     - 0

The status of a frame is BUDGET or AXI when packet building ends it so. Of the
other frames, one with a failed write response (SLVERR or DECERR) ends with
AXI, one that was dropped ends with RING, and the rest with OK. A frame that
ends with AXI or RING may have written part of its codestream into the free
part of the ring. Those bytes are never committed and never reach the beat
before the read pointer.

One beat of 16 bytes always stays free. A frame is dropped with status RING
when writing its next beat would make the write position reach the read
pointer. The check applies to every beat of the codestream, the main header
included. For example, with a 64 KiB ring, the read pointer at 0 and the write
pointer at 49152, a codestream of 16384 bytes does not fit and is dropped,
because committing it would make the pointers equal, while one of 16368 bytes
fits and leaves the write pointer at 65520. In general a codestream of L bytes
fits when ``16 * ceil(L / 16)`` is less than the free space, which is
``OUT_RING_SIZE`` when the pointers are equal and the distance from the write
pointer forward to the read pointer otherwise, while the read pointer stays
where it is. The rest of a dropped frame is discarded, the write pointer
stays where it was, and the frame still runs through the pipeline and releases
its resources. Other channels are not affected.

Codestream writes carry the channel as their tag (AXI ID ``0x20 + c``), so the
writes of one ring complete in order. A burst has 1 to 16 beats and never
crosses a 256-byte boundary or the end of the ring. After a tile-part's last
byte, its Psot field is written once more, with the final length, by a
one-beat write whose strobes select only the Psot bytes of that beat (two
such writes when Psot spans two beats), unless the beat holding them has not
been written yet.

A write of ``OUT_RING_BASE`` or ``OUT_RING_SIZE`` sets both pointers of the
channel to zero.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests in the same cycle
     - Outcome
   * - ``DESC_PUSH`` and a frame start popping the same queue
     - Both take effect. Fullness is judged before the pop, so a push to a
       queue that was full is answered SLVERR.
   * - ``DESC_PUSH`` with ``APPLY`` and a frame start that uses the pending copy
     - The push is answered SLVERR, because the pending copy counts as unused
       until the cycle after the frame start.
   * - A shadow register write and ``DESC_PUSH``
     - Cannot meet, because the slave performs one access at a time. The
       order on the bus decides.
   * - ``INT_STATUS`` write-one-to-clear and a new event on the same bit
     - The event wins and the bit stays set.
   * - ``COMPL_POP`` and a completion push
     - Both take effect. The queue cannot overflow, because frames start only
       while entries in use plus frames in flight are below four.
   * - ``OUT_RING_RDPTR`` write and the ring-full check of a beat
     - The order is free. The check sees either value, and the next beat's
       check sees the new one. Software that moves the read pointer while a
       frame is being written may or may not save that frame.
   * - A read and a complete write waiting together
     - The write is performed first.
   * - An access in the first cycle after reset
     - Accepted no later than the second cycle, on the reset state.

DRAM traffic
------------

Every DRAM access goes through the AXI4 master. Bursts are INCR with 16-byte
beats (``awsize`` and ``arsize`` are 4), addresses are 16-byte aligned, and a
burst has 1 to 16 beats. No burst crosses a 4 KiB boundary. At most 32 read
bursts and 16 write bursts are outstanding. Write data of each burst follows
the order of the write addresses, with no interleaving, and never precedes its
burst's address. From the second cycle after a write address is accepted until
the last beat of its burst is accepted, ``wvalid`` is high.

The ID tells which part of the block issued a transaction: bits 5:4 are the
client and bits 3:0 the client's own tag.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Direction
     - Bits 5:4
     - Client
   * - read
     - 0
     - Pixel fetch
   * - read
     - 1
     - Code-block read-back from the coefficient area
   * - read
     - 2
     - Block records for rate control
   * - read
     - 3
     - Block records and coded data for packet building
   * - write
     - 0
     - Coefficient spill
   * - write
     - 1
     - Coded data and block records (tag = coder 0 to 5)
   * - write
     - 2
     - Codestream (tag = channel 0 to 7)

A client burst that would cross a 4 KiB boundary is issued as two bursts with
the same ID, so the pieces complete in order. SLVERR or DECERR on any beat or
response marks the frame that owns the transaction with status AXI. The frame
runs to completion, commits nothing to its ring and is reported with status
AXI. Other frames and channels are not affected.

The block relies on DRAM ordering only as AXI4 defines it. A read is never
ordered behind a write by the interconnect, so the block issues a read of data
it wrote itself only after the write's response has returned.

DRAM formats
------------

Input planes
~~~~~~~~~~~~

Each component is a plane of 16-bit little-endian containers holding the
sample in its low ``DEPTH`` bits. The upper bits must be zero. Sample (x, y)
of the image area of component c, counted from the image area's first sample,
is at ``PLANEc + y * STRIDEc + 2 * x``. Plane addresses and strides must be
even, and bit 0 of each is ignored. Component 0 is luma (or the single
component). In 4:2:2 the chroma planes have ``ceil((XOsiz + WIDTH) / 2) -
ceil(XOsiz / 2)`` samples a line, as the standard's reference grid gives. A
tile-component can be empty (the chroma of a one-column tile at an odd
column), and then it has no samples and no code-blocks.

Scratch rings
~~~~~~~~~~~~~

Each channel owns two scratch rings, the coefficient ring and the coded ring.
The block reserves a tile's worst case in the coefficient ring before
admitting the tile, and a frame's worst case in the coded ring before
admitting its first tile. The frame is rejected with CONFIG if either ring is
too small for its largest tile (coefficient ring) or its whole frame (coded
ring). The sizes needed are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Ring
     - Bytes needed
   * - coefficient
     - the largest tile's block count times the nominal block region (9216
       bytes for 64x64 blocks, 2304 for 32x32)
   * - coded
     - the frame's block count times (512 + 3 x nominal block coefficients),
       that is 12800 bytes for a 64x64 block and 3584 for a 32x32 block

Coefficient area
~~~~~~~~~~~~~~~~

Every code-block of a tile has one region in the tile's coefficient area, in
geometric block order, each region the size of the nominal block. A block's
coefficients are stored densely in raster order at its actual width, as 18-bit
words (bit 17 sign, bits 16:1 magnitude, bit 0 zero). Sixty-four words fill
nine beats: word k of a group occupies bits 18k+17 to 18k of the 1152-bit
group, whose bit i is bit i mod 128 of beat i / 128, and bytes are little
endian. The last group of a block is padded with zeros.

The geometric block order sorts blocks by component, then resolution (0 is the
lowest), then subband (LL only at resolution 0, then HL, LH, HH), then
precinct, then raster position within the subband.

The block size of a subband at resolution r is xcb' = min(xcb, PPx - 1) by
ycb' = min(ycb, PPy - 1) for r > 0, and min(xcb, PPx) by min(ycb, PPy) for
r = 0, with xcb = ycb = 6 (5 with ``BLOCK32``) and PPx, PPy from byte r of
``CFG_PRECINCT0`` and ``CFG_PRECINCT1``. Blocks are clipped to their precinct
and subband. A subband (x0, y0, x1, y1) has ceil(x1 / 2^xcb') - floor(x0 /
2^xcb') block columns, and rows likewise, and a tile's block count is the sum
of columns times rows over every non-empty subband of every component. A tile
may have at most 8192 code-blocks, and its non-empty subbands together at most
330 block columns. A frame with a tile beyond either limit is rejected with
CONFIG. With the default precincts neither limit is reached (the largest tile,
1024 x 2048 in 4:4:4 with 32 x 32 blocks, has 7038 blocks and 330 columns at
the worst origin).

Coded area and block records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The coded area of a tile holds each coder job's passes contiguously in pass
order, at addresses given out in completion order. The record area holds one
512-byte record per block at its geometric index. A record is complete, and
may be read, once the write responses of all its block's jobs have returned.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bytes
     - Content
   * - 0 to 3
     - bits 5:0 pass count (3 x planes - 2, or 0), bits 10:6 magnitude planes,
       bits 15:11 zero bit planes, bits 20:16 job count, bit 30 overflow,
       bit 31 coded
   * - 4 to 7
     - cumulative passes of layers 0 to 3 in bits 5:0, 13:8, 21:16, 29:24
   * - 8 to 11
     - block index in bits 15:0, tile index in bits 31:16
   * - 12 to 15
     - zero
   * - 16 + 4j
     - coded-area byte address of job j, for j from 0 to 15
   * - 80 + 8k
     - pass k: bits 15:0 length in bytes, bit 16 kept, bits 21:17 plane,
       bits 23:22 type (0 cleanup, 1 significance propagation, 2 refinement),
       bits 27:24 index of the job that coded the pass
   * - 84 + 8k
     - pass k: distortion reduction S, signed
   * - 448 to 511
     - reserved, not written

Bytes 0 to 15 of a record are written by the block's last job, and each job
writes its own coded-area address and pass entries. The jobs of a block may
finish in any order, so no part of a record is complete before the record as
a whole. A block uses its passes up to the first pass whose kept bit is
clear, and never more than the record's pass count, because the entries after
the coded passes are not written. The record's pass count is the number of passes coded, and
the words of jobs beyond the job count are not written either.

Sample transforms
-----------------

The front end follows the standard. Each tile-component is level shifted by
``2^(DEPTH-1)``. With RCT the three components are transformed as Annex G of
the standard defines. The forward wavelet transform of each level applies the
one-dimensional transform to every column first and then to every row of the
result, as the standard's 2D_SD procedure does. For the integer 5/3 the order
matters, because only this order is inverted exactly by the standard's
inverse, which works on rows first. Symmetric extension depends on the
absolute coordinates of the tile-component, so odd start coordinates, odd
lengths and one-sample signals are handled as the standard defines (a
one-sample signal at an odd coordinate becomes a high-pass sample of twice its
value). With zero levels the tile-component is coded as one LL band.

The irreversible path works in fixed point. After the level shift, a sample
of B bits becomes a 22-bit word with 18 - B fractional bits (the integer shifted
left by 18 - B). ICT uses constants with 14 fractional bits, whose rows sum
exactly to 16384, 0 and 0:

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Output
     - times R
     - times G
     - times B
   * - Y
     - 4899
     - 9617
     - 1868
   * - Cb
     - -2765
     - -5427
     - 8192
   * - Cr
     - 8192
     - -6860
     - -1332

Each output is ``(kR * R + kG * G + kB * B + 2^(B-5)) >> (B - 4)``, an
arithmetic shift of the level-shifted integers, which gives 18 - B fractional
bits.

The 9/7 wavelet lifts these 22-bit words with the four lifting steps and the
scaling of the standard's Annex F (high-pass samples times K, low-pass samples
times 1/K). Each constant c is applied as the integer ``C = round(c * 2^22)``:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - c
     - C
   * - first prediction (alpha)
     - -1.586134342059924
     - -6652730
   * - first update (beta)
     - -0.052980118572961
     - -222215
   * - second prediction (gamma)
     - 0.882911075530934
     - 3703197
   * - second update (delta)
     - 0.443506852043971
     - 1860203
   * - high-pass scaling (K)
     - 1.230174104914001
     - 5159724
   * - low-pass scaling (1/K)
     - 0.812893066115961
     - 3409521

A lifting step gives ``t + (((p + n) * C + 2^21) >> 22)`` for a target word t
and its neighbours p and n, and a scaling gives ``(v * C + 2^21) >> 22``. The
product is exact and ``>>`` is an arithmetic shift, so each result is rounded
half up to the 22-bit grid, and it is then saturated to 22 bits signed. Where
a neighbour lies outside the signal, the other neighbour is used twice, which
is the standard's symmetric extension. The column results that the rows take
and the LL band passed to the next level stay 22-bit words. A coefficient that
leaves the transform (every subband of every level, the LL band of the deepest
level and, with zero levels, the samples themselves) is rounded once, to an
18-bit word with 14 - B fractional bits, as ``(v + 8) >> 4`` saturated to 18
bits signed. A 9/7 value that saturates, in a lifting step or in this
rounding, raises ``CLIP`` for its tile's channel when the tile leaves the
transform.

In reversible mode the quantizer passes the integer coefficient through. A
magnitude beyond 16 bits is clipped to 65535 with its sign kept and raises
``CLIP``. Zero is always stored with sign 0.

In irreversible mode the quantizer divides each coefficient by its subband's
step size, rounding the magnitude down, which is the standard's dead-zone
quantizer. Subband b is numbered as in QCD: 0 for the LL band and
``3 (r - 1) + 1``, ``+ 2`` and ``+ 3`` for the HL, LH and HH bands of
resolution r. Its step field ``STEPb`` gives the exponent e (bits 15:11) and
the mantissa u (bits 10:0), so that the step is
``2^(B + g - e) (1 + u / 2048)`` for B-bit samples, with the band gain g 0 for
LL, 1 for HL and LH and 2 for HH. For a coefficient word y (18 bits with
14 - B fractional bits) the magnitude is

``q = (|y| * r) >> (38 + g - e)``, with ``r = floor(2^35 / (2048 + u))``

where r is the subband's reciprocal, from 8390656 to 16777216, and the shift
is from 7 to 40. No divide is needed per coefficient: r is formed once per
subband when the quantizer loads a frame's steps, by shift and subtract.
Because r is rounded down, a coefficient that is an exact multiple of a step
with a mantissa other than zero can give one less than the exact quotient
(about four in ten thousand random coefficients). That is the rule, and the
model follows it. With
``Mb = GUARD + e - 1`` and M the smaller of Mb and 16 (zero when Mb is
negative), a magnitude of ``2^M`` or more is clipped to ``2^M - 1`` with its
sign kept and raises ``CLIP``. The sign is that of y, and zero is stored with
sign 0.

Block coding
------------

Code-blocks are coded with the style options RESET, TERMALL and VCAUSAL (COD
code-block style 0x0E). The passes of a block with N magnitude planes are the
cleanup pass of plane N - 1, followed for each lower plane p by its
significance propagation, magnitude refinement and cleanup passes. Pass
codewords follow the MQ coder of the standard. Each pass is terminated by the
standard's flush, and a final 0xFF byte of a pass is not emitted, so no pass
ends in 0xFF. A pass with no decision is therefore the two bytes 0xFF 0x7F.
Every pass starts its contexts from the standard's initial states and treats
the byte before its first byte as zero. The vertically causal mode applies to
every context that looks at the row below a stripe (significance, sign and
refinement): neighbours below the last row of a stripe count as
insignificant.

The distortion reduction S of a pass is an exact integer. For a coefficient
with magnitude m coded in the pass at plane p, let f be the six magnitude bits
below bit p, ``f = ((m << 6) >> p) & 63``. A coefficient that becomes
significant adds ``48 + 3f``. A refinement adds ``f - 16`` when bit p of m is
one and ``48 - f`` when it is zero. Coefficients coded as insignificant add
nothing. S is in units of 2^(2p - 6) of squared magnitude. It can be
negative, because a refinement can add a negative term, and it fits 24 bits
signed for a 64x64 block.

A block may be coded as up to 16 jobs of consecutive planes. Because of RESET
and TERMALL, each pass codeword depends only on the block's coefficients, the
plane and the pass type, so the jobs give the same bytes as one job.

When a coder has taken its next job before forming the last coefficient of the
current one, it forms the next job's first coefficient at most 16 cycles after
that last coefficient, not counting cycles in which its scan waits for room in
a symbol FIFO.

Codestream
----------

Each frame becomes one codestream: SOC, SIZ, COD, QCD, then the tile-parts of
every tile (SOT, SOD and their packets), then EOC. There is no ROI, no COM, no
packed packet headers, and no SOP or EPH marker.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Marker
     - Content
   * - SIZ
     - Lsiz ``38 + 3 Csiz``, Rsiz 0, Xsiz ``XOsiz + WIDTH`` and Ysiz
       ``YOsiz + HEIGHT`` (``CFG_FRAME_SIZE``), XOsiz and YOsiz
       (``CFG_IMAGE_OFFSET``), XTsiz and YTsiz (``CFG_TILE_SIZE``), XTOsiz
       and YTOsiz (``CFG_TILE_OFFSET``), Csiz 1 for ``FORMAT`` 0 and 3
       otherwise, and for each component Ssiz ``DEPTH - 1`` (unsigned), XRsiz
       2 for components 1 and 2 of 4:2:2 and 1 otherwise, YRsiz 1
   * - COD
     - Lcod 12, or ``13 + LEVELS`` when Scod is 1. Scod 1 when the PPx or PPy
       exponent of any resolution from 0 to ``LEVELS`` is below 15, and 0
       otherwise. Then the progression order ``ORDER``, the layer count
       ``LAYERS_M1 + 1`` (two bytes), the multiple component transform flag (1
       when ``MCT`` is not 0), ``LEVELS``, the code-block width and height
       exponents minus 2 (4 for 64x64 and 3 for 32x32 blocks), code-block
       style 0x0E, transform 1 for 5/3 and 0 for 9/7, and when Scod is 1 one
       byte per resolution from 0 to ``LEVELS``, which is byte r of
       ``CFG_PRECINCT0`` and ``CFG_PRECINCT1`` (PPy in bits 7:4, PPx in bits
       3:0)
   * - QCD
     - With S = ``1 + 3 LEVELS`` subbands in the standard's order. Reversible
       (``FILTER`` 0): Lqcd ``3 + S``, Sqcd ``GUARD << 5``, and one byte per
       subband, ``(DEPTH + gain) << 3`` with gain 0 for LL, 1 for HL and LH
       and 2 for HH, plus one when ``MCT`` is RCT. Irreversible: Lqcd
       ``3 + 2 S``, Sqcd ``GUARD << 5 | 2``, and two bytes per subband, its
       step-size field (``STEP0`` to ``STEP15`` of ``CFG_QSTEP0`` to
       ``CFG_QSTEP7``, exponent in bits 15:11, mantissa in bits 10:0)
   * - SOT
     - Lsot 10, Isot the tile index, Psot the tile-part length (12 bytes of
       SOT, 2 of SOD and the tile-part's packets), TPsot the index of the
       tile-part in its tile from 0, TNsot the tile's number of tile-parts

Marker segments carry exactly the fields the standard defines for them, in
its byte order, and nothing optional beyond what the table names. Tiles are
numbered in raster order of the tile grid and written in that order, every
tile-part of a tile before the next tile.

With ``TILE_PARTS`` clear each tile is one tile-part (TPsot 0, TNsot 1). With
it set, a new tile-part starts wherever the first index of the progression
order steps: at each layer in LRCP, at each resolution in RLCP and RPCL and
at each component in CPRL. A value of that index that has no packet in the
tile (a resolution that is empty in every component) has no tile-part. PCRL
keeps one tile-part per tile, because its first index, the precinct position,
would give too many.

Packets follow the standard's Annex B.10. The codestream has one packet per
layer, resolution, component and precinct, in the configured progression
order, every one of them present (an empty packet is the single byte 0x00).
Within a packet the code-blocks are taken subband by subband (LL, or HL, LH
and HH) and in raster order within the subband. The header codes each block's
inclusion with the precinct's inclusion tag tree, its zero bit planes with
the zero bit-plane tag tree at its first inclusion, its number of new passes
with the standard's codewords, its Lblock increment and then one length per
new pass, because every pass is a codeword segment of its own. The Lblock
increment is the smallest one with which every length of the block in the
packet fits. Lblock starts at 3 for every block. Header bits are packed MSB
first, a byte that follows 0xFF holds only seven bits, and the header is
padded with zero bits to a byte boundary, with one more byte 0x00 if its last
byte is 0xFF. The packet body is the new passes' bytes, block by block in
header order.

Rate control keeps a prefix of each block's coded passes. After layer l a
block has sent the smaller of its cumulative pass count for layer l (record
bytes 4 to 7) and its kept count, and after the last layer it has sent its
kept count, so layer l adds the passes from that number for layer l - 1 (zero
before layer 0) up to this one. The last layer thus also carries the kept
passes of the extra plane that the coders code below the selection. A block is first
included in the first layer that gives it a pass, and a block with no pass
kept is never included. Its inclusion tag tree leaf is that layer, or the
layer count when there is none. A resolution that is empty in the
tile-component has no precinct and therefore no packet, while a resolution
whose subbands hold no code-block still has one empty packet per layer.

The bytes of a pass are read at the coded-area address of the job that coded
it plus the lengths of that job's earlier passes. The job is named by bits
27:24 of the pass entry, so the coders must write the job index there (zero
for a block coded as one job).

The zero bit planes of a block are ``Mb - N`` for a block with N magnitude
planes, where ``Mb`` is the guard bits plus the subband's exponent minus one.
The reversible path needs ``GUARD`` of at least 2, so that N never exceeds
``Mb``, and a frame with a smaller value is rejected with CONFIG.

Rate control
------------

Rate control has two stages. Before coding, each block's passes are chosen
for each layer from the frame's slope thresholds, and the coders code only
those passes. After the frame's last block is coded, the frame is trimmed to
its budget B (the ``BUDGET`` word, in bytes). A frame's rate decision starts
only when every block record of the frame is complete, and no codestream
exceeds its budget.

Costs are counted in units of a seventh of a byte, so that a header bit costs
one unit even where stuffing leaves seven bits in a byte. The passes of a
block are the entries of its record up to, and not including, the first pass
whose kept bit is clear, and never more than the record's pass count. Pass k
(from 0) has length l(k) in bytes, plane p(k) and distortion reduction S(k),
and its distortion is S(k) times 4 to the power p(k). Every length is at
least 1, because a pass with no decision is still the two bytes 0xFF 0x7F.
Frame order takes the tiles in raster order and the blocks of a tile in
geometric block order. In the formulas below n is the layer count, Z the
block's zero bit planes from its record, and T the number of levels of the
tag trees of the block's precinct band, which is 1 + ceil(log2 m) for a band
whose block grid in the precinct is m blocks on its longer side.

1. The allotment is ``A = 7 (B - F) - E`` units. F is the fixed cost in
   bytes: SOC, SIZ, COD and QCD as written, EOC, SOT and SOD for each tile-part,
   and one byte for each packet, which is n times the number of precincts of
   every tile, component and resolution with a non-empty rectangle, empty
   precincts included. E is the sum over every block of the frame of its
   empty-block units. A negative allotment drops the frame with status
   BUDGET.

2. The passes of each block are grouped along its convex hull. The points of
   a block with N passes are P(0) = (0, 0) and P(k) = (R(k), D(k)), the summed
   lengths and distortions of its first k passes. A group starts at a point
   P(i), i from 0, and ends at the point P(j), j > i, chosen by scanning j
   upward from i + 1 and replacing the best point so far, P(b), by P(j) when
   ``(D(j) - D(i)) (R(b) - R(i)) >= (D(b) - D(i)) (R(j) - R(i))``, computed
   exactly. The latest of equal slopes therefore wins. The next group starts
   at the end of this one, until P(N) is reached. A group's cost
   is the sum of its passes' costs in the table below. Its slope is
   ``L(g) - L(max(1, s)) + W`` in the log2 domain of Pass selection, for its
   gain g (the difference of D over the group), its length s (the difference
   of R) and the weight W of the block's subband (Subband weights), held
   within -32767 to 32767, and it is -32768 when g is below 1. A group after
   the first of its block takes the smaller of that value and the previous
   group's slope.
   L rounds each side, and without this a later group could land a few steps
   above an earlier one. The bin is
   ``(slope + 32768) >> 5``, from 0 to 2047.

3. When the cost C of all groups of the frame is at most A, every block keeps
   all its passes and the kept units U are C. Otherwise the frame is trimmed,
   and the cut bin is the highest bin at which the groups of that bin and of
   every higher bin cost more than A. The groups above the cut bin are
   therefore a prefix of each block. A block's kept pass count starts as the
   largest end of its groups above the cut bin (0 when it has none), and U
   starts as the cost of every group above the cut bin. The groups of the cut
   bin are then visited in frame order, and in pass order within a block. A
   group extends its block's kept count to its end and adds its cost to U,
   unless that would take U above A or its first pass differs from the
   block's kept count. A group that fails either test is skipped, and the
   visit goes on with the next group, so a block stops at its first skipped
   group while later blocks can still fill what is left. Call the kept count
   of a block after this visit K1, and U after it U1.

4. A trimmed frame then fills what step 3 left, Q = A - U1 units. A block
   whose group at pass K1 lies in the cut bin, one that step 3 stopped on a
   skipped group, keeps its K1 passes in this step. The groups of every other
   block from pass K1 on go into a second histogram with their costs. They
   all lie below the cut bin. When the second histogram costs at most Q,
   every block keeps all its groups there, and the units left, Q2, start as
   Q less that cost. Otherwise the second cut bin is the highest bin at which
   the second histogram's groups of that bin and of every higher bin cost
   more than Q. A block's groups of the second histogram above the second
   cut bin are a prefix from K1, and the block keeps them, and Q2 starts as Q
   less the cost of every such group of the frame. In either case Ka is a
   block's kept count after this. The blocks are then visited in frame
   order, with the test of step 3 on the groups of the second cut bin, if
   there is one. Such a group extends its block's kept count to its end and
   takes its charge from Q2, unless the charge is above Q2 or its first pass
   differs from the block's kept count. The charge of a group from pass i to
   pass j is ``X(j) - X(i)``, the exact change of the block's cost below.
   When the visit leaves a block, Q2 grows by the block's refund, ``G -
   X(Ka)``, where G is the cost of the block's groups up to pass Ka. Every
   block is refunded so, in frame order, after the tests of its own groups
   and before those of the next block. The refund is never negative. The
   kept units are then ``U = A - Q2`` with Q2 after the last block.

5. The exact cost X(K) of a block that keeps its first K passes is 0 for K = 0,
   and otherwise ``7 R(K) + Z + T + H(K)`` units. H(K) counts the block's own
   header bits: for every layer in which the block sends passes (see
   Codestream), the pass-count codeword, the Lblock increment codeword and
   one length field per pass. With m passes in the layer, Lblock equal to λ
   before the layer, and b the largest bit length of the layer's pass
   lengths, the increment is ``d = max(0, b - λ)``, Lblock becomes ``λ + d``,
   and the layer costs ``cw(m) + d + 1 + m (λ + d)`` bits. The bit length of
   a length is its number of bits without leading zeros (3 for 5, 6 for 40).
   Lblock starts at 3, and cw(m) is 1, 2, 4, 9 and 16 bits for m = 1, 2, 3 to
   5, 6 to 36 and 37 to 164. A layer in which the block sends no pass adds nothing to H, and the
   inclusion tag tree, the zero bit-plane tag tree and packet padding stay at
   the bounds of the cost table. Which layer a pass goes into depends only on
   the record's cumulative pass counts, so X(j) is fixed by the block's record
   for every j, whatever the tests decide. X(K) never exceeds the cost of the
   block's first K passes in the cost table, which makes the refund
   non-negative. The charge of a single group can exceed its cost, because a
   longer pass raises Lblock for every pass of its layer.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cost
     - Amount
   * - SOC and EOC
     - 2 bytes each
   * - SIZ
     - 40 + 3 Csiz bytes
   * - COD
     - 14 bytes, plus NL + 1 when Scod is 1
   * - QCD
     - 5 + (1 + 3 NL) bytes reversible, 5 + 2 (1 + 3 NL) irreversible
   * - SOT and SOD
     - 14 bytes per tile-part
   * - packet
     - 1 byte per packet
   * - empty block
     - ``T + 2 (n - 1)`` units, plus 7 n for the first block of its precinct
       (the first block in raster order of the first subband in which the
       precinct has a block)
   * - pass k
     - ``7 l(k) + w + c(k)`` units, where w is 3 or the bit length of the
       block's longest pass if that is more, and c(k) is 1, 1, 2, 5 and 7 for
       k = 0, 1, 2, 5 and 36 and 0 otherwise. Pass 0 also costs
       ``w - 2 + Z + T + 17 (n - 1)``

The rate unit reports two sizes to the threshold adaptation of each frame it
decides: the coded bytes, F plus the length of every pass of every block
(zero for status AXI), and the final bytes, ``F + ceil((E + U) / 7)`` for
status OK and zero otherwise. A frame that arrived poisoned, or whose record
reads returned an error, is decided with status AXI whatever its allotment.
The records are read again after the decision: once when the frame keeps
every pass, and twice when it is trimmed (steps 3 and 4). The last of these
reads gives each block its kept count. A read that fails after the decision
cannot change the decision already sent. The block whose read failed and
every later block of the frame then keep no pass, and when the failure is in
the first of the two reads of a trimmed frame, every block keeps none. This
keeps the codestream within its budget, and the sizes are reported with
status AXI.

Each channel keeps an adapted threshold. Frames are numbered by their sequence
number (``SEQ``), CONFIG frames included, and the coded size of frame n
updates the threshold used by frame n + 2, whatever the timing. Frames that
end with AXI, CONFIG or BUDGET make no update. The rate unit sends a frame's
sizes only after the frame's completion entry has left the output unit, with
status AXI when that entry's status is AXI. With C the frame's bytes before trimming
(fixed costs plus every coded pass) and B its budget, the update adds
``L(C) - L(B + B / 2)`` to the threshold, which saturates at the 16-bit
signed range. The adaptation therefore steers the coders to about half as much
again as the budget, so that trimming chooses among enough coded passes to
come close to the post-compression optimum. A frame that applies a copy with
``CFG_THRESHOLD.LOAD`` uses ``CFG_THRESHOLD.VALUE`` as its threshold, and
updates from earlier frames are dropped. Frames of a channel are decided in
the order they started, so their updates arrive in that order.
``CH_THRESHOLD`` shows the threshold with every update received so far, and
takes a loaded value when the loading frame's first block is decided.

Example of a trimmed frame
~~~~~~~~~~~~~~~~~~~~~~~~~~

Take one layer (n = 1), and two blocks with Z = 2 and T = 1 and an allotment
A of 255 units. Block 0 has passes of 5, 6, 3 and 40 bytes, so w = 6, and
block 1 has passes of 4, 9 and 3 bytes, so w = 4. Suppose their hull groups
fall into the bins below.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 26 26

   * - Block
     - Passes
     - Bin
     - Cost (units)
     - X at the group end
   * - 0
     - 0 and 1
     - 900
     - 49 + 49 = 98
     - 77 + 3 + 9 = 89
   * - 0
     - 2
     - 700
     - 29
     - 98 + 3 + 14 = 115
   * - 0
     - 3
     - 600
     - 286
     - 378 + 3 + 32 = 413
   * - 1
     - 0
     - 900
     - 38
     - 28 + 3 + 5 = 36
   * - 1
     - 1
     - 650
     - 68
     - 91 + 3 + 12 = 106
   * - 1
     - 2
     - 550
     - 27
     - 112 + 3 + 18 = 133

The full cost C is 546, above A, so the frame is trimmed. The groups above bin
600 cost 233 and with bin 600 they cost 519, so bin 600 is the cut bin and U
starts at 233. Block 0's group of 286 units in the cut bin fails the test,
because 22 units are left. So K1 is 3 for block 0 and 2 for block 1, and
Q = 22.

Block 0 was stopped in the cut bin and stays out of the second histogram.
Block 1's group of 27 units in bin 550 is all the second histogram holds. It
costs more than Q, so bin 550 is the second cut bin, no group lies above it
and Q2 starts at 22. Leaving block 0 refunds ``98 + 29 - 115 = 12`` units (29
header units in the cost table against 17 exact), so Q2 becomes 34. Block 1's
group charges ``133 - 106 = 27`` units, which fit, so block 1 keeps 3 passes
and Q2 becomes 7. Leaving block 1 refunds ``38 + 68 - 106 = 0``. Block 0 keeps
3 passes, block 1 keeps 3, and U is ``255 - 7 = 248``. Had block 0 not been
stopped, its group would have charged ``413 - 115 = 298`` units, 12 more than
its cost, because its 40-byte pass takes Lblock from 3 to 6.

Pass selection
~~~~~~~~~~~~~~

The selection before coding uses the statistics of the block's coefficients,
gathered while the block is read back. For each plane p from 0 to 15, with m a
coefficient's magnitude and f the six bits below bit p as in Block coding:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Statistic
     - Definition
   * - ``n_sig[p]``
     - coefficients whose top set bit is bit p
   * - ``n_ref[p]``
     - coefficients whose top set bit is above p
   * - ``n_zero[p]``
     - the other coefficients (zero included)
   * - ``d[p]``
     - the sum of ``48 + 3f`` over the first group and of ``f - 16`` (bit p
       set) or ``48 - f`` (bit p clear) over the second, which is exactly the
       sum of S over the plane's passes
   * - ``bits[p]``
     - ``56 n_sig[p] + 16 n_ref[p] + 4 n_zero[p]``, an estimate of the
       plane's coded length in sixteenths of a bit

Slopes are compared in a log2 domain with 8 fractional bits. For an integer
x of at least 1, ``L(x) = 256 e + T[m]``, where e is the position of the top set
bit of x, m the five bits below it (zero where x has fewer bits), and
``T[m] = round(256 log2(1 + m / 32))``. The slope of plane p is
``L(d[p]) - L(bits[p]) + 512 p + W``, where W is the subband's weight (see
Subband weights), ``bits[p]`` below 1 counts as 1, and a ``d[p]`` below 1
gives the lowest slope, -32768. The threshold of the last of n layers is the
frame's threshold, and layer l < n - 1 adds ``16 * CFG_LAYER_OFFSET.Ll``. Layer
l takes the k planes from the top down to the lowest plane whose slope is at
least its threshold (k is zero when no plane reaches it), so a plane of low
slope between two that reach it is taken as well. Its cumulative pass count is
``3 k - 2`` for k planes (zero for none), and never less than the layer
before. The counts of layers beyond the configured number repeat the last
layer's count. In the reversible path every plane of every block is selected
for the first layer.

The coders code the planes of the last layer plus one more, where the block
has one. The record's pass count is the number of passes coded.

A block's coded planes are cut into jobs from the top. A plane's work is
``2 n_sig[p] + n_ref[p] + n_zero[p] / 4`` (rounded down), and a job's work is
the sum over its planes plus the block's coefficient count. The work passed
on with a job saturates at 65535. A plane starts a
new job when adding it would take the current job above ``CFG_SCHED.JOB_CAP``
and the current job already has a plane. A cap of zero gives one job. A block
with no magnitude plane has one job of no planes.

Subband weights
~~~~~~~~~~~~~~~

A plane's ``d[p]`` and a group's gain count squared error in quantized
magnitudes. To compare slopes across subbands as squared error in the image,
the irreversible path adds the weight

``W = G + 512 (g - e) + 2 T[u >> 6]``

to each slope, in the same log2 domain. Here g is the band gain, e and u are
the exponent and mantissa of the subband's step (Sample transforms), and T is
the table of Pass selection. The last two terms are the log2 of the squared
step. They leave out the sample depth, because it is the same for every
subband of a frame.

G is ``round(256 log2 E)``, where E is the energy of the subband's synthesis
basis: the sum of the squares of the samples that the standard's inverse 9/7
transform makes from a single coefficient of value 1 in the middle of the
subband of a large tile. The inverse scales low-pass samples by K and
high-pass samples by 1/K, which undoes the scaling of Sample transforms. G
depends on the band and on the subband's level, where level 1 is the finest
and resolution r is level ``LEVELS + 1 - r``. The LL band lies at level
``LEVELS``, so its G depends on the level count, and the LL column gives it
for ``LEVELS`` equal to the row's level. With zero levels the tile-component
is the LL band and G is 0.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Level
     - LL
     - HL and LH
     - HH
   * - 0
     - 0
     -
     -
   * - 1
     - 499
     - 8
     - -483
   * - 2
     - 1046
     - 511
     - -25
   * - 3
     - 1574
     - 1057
     - 541
   * - 4
     - 2090
     - 1584
     - 1078
   * - 5
     - 2603
     - 2100
     - 1597

The table is computed by ``dv/gen/subband_weights.py``. The reversible path
uses W = 0 for every subband.

Scheduling
----------

Tiles are admitted to the front end, and coder jobs dispatched to the coders,
by weighted fair queuing. Each channel has a virtual time that advances by
work over weight. When a channel becomes backlogged again, its virtual time is
raised to at least the smallest virtual time among the backlogged channels,
so a channel returning from idle cannot claim the service it missed.
Comparisons are made modulo the counter width. A block may be cut into as many
jobs as the job cap requires, down to one plane per job.

Dispatch is WF2Q+ on the work that fj_rdest estimates for each job. A
channel's virtual start time is that of its next job, and the job's charge is
its work (at least 1) times ``32768 / weight`` divided by 256. The system
virtual time advances with every job by the job's work times ``32768 / S``
divided by 256, where S is the sum of the eight channels' weights, rounded up
to a multiple of 2, 4 or 8 above 15, and it is first raised to the start time
of the job served if it was behind it. A channel is eligible when its start
is not after the system virtual time, or when no channel with a ready job
starts earlier. Among eligible channels with a ready job, the one whose start
plus charge is smallest wins (the lowest channel on a tie), and its start
advances by the charge. The reciprocals come from a table of weights 1 to
15, so the weight sum needs no divider.

A channel is backlogged while it has a block ready or in a coder, so it stays
backlogged between two jobs of a block. An idle channel has its start raised
to the system virtual time. A backlogged channel keeps its start, because
the system virtual time may just have jumped to another channel's start, so
a channel between jobs keeps the credit that it is owed. Its start is only
raised to a floor one largest charge behind the system virtual time, and a
channel served below the floor is charged from the floor.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bound
     - Value
   * - virtual start ahead of the system virtual time
     - at most two largest charges
   * - virtual start behind the system virtual time
     - at most two largest charges

A largest charge is that of the largest job at the channel weight of 1. With
jobs of at most L work, a channel of weight w therefore stays within ``2 L``
units of work at weight 1, that is ``2 L w`` of its own work, of the service
that the system virtual time gives it.

A block is read back into one of 24 slots: two reserved for each channel and
eight common ones, of which a channel holds at most ``CFG_SCHED.COMMON_CAP``.
A coder holds at most two jobs. It takes a job when it holds none, and a
second one once it has fetched the last coefficient of the first, whether or
not the first job codes any byte. The next job of a block is dispatched, to
any coder, only after the previous job has fetched its last coefficient, so
the jobs of a block are fetched in plane order but may be coded, written and
completed in any order. The slot is given back when the block's last job has
fetched its last coefficient, before that job's coded data and record are
written, so the next block can be read into it while the last job drains.
Each block in a slot or in a coder holds one of 30 block tags from the moment
it is ready until its last job has completed. A block that becomes ready while
all 30 are in use waits for a job to complete. A frame goes to rate control
only after every job of every block of the frame has completed, that is, after
every write response of its coded data and records has returned.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Condition
     - Effect
   * - descriptor pushed to a full queue, or with ``APPLY`` while the pending
       copy is unused
     - write answered SLVERR, nothing queued
   * - unsupported configuration at frame start (a field outside its range,
       colour transform without three 4:4:4 components, RCT with the 9/7 or
       ICT with the 5/3, tile or frame size out of range, a tile grid whose
       first tile misses the image (XTOsiz + XTsiz at most XOsiz, or the same
       in y), zero weight, fewer than two guard bits with the 5/3, a precinct
       exponent of zero at a resolution from 1 to ``LEVELS``, or a tile beyond
       the block count limits of Coefficient area), or a scratch ring smaller
       than needed
     - frame rejected, nothing written, status CONFIG
   * - budget below the fixed costs
     - frame dropped before any byte, status BUDGET
   * - SLVERR or DECERR on any read or write of the frame
     - frame runs to completion, nothing committed, status AXI
   * - output ring would fill
     - rest of the frame discarded, write pointer unchanged, status RING
   * - a block exceeds its coder buffer
     - the block's highest passes are dropped, sticky ``CODER_OVERFLOW``
   * - a coefficient beyond 16 magnitude bits
     - clipped, sticky ``CLIP`` (a lossless frame is then not exact)

Every status goes into the frame's completion entry and the channel's
``INT_STATUS``. Other channels are never affected.
