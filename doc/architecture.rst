Firth-J2K architecture
======================

Firth-J2K is one synchronous block that turns planar frames in DRAM into
JPEG 2000 Part 1 codestreams for up to eight channels at an aggregate of 1.75
input samples per cycle (1.0 Gsample/s at 575 MHz). The unit of work that
moves between channels is the tile. A front end transforms one tile at a time
at two samples per cycle and spills the quantized coefficients to DRAM, laid
out by code-block. The back end then works block by block. Each spilled block
is read back into an on-chip slot, its passes are chosen before coding, six
coders code the slots that the scheduler hands them, and once a frame's
truncation is fixed, the packet builder turns its coded blocks into packets.

::

    AXI4-Lite --> fj_csr --> irq[7:0]
                    | frame contexts, events, completions
      fj_sched  (admission, slots, dispatch, scratch reservations)
         |
    fj_ingest -> fj_dwt -> fj_cbuild spill ---------> coefficient scratch
                           fj_cbuild read-back <----- coefficient scratch
                                 |   fj_rdest (statistics, pass decision)
                            24 block slots
                                 |
                        fj_t1 + fj_mq  x6 --------> coded scratch, records
                                                     |
                        fj_rate -> fj_t2 -> fj_out --> output rings
    Every DRAM access goes through fj_mem to the one AXI4 master.

Clock and reset
---------------

There is one 575 MHz clock (1739 ps) and one synchronous active-low reset. At
the ASAP7 slow corner a 32-bit add takes about 1.1 ns and a 16x16 multiply
about 1.5 ns, so we keep one carry chain of about 32 bits, or one small
multiply, per pipeline stage. Every unit boundary is a valid/ready handshake
with a register or a skid buffer on it, so no ready depends combinationally on
another unit's valid.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Unit
     - Job
     - Rate
   * - fj_csr
     - register file, eight channel contexts with shadow and pending copies,
       frame-context snapshots, descriptor and completion queues, status and
       interrupts
     - one register access at a time
   * - fj_mem
     - read and write arbiters for the AXI4 master, ID per client, 32
       outstanding reads and 16 writes, bursts split at 4 KiB
     - one beat per cycle each way
   * - fj_sched
     - frame start, tile admission, scratch reservations, slot ownership,
       weighted fair dispatch of coder jobs
     - one decision per cycle
   * - fj_ingest
     - tile line fetch with reordering by ID, level shift, RCT or ICT
     - two samples per cycle
   * - fj_dwt
     - five cascaded line-based lifting levels, 5/3 and 9/7
     - two samples per cycle per level
   * - fj_cbuild
     - quantizer, coefficient spill, block read-back into 24 slots, plane
       count
     - two coefficients in, four per cycle into slots
   * - fj_rdest
     - per-plane statistics during read-back, pass and layer decision, slope
       threshold adaptation
     - keeps pace with read-back
   * - fj_t1
     - six coders forming contexts for up to 16 planes of one coefficient per
       cycle, per-pass symbol FIFOs
     - one coefficient per cycle per coder
   * - fj_mq
     - eight folded MQ engines per coder, termination, stuffing, pass lengths,
       coder buffer and drain
     - one decision per cycle per engine
   * - fj_rate
     - per-frame budget, convex-hull slopes, cut bin, feedback of sizes
     - per frame
   * - fj_t2
     - tag trees, packet headers, five progression orders, precincts, layers,
       block data copy
     - faster than the output rate
   * - fj_out
     - main and tile-part headers, output rings, frame commit and drop
     - 16 bytes per cycle

The unit boundaries are SystemVerilog interfaces with modports in ``rtl/pkg``,
and the message types are structs in ``fj_pkg``. Generic streams use
``fj_stream_if`` with the struct as its type parameter. fj_top has flat ports
only.

Channels and frames
-------------------

A channel is set up through shadow registers and queued frame by frame through
descriptors. A descriptor pushed with the apply bit copies the shadow set into
a pending copy, which becomes the channel's active configuration when that
descriptor's frame starts. At frame start, fj_csr snapshots the active
configuration, the ring settings and the descriptor into one of the channel's
two frame contexts, a 1024 x 32 RAM, and every unit reads its settings for
the frame from there through one arbitrated port. This, together with the
fixed-lag threshold update, makes a channel's codestream a pure function of
its own frames, registers and descriptor order. No decision may depend on
DRAM latency, backpressure or another channel.

Every unit decodes the context words through the frame package
(fj_frame_pkg). The words FORMAT to PRECINCT1 load into ``frame_geometry_t``
with ``geometry_load``, and QUANT to FLAGS into ``frame_coding_t`` with
``coding_load``. Each loader takes the word's number with its data, so a unit
reads only the words it needs, in its own order, and synthesis keeps only the
fields that the unit reads. For example, fj_cbuild_spill_steps reads QUANT,
the eight QSTEP words and the two precinct words, and keeps the guard bits,
the steps and the precinct sizes.

A frame starts only while its channel has a free frame context and fewer than
four completion entries in use plus frames in flight. A driver that stops
popping completions therefore stalls only its own channel.

DRAM
----

fj_mem gives each client a range of AXI IDs (client in bits 5:4, tag in bits
3:0) and splits any burst that would cross a 4 KiB boundary into two bursts
with the same ID, so the pieces complete in order and the client never sees
the split. Writes are granted a whole burst at a time.

fj_mem serves W data in the order the write addresses were accepted, so one
client whose data lagged its address would hold the W channel for every other
writer. A write client therefore raises aw_valid only once it holds every beat
of the burst, in its own buffer or already taken by fj_mem's write port, and
from the cycle after the address handshake it offers a beat in every cycle
until the burst's last is taken. The coefficient spill counts the beats staged
for its next burst, and the coders and fj_out queue a burst only behind its
data. The bound checker of fj_mem asserts this rule at each write port, and
that the W stage never waits on the client at its head.

Response beats are never held back. A read client issues a request only when
its own buffer has room for the whole burst, and every client keeps r_ready
and b_ready high from the second cycle after rst_n rises. fj_mem therefore
keeps RREADY and BREADY high from that cycle on and passes each R beat and B
response through two registers to its client, the second one shared by all
clients. A client whose buffer is full stops
issuing requests, and the other clients' responses go on at full rate. The
bound checker of fj_mem asserts at each client port that every beat and
response offered is taken in the same cycle.

At 1.75 samples per cycle with 9/7, 10:1 and 10-bit input, the traffic is
about 8.0 bytes per cycle of reads and 4.5 of writes, against 16 available
each way:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Traffic
     - Read
     - Write
   * - pixels
     - 3.5
     -
   * - coefficient spill and read-back
     - 3.9
     - 3.9
   * - block records (three rate reads, packet building)
     - 0.4
     - 0.1
   * - coded data and codestream
     - 0.3
     - 0.5

Thirty-two outstanding 16-beat reads carry the full bus even at the worst-case
latency of 400 cycles. The spill writes whole 64-word groups of 9 beats, and
narrow blocks merge consecutive rows into one burst, because 16 write slots at
400 cycles would otherwise run dry on small frames and on 32x32 blocks.

On-chip memory
--------------

Every array of more than 4,096 bits that is read one entry at a time sits in RAM
macros behind the RAM wrapper. A macro counts at its full size, also where
the array leaves words or bits of it unused. The table gives the budget of
each store at the largest tile and the macro bits that ``make synth`` places
for it (1 kbit is 1,000 bits). Two lines are over their budget: each 12 KiB
coder buffer takes two 2048 x 39 macros, and fj_t2 places 32 macros of
128 x 64 for its tag-tree nodes and 16 for its kept pass counts.

.. list-table::
   :header-rows: 1
   :widths: 52 16 12 20

   * - Store
     - Budget (kbit)
     - Macros
     - Macro bits (kbit)
   * - fj_dwt line buffers, one bank per level
     - 730
     - 38
     - 890
   * - fj_dwt level-1 second bank and 512-entry output FIFOs
     - 560
     - 32
     - 557
   * - fj_ingest line buffers
     - 100
     - 12
     - 98
   * - fj_cbuild spill staging (staged beats and column state)
     - 440
     - 20
     - 434
   * - fj_cbuild read-back prefetch buffers
     - 64
     - 8
     - 66
   * - 24 block slots
     - 1,900
     - 24
     - 1,917
   * - six coder buffers of 12 KiB
     - 590
     - 12
     - 958
   * - fj_t2, fj_rate, fj_sched and fj_csr tables
     - 150
     - 91
     - 637
   * - total
     - 4,534
     - 237
     - 5,558

The second level-1 bank and the 512-entry level-1 FIFOs let level 1 run the
next tile's first lines under the last tile's flush, and let the merge start
the next tile while levels 2 to 5 drain. Without them a tile end costs about
700 cycles, so back-to-back three-component 128 x 96 9/7 tiles ran at 1.858
samples per cycle, against 1.987 with them (``dwt_rate``). Small tiles would otherwise
use up the 12.5% that the throughput target leaves for tile switching and
drain on their own.

The spill staging holds up to eight beats of every block column that a row of
blocks touches (330 columns at the largest tile). Coefficients arrive in
raster order, and each 64-word group of a block must leave as one 9-beat
burst, because 16 write slots at the 400-cycle latency keep up only with
bursts of that length.

Front end
---------

fj_sched admits one tile at a time to the front end, by weighted fair queuing
on tile samples among channels with room in both scratch rings for the tile's
worst case. fj_ingest fetches the tile's lines of every component with several
AXI IDs, places out-of-order data by ID into a double-buffered line buffer,
and emits lines component by component at two samples per cycle, line y of
components 0, 1 and 2 before line y + 1. The colour transform reads all three
planes of a pixel from the line buffer.

fj_dwt has five instances of one level engine. Each keeps a data buffer (row
transformed lines waiting for the column filter) and a temporal buffer (the
column lifting state, two lines for 5/3 and four for 9/7) per component in
SRAM macros. A tile-end token flows down the cascade, so level 1 can start the
next tile while the deeper levels drain. Level 1 keeps two banks of these
buffers, which alternate by tile, and runs the next tile's first lines between
the words of the last tile's flush. Its output FIFOs hold 512 entries in RAM,
so the merge's next tile waits there while levels 2 to 5 drain. The 9/7 datapath, line buffers and LL
cascade carry 22 bits with 18 - B fractional bits, and round only at the level
outputs, because rounding at every lifting step accumulates 5 to 9 LSB over
five levels.

fj_cbuild quantizes (integer pass-through for 5/3, dead-zone quantization by a
reciprocal multiply for 9/7) and spills every block's coefficients densely to
the coefficient area. Blocks are clipped to their precincts, so the spill
forms each piece's block index in a pipeline from the precinct and block grid
of its subband, and the read-back walker walks precincts in raster order and
the blocks within each.

Block path and coders
---------------------

A read-back walker per channel requests each block once the write responses
for all its rows are in, and runs ahead into a prefetch buffer of at least
4 KiB, so the fill ports stream block after block instead of waiting a read
latency per block. Each block lands in one of 24 slots (two reserved per
channel plus eight common under a per-channel cap), each a 2048 x 39 macro
holding the block as vertical coefficient pairs of its stripe columns. A slot
is always owned by exactly one of the free pool, the filler, the ready queue
or one coder, and a coder gives it back as soon as it has fetched the last
coefficient of the block's last job.

fj_rdest taps the fill stream, accumulates per-plane distortion and length
estimates, picks the passes for each layer by comparing plane slopes with the
frame's thresholds in the log2 domain, and cuts the block into jobs of
consecutive planes under the channel's job cap. fj_sched dispatches jobs to
idle coders by weighted fair queuing on estimated work.

Each coder forms contexts for every plane of its job for one coefficient per
cycle. The code-block style (RESET, TERMALL, VCAUSAL) makes every pass an
independent codeword, so significance for plane p comes from the magnitude
bits above p and the current plane's scan, and each pass gets its own symbol
FIFO. Pass i of a job goes to MQ engine i mod 8 of the coder. An engine keeps
the state of all its passes in a small register file and takes one decision
per cycle from any pass with a symbol. Bytes go to a 12 KiB paged coder
buffer. If pages run out, the highest open pass is dropped, so a block keeps a
prefix of its passes. At job end the coder gets coded-area space from
fj_sched, writes the passes and its part of the block record, and reports the
job done only once every write response has returned. Rate control reads
records only after that, because AXI never orders a read behind a write.
fj_t1 holds two job banks, so the next job is taken, prepared and fetched
while the current one scans, and fj_mq seals a finished job into a second
copy so that its engines take the next job while the drain writes the last
one out.

Every ready between fj_t1 and fj_mq is a register. An engine holds one beat
of each of its lanes and a spare beat behind it, and raises a lane's ready a
cycle ahead whenever the spare will be empty, so a lane can still take a
beat in every cycle. The job and statistics readies are computed from the next
state of the coder. The pass statistics are summed in two halves with the
carry between them registered, and are copied to the job's bank a cycle
after its final token, once the last carry is in. A coder's drain presents
its burst requests and write beats to the shared write port from registers.

Rate control and output
-----------------------

After a frame's last block is coded, fj_rate reads the frame's block records,
groups each block's passes at its convex hull points, bins the groups by slope
in a two-level histogram, and finds the cut bin with a fixed-depth prefix sum.
A trimmed frame is read twice more. The second read fills the cut bin in frame
order and puts the groups it leaves into the same histogram, cleared for the
purpose, which gives a second cut bin for what the fill left. A block that the
fill stopped on a skipped group of the cut bin stays out, because that group
cost more than what was left and would always make the cut bin the second cut
bin as well. The third read
replays the first fill, fills the second cut bin and sends each block's kept
count to fj_t2. On that read a block is charged the exact bits of its own
codewords (pass counts per layer, Lblock increments and length fields) rather
than their bound, so the bytes that the bounds and whole passes leave unused
on small budgets go to later blocks. Tag trees and padding stay at their
bounds, and no codestream exceeds its budget. fj_rate then reports the coded
and final sizes to fj_rdest, which moves the channel's threshold for frame
n + 2.

The unit is split along these steps:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - fj_rate
     - frame sequence, decision, clip flags, kept-count queue
   * - fj_rate_context
     - frame-context reads and subband weights
   * - fj_rate_geometry
     - the frame's blocks in order, tile grid, precinct grid and block grid
   * - fj_rate_geometry_bands
     - subband rectangles and their regions in each precinct cell
   * - fj_rate_geometry_totals
     - empty-block bounds, precinct and tile-part counts
   * - fj_rate_reader
     - record reads, one pass entry a cycle
   * - fj_rate_hull_pool, fj_rate_hull, fj_rate_cross
     - eight hull engines, exact slope tests, group costs and bins
   * - fj_rate_exact
     - exact header bits at every point of a block, beside its hull
   * - fj_rate_hist
     - the histogram and the cut-bin search
   * - fj_rate_fill
     - both fills, the refunds and what is left of the allotment
   * - fj_rate_sizes
     - fixed costs, allotment, kept units and final bytes
   * - fj_rate_feedback
     - feedback held until the frame's completion entry

Each engine keeps the exact header bits of every point, formed as the passes
arrive, so a group's exact charge is the difference of two points and does
not depend on what the fills decide. The fills then need one 32-bit add on
what is left per group. The refund of a block, its bound less its exact cost,
is summed in a stage ahead of the second fill, so that fill's add on a block's
last group already holds the refund.

fj_t2 lays out each tile's precinct grids when the tile starts and takes its
packets phase by phase in the progression order. Each resolution and
component gives its precincts in raster order. The layer-first orders drain
them in turn, and the position orders pick the precinct with the lowest
reference-grid position, one candidate per cycle. A short pipeline clips each
precinct to its subbands and gives the first block and block grid of each
precinct band. fj_t2 then builds the tag trees and packet headers and copies
the block data from the coded area. With ``TILE_PARTS`` set it marks the
start of each later tile-part, and fj_out closes the tile-part before it and
writes the next SOT.
fj_out writes the main header when packet building starts the frame, then the
tile-parts and EOC, and commits the frame to the output ring only when every
write response is in. A frame that would fill the ring is dropped without
stalling anything.

Streams between units
---------------------

The front end passes each tile as one ``tile_cmd_t`` message followed by its
data beats, on two ``fj_stream_if`` streams, so every unit takes the tile's
geometry and settings with the tile. A unit pops the tile message when it
starts the tile and passes it on downstream.

Samples (``sample_beat_t``, ingest to dwt) come in lines, and the lines of the
components are interleaved: line y of components 0, 1 and 2, then line y + 1.
A beat holds two consecutive samples of one line, the first at an even offset
from the line start, and ``second_valid`` is low on the last beat of an
odd-length line. ``line_first`` and ``line_last`` mark a line's first and last
beats and ``tile_last`` the tile's last beat. A line of component c has the
tile-component's width on the reference grid (``ceil(x1 / XRsiz) -
ceil(x0 / XRsiz)``). Samples are signed. The 5/3 path carries integers, and the
9/7 path carries 18 - B fractional bits.

Coefficients (``coef_beat_t``, dwt to cbuild) carry two consecutive
coefficients of one subband row, tagged with the component, the resolution
(0 is the LL band of the deepest level, and level l of NL levels belongs to
resolution NL - l + 1), the band, and the position in the subband (``x`` of the
first coefficient, ``y``). Within one subband of one component, beats come in
raster order, with ``row_last`` on a row's last beat and ``band_last`` on the
subband's last beat. Beats of different subbands may interleave in any order.
``tile_last`` marks the tile's last beat.

Scheduler
---------

fj_sched owns every shared resource of the block: frame contexts, scratch
ring space, block slots and coders. It makes at most one decision of each kind
per cycle.

Frame start. A channel may start a frame when it is enabled, has a queued
descriptor, has a free frame context, and its completion entries in use plus
frames in flight are below four. Among such channels the scheduler picks one
round robin, asks fj_csr for the start, and then reads the frame context to
validate the configuration and compute the tile grid. A frame that fails the
checks, or whose rings are too small (coefficient ring below the largest
tile's need, coded ring below the whole frame's need), is completed at once
with status CONFIG and its frame context is released.

Tile admission. Each channel offers the next tile of its oldest started frame.
A tile is admitted only when its channel's coefficient ring has room for the
tile's worst case and, for a frame's first tile, the coded ring has room for
the whole frame's worst case. Space is taken at the head of each ring and
given back at its tail, because a channel's tiles and frames finish each step
in order. A reservation that does not fit before the end of a ring starts at
the ring's base, and the skipped tail is given back with it. A ring that is
empty starts its next reservation at the base. The coded ring is
reserved a frame at a time because rate control needs every tile of a frame
coded before any is written, so with a ring of exactly one frame's need a
per-tile reservation could wait for its own frame's first tile. Among
channels with an admissible tile, the one with the smallest virtual time wins
(lowest channel on a tie), and its virtual time advances by the tile's
samples times the reciprocal of its weight (a 15-entry table, no divider).
The coefficient space is released when read-back reports the tile done, and
the coded space when fj_out reports the frame's last tile written. The tiles
of a frame take consecutive parts of the frame's coded reservation, and the
frame's coded base is that of its first tile.

Virtual time. Counters are compared modulo their width, by the sign of their
difference. When a channel becomes backlogged after being idle, its virtual
time is raised to the smallest virtual time among the channels that are
backlogged, or to the last virtual time served if none is, so a channel
cannot bank service while idle.

Slots. Each channel owns two reserved slots, and eight common slots are shared
under each channel's common cap. A slot request of a channel is granted a free
reserved slot first and otherwise a free common slot if the channel holds fewer
common slots than its cap. A slot is in exactly one state: free, filling
(granted to read-back), ready (its block waits for a coder) or coding (a coder
fetches a job from it). Each coder reports the last fetch of a job once the
slot read of its last coefficient has been answered (for a job without
planes, as soon as the job starts). The report of a block's last job frees the
slot, and the report of an earlier job makes the slot ready for the next job,
which may go to any coder. The scan, the MQ flush, the drain and its write
responses do not hold the slot, so read-back can refill it while the last job
still drains.

Block tags. Because a slot can be refilled before its block is done, a slot
number does not name the block in flight. Take 4x4 blocks: block X frees
slot 5 at its last fetch, block Z is read into slot 5, coded and freed, and
block W takes the slot, all before X's done report arrives. Were done reports
matched by slot, X's report would count against W's tile. Each block therefore
takes a tag as it becomes ready, from a table of 30 entries (24 slots and one
draining last job per coder). The entry holds the block's channel, frame
context and tile and counts its jobs not yet done. Jobs carry the tag, done
reports are matched by it, and the last done report closes the block for the
tile and frame counters and gives the tag back. The lowest free tag is picked
a cycle ahead from a 30-bit register, so the intake does no search. A coder
can hold two last jobs past their last fetch, so more than 30 blocks could in
principle want a tag at once. A ready block then waits at the intake until a
done report frees one, which only delays read-back. A poisoned frame still
codes all its blocks, and a drain whose write fails still reports done with
its error, so both give their tags and slots back as usual. Reset clears
every slot and tag.

Dispatch. A coder holds up to two jobs, each from its issue until its
completion is reported. An empty coder takes a job at once. A coder with one
job takes a second only once that job's last fetch has been reported, so it
fetches and scans the second while the first finishes and drains. Every job
makes that report, also one that codes no bytes and never asks for coded
space. Handing out the second job earlier would let a channel with many slots
keep two jobs in every coder and take the coders by its slot count rather than
its weight. Empty coders are chosen first. Each channel queues its ready
blocks in the order they became ready, and a block's jobs in plane order, the
next job of a block becoming ready when the previous one has fetched its last
coefficient. The jobs of a block can therefore drain on two coders at once and
finish in any order, and only the last job writes the record's header word.
Among channels with a ready job, the smallest virtual time wins (lowest
channel on a tie), and its virtual time advances by the job's estimated work
times the reciprocal of its weight.

Coded space. Each admitted tile has a record area (512 bytes per block) at the
start of its coded reservation and a data area after it. A coder asks for
space for a finished job and gets the tile's current data pointer, which then
advances by the job's bytes rounded up to 16. A coder's request names its
channel, frame context and tile. A channel's tile entries are picked by the
frame context and the low two bits of the tile index, four per context, so
the next frame's tiles are admitted while the previous frame codes.

Frame completion. When every block of every tile of a frame has been coded
(every job's completion reported, counted by tag), the frame goes to fj_rate
with its poison flag, which is set by any read or write error reported for the
frame.
fj_out's frame-done report releases the frame context and lowers the
channel's frames in flight.
