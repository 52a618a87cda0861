Verification
============

The testbench is a set of C++ harnesses. Each test drives a SystemVerilog top
(the whole block or one unit inside a thin wrapper) through ``dv/harness``:
``sim.h`` steps the clock, applies reset, runs the cycle watchdog and counts
errors, ``axi_mem`` is the DRAM behind the AXI4 master, and ``axil_driver``
is the register master. Every test bench is built twice from the same source,
once with Verilator and once with the four-state simulator, which drives the
same C++ test through a generated SystemVerilog root and DPI. Every seed runs
under Verilator in two states, with every register and every X assignment
drawn from the seed, so each seed also starts from its own random state. Each
test bench runs one short case (``+short=1``) in four states from an all-X
start: reset, the first transfers, a reset in mid-traffic and an access in the
first cycle after it, a few thousand cycles. Any control output still X or Z
after reset fails that run. Every bound checker is on in every run.

Expected values come from the reference model in ``dv/model``, written from
the specification and the standard by people who had not read the RTL, or
from an independent implementation. The model has its own self-checks. The
block coder model carries an independent MQ and tier-1 decoder that decodes
every pass back, and the front-end model inverts its transforms.

Memory model
------------

``axi_mem`` gives every transaction a random latency up to 400 cycles, puts
random backpressure on every ready and random gaps into every response
channel, keeps order per ID and reorders freely across IDs, and injects
SLVERR or DECERR by address range. Written data becomes visible to reads only
when the write response is issued, so a design that reads its own writes
before the response sees stale data, as it would on a real interconnect. It
fails the run on any AXI rule it sees broken: a burst across 4 KiB, a length
over 16 beats, a wrong size or burst type, an unaligned address, a misplaced
WLAST, a payload that changes while stalled, or more than 32 reads or 16
writes outstanding.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``frontend_selftest``
     - The front-end model: 5/3 perfect reconstruction for every size from
       1 to 64 at every origin parity and 0 to 5 levels, RCT round trip,
       subband geometry, coefficient-area layout round trip, on every test
       frame.
   * - ``quant_selftest``, ``dwt97_selftest``, ``weights_selftest``
     - The irreversible model: the quantizer against the exact rational
       quotient (equal or one below, about four in ten thousand below), the
       fixed-point 9/7 against the NumPy double-precision lifting of
       ``dv/gen/dwt97.py`` from the same fixed-point input (worst 0.93 LSB
       against 2), and the weight table G computed again from a unit
       coefficient through a double-precision inverse 9/7 against the
       specification's table.
   * - ``t1_selftest``
     - The block coder model: every pass decoded back by the independent
       decoder, exact reconstruction, the stuffing invariant, job cuts giving
       identical passes, distortion sums equal to the decoder's error
       reduction, and the MQ coder's known answer.
   * - ``common_lib``
     - FIFOs of several depths, the skid buffer, the arbiter and both RAM
       wrappers at macro-mapped sizes against C++ models.
   * - ``csr_unit``
     - fj_csr against the register model: every register and field, byte
       strobes, every SLVERR case, queues full and empty, apply and pending
       copies, snapshots read through contended context ports, W1C against a
       same-cycle event, interrupts, ring pointers, reset in mid-access and an
       access in the first cycle after reset.
   * - ``mem_unit``
     - fj_mem with every client issuing random bursts, some across 4 KiB, at
       random latency, backpressure, reordering and injected errors: data,
       per-tag order, one last beat and one response per client burst, error
       routing, limits on outstanding transactions, throughput, reset in
       mid-traffic.
   * - ``dwt_unit``
     - fj_dwt against the 5/3 model: every level count, widths and heights
       from 1 to 1024 with odd sizes and origins, one-sample subbands, three
       interleaved components, random output backpressure, reset in mid-tile.
       The 9/7 against the fixed-point model and against the NumPy
       double-precision lifting, and overdriven 9/7 tiles mixed with normal
       ones on other channels, each raising CLIP once on its own channel.
       A back-to-back group runs tall tiles after short ones, with filter
       changes, so level 1's flush overlaps the next tile.
   * - ``dwt_rate``
     - The intake cycles lost per line on mono tiles 32, 64, 128 and 1024 wide
       at the origin, both filters, and the rate of multi-tile frames (four
       128 x 96 three-component tiles, sixteen 1024 x 16 and eight 64 x 64
       mono tiles); fails below 1.9 samples per cycle at 64 and 128 wide.
   * - ``ingest_unit``
     - fj_ingest on fj_mem against the model's ingest: every format, 8 to 12
       bits, RCT and fixed-point ICT, odd origins and offsets, narrow tiles,
       backpressure, injected read errors (poison) and resets in mid-tile.
       ``ingest_throughput`` measures its rate.
   * - ``frontend_chain``
     - fj_ingest, fj_dwt and the spill path together: the coefficient area of
       every tile of frames from 96x64 to 512x288 against the model, spill
       progress, burst lengths and the rate into the transform
       (``frontend_throughput``), and 9/7 frames with and without ICT bit for
       bit through the quantizer.
   * - ``cbuild_unit``
     - fj_cbuild on fj_mem on one and four channels: every block read back
       into its granted slot in geometric order, checked word by word through
       the coder ports, plane counts, fill pulses, poison, clipping and a reset
       in mid-traffic. The irreversible quantizer bit for bit against the
       model on random words of every subband, with steps at both ends of the
       exponent range, GUARD 0 and 7, and the frame-context reads of its
       steps. Small precincts at every resolution, 4:2:2, 4:4:4 with several
       blocks per precinct, one-sample blocks, a 9/7 tile, two tiles of one
       frame and odd origins, and random precincts within the tile limits,
       each block's area against the model's layout.
   * - ``rdest_unit``
     - fj_rdest against the model's pass decision: statistics, layer counts,
       job cuts and zero bit planes of random blocks, and the threshold of
       every frame under loads and feedback in every order the specification
       allows. Irreversible frames draw random step words at every level
       count and take the subband weight from the model, and some load a
       threshold equal to a weighted slope, so a weight off by one changes
       the decision. Notch blocks, whose middle plane has a ``d[p]`` near or
       below zero above planes of high slope, check that a layer is taken
       past a low plane, and the test fails if no layer was.
   * - ``sched_unit``
     - fj_sched with the real fj_csr: frame start rules, every CONFIG case,
       tile admission and ring reservations, slot grants, dispatch order and
       job fields, coded-area allocation, frame completion, poison and reset.
       ``sched_fairness`` measures the shares of admission and dispatch.
       It checks that a single-tile frame is admitted while the channel's
       previous frame codes, and that coders get a second job only once the
       first has asked for coded space.
   * - ``sched_walker``
     - fj_sched's frame walker alone against the model's layout: 11 directed
       and 60 random frames a seed with small precincts, CONFIG for a zero
       precinct exponent and for tiles at and beyond 8192 blocks and 330
       block columns, every tile offer's area, block count and coefficient
       need, and a reset in mid-frame with a frame from the first cycle
       after it.
   * - ``coder_unit``
     - fj_t1 and fj_mq against the block coder model, byte for byte on every
       pass and every record field, with six coders busy, random blocks of
       every size and kind, jobs of one plane to whole blocks, write
       responses delayed, and the done report only after every response.
       ``coder_job_overlap`` offers jobs early, ``coder_throughput`` checks
       every job's rate against 90% of its bound, ``coder_small_buffer``
       builds fj_mq with 24 pages and checks the kept prefix, and
       ``coder_gap`` measures the start of the next job (at most 16 cycles
       after the last coefficient of the previous one).
       ``coder_small_buffer_early`` offers jobs while the last one drains, so
       a job waits for pages the drain holds, and ``coder_gap_shapes``
       measures the start on blocks of every size up to 16 x 16.
   * - ``engine_unit``
     - One MQ engine against the model's MQ encoder, with drops and
       backpressure, counting a decision in every cycle in which two lanes
       hold symbols.
   * - ``rate_unit``
     - fj_rate on fj_mem, with block records written from the model: every
       frame decision, kept count per block, coded and final size against the
       model's allotment and trimming, on random geometries, a budget sweep,
       poisoned frames and read errors in any record read, random orders
       and tile-parts, irreversible frames at every level count, and frames
       whose two weighted slopes sit at a bin edge so that an error of one
       changes the kept passes. A budget sweep with one to four layers gives
       every block seven short passes and then long ones, so that cuts fall
       where Lblock must rise (every other frame at a budget where the second
       fill adds such a pass), and frames of several tiles are coded to 1.5
       times their budget. Apart from the model, it builds each frame's
       packets from the kept counts seen and checks that the codestream stays
       within the final bytes and the budget, and that every block keeps a
       whole number of its groups. It checks each frame's CLIP against the clip
       events of its channel and frame context (several sources at once,
       coder-overflow events that must not set it, contexts reused), and the
       error flag on every block from a failed record read after the decision
       on, or on every block of a trimmed frame whose first such read fails. It
       prints the cycles per block.
   * - ``t2_unit``
     - fj_t2 on fj_mem, with records and coded passes written from the model:
       every tile's packet bytes against the model for all five orders, one to
       four layers, several jobs per block, trimmed, refused and dropped frames
       and read errors, small precincts in every order (4:2:2 included, and
       one-sample precincts that give empty packets) and tile-parts, with the
       tile-part count and the position of every tile-part start checked,
       kept counts flagged by rate control (the frame ends with AXI) and a
       tile of exactly 8192 blocks. It prints the header cycles per block,
       the output bytes per cycle and the packet rate of a position order
       with small precincts.
   * - ``out_unit``
     - fj_out on fj_mem: the ring contents against the model's markers for
       every format and level count, ring wraps, drops at and one beat before
       the read pointer, a held-full ring, write errors, refused frames,
       several channels, commit timing, completions and the bytes per cycle,
       and 120 frames over eight channels cut into up to four tile-parts
       (TPsot, TNsot, each Psot and drops inside a tile-part).
   * - ``top_blockpath``
     - fj_top programmed through its registers, frames loaded into the memory
       model: every block record, coded pass and coefficient area in DRAM
       against the model, on one and two channels, with a CONFIG case.
   * - ``top_short``, ``top_lossless``, ``top_corners``, ``top_trim``
     - fj_top programmed through its registers, with an interrupt service
       that pops completions and copies each committed codestream out of its
       ring: every codestream byte for byte against the model, ffmpeg decodes
       it back to the input, no budget exceeded, no 0xFF in coded data followed
       by a byte above 0x8F, and every code-block in exactly one packet.
       ``top_short`` runs a CONFIG frame and two small frames with a reset in
       mid-traffic and accesses in the first cycle after it, and is the whole
       block's four-state run. ``top_lossless`` runs every test
       frame at 8, 10 and 12 bits, ``top_corners`` the BUDGET, ring, AXI-error
       and back-to-back cases and ``top_trim`` budgets that trim passes.
   * - ``top_lossy_short``, ``top_lossy``, ``top_lossy_targets``,
       ``top_lossy_figures``, ``top_lossy_tiles``
     - Irreversible frames through fj_top: every codestream byte for byte
       against the model and parsed back, and ffmpeg's decode within 0.1 dB
       PSNR of the model's reconstruction (``dv/model/fj_model_decode``, which
       reconstructs at the mid-point of the last decoded plane as ffmpeg
       does). ``top_lossy`` runs every test frame kind (gray, ICT, RGB
       without a transform, 4:2:2) at 8 to 12 bits, 0 to 5 levels, both block
       sizes, several step sets, 4:1, 10:1 and 20:1 and one or two layers.
       ``top_lossy_targets`` prints the fill and PSNR figures against the
       post-compression reference (``dv/model/fj_model_pcrd``, every block
       coded in full and cut on its convex hull at one slope), and checks
       every coefficient in DRAM against ``dv/gen/dwt97.py`` (steps of
       exponent 14 + g and mantissa 0 pass the 18-bit words through), CLIP,
       pure noise at 10:1, a budget below the headers and all-zero blocks
       beside 16-plane blocks. ``top_lossy_figures`` prints the fill and
       quality figures on the 352 x 288 and 512 x 288 test frames (seed s
       takes frame s), and ``top_lossy_tiles`` a noise tile beside a flat
       tile at 10:1.
   * - ``multi_short``, ``multi_mixed``, ``multi_parts``,
       ``multi_features``, ``multi_drops``, ``multi_isolation``,
       ``multi_fairness``, ``multi_throughput``
     - Eight channels at once through fj_top, each with its own format, depth,
       level count, block size, order, layers, budget and tile-parts, every
       codestream checked as above. ``multi_short`` resets with every channel
       busy and accesses the block in the first cycle after it.
       ``multi_mixed`` changes one channel's configuration through APPLY
       between frames, codes small precincts and refuses a zero precinct
       exponent with CONFIG. ``multi_parts`` runs one frame of each order
       with tile-parts on one channel after a read-back of ``CFG_FORMAT``,
       and ``multi_features`` shares forty frames over the eight channels:
       every order with 4:4:4 and 4:2:2 input, one layer of 5/3 and four of
       9/7, default and small precincts, all with tile-parts.
       ``multi_drops`` fills a ring mid-tile, holds a ring full, injects a
       read error and a budget below the headers on some channels while the
       others run, ``multi_isolation`` compares the other channels' latency
       beside a pure-noise channel and a held-full ring with a run without
       them and compares their codestreams across the three runs.
       ``multi_fairness`` counts the beats each channel's coders write into
       its coded ring, which is equal work where every channel codes the same
       frames, over sliding windows of 256 blocks' beats while every channel
       has blocks, and ``multi_throughput`` prints the input samples per
       cycle.
   * - ``perf_lossless4``, ``perf_lossless1``, ``perf_lossy4``,
       ``perf_lossy1``, ``perf_fairness``
     - fj_top with an activity monitor bound in from a testbench-only file
       list: one or four channels of 128x96 frames, every codestream checked
       as above, the input samples per cycle from the first push to the last
       completion, and for each unit the cycles it is busy, starved and
       blocked, DRAM beats, the channels with a frame in flight and each
       frame's start-to-coded, coded-to-decided and decided-to-done times.
       The monitor also follows every coder job from its issue at the job
       port, through its handoff to the MQ engines and its coded-space
       request, to its done report, and prints each channel's share of
       estimated work, issue-to-done cycles, engine cycles (cycles in which
       an MQ engine of the coder takes one of the job's symbols) and symbols.
       ``perf_fairness`` runs the load of ``multi_fairness`` with the
       monitor and holds each channel's share of engine cycles to within 5%
       of its weight share over every window of 256 blocks, taken over
       consecutive done reports while every channel is backlogged.
   * - ``encoder_selftest``, ``codestream_selftest``, ``top_lossy_model``
     - The whole codestream model: every codestream decoded by ffmpeg (exact
       for lossless frames, within 0.1 dB of the model's reconstruction for
       9/7 frames), budgets never exceeded, and every block found in exactly
       one packet by parsing the codestream. Rate control is checked from its
       outcome on 20,000 random frames per seed and on every encoded frame:
       the cut bin, which groups are kept above and below it, and that the
       group where each block stops did not fit; that the second fill only
       extends blocks not stopped in the cut bin, and that the kept units are
       the exact cost of what every block keeps. Directed cases cover the
       skip rule of the cut-bin visit, the specification's example of a
       trimmed frame, lowest-plane selection across a plane
       with ``d[p]`` below 1, and the threshold update with its two-frame lag,
       saturation and load. ``codestream_selftest`` spreads blocks over four
       layers with tile-parts, small precincts, every order, 4:2:2, RCT and
       gray, odd origins and several tiles. ``top_lossy_model`` prints the
       model's fill and quality figures on runs of one frame with
       ``+figures=1`` (the small figure frames and a noise tile beside a flat
       tile), ``+figures=large`` (352 x 288 and 512 x 288 frames) and
       ``+figures=all`` (every frame of the test set), each with its means.

Runs in CI
----------

``make test`` builds each Verilator model once for every top and file list,
and each test links its own C++ against that model, so the tests of the whole
block share one build. The reference model and the decoder (``dv/model``,
``dv/gen``) are compiled once for all builds. Verilator cuts generated
functions at about 1,000 statements, which takes 35 to 47% off the CPU time
of a model's compile and leaves its run time unchanged (fj_top 560 CPU
seconds instead of 1,055). A build whose runs are short can be compiled at
-O0 (``_OPT_FAST``), as the small-buffer coder model is. Builds and runs share
one pool of jobs with a slot per core (``JOBS``), and the fj_top and block
coder tests start first because their models take longest to build. A long
measurement (the throughput and fairness tests) runs once, on one seed and in
Verilator only. The four-state simulator runs the short case of the first
test of every build, from X. A test without ``+short`` handling runs its
whole case in four states, bounded by ``_FOURSTATE_CYCLES`` where that is
set.

Coverage
--------

The CI tests also measure coverage. ``make test COVERAGE=1`` builds every
Verilator model with line and branch coverage and with the cover properties
of the test plan, and every Verilator run writes its counts. ``make
coverage-report`` merges the counts of every run of ``make test`` and reports
the lines and branches of ``rtl/`` that were reached, per unit and in all.
``make coverage`` does both. A line counts as reached when any coverage point
on it was hit in any instance, and a branch (an ``if``, ``else`` or ``case``
arm) when it was taken. Toggle coverage is not counted. The check fails when
lines or branches of ``rtl/`` in all fall below 90%, when a cover point of
the test plan is never hit, when a Verilator run left no counts, or when an
exclusion matches nothing. The lines and branches never reached are listed in
``build/coverage/uncovered.txt``.

``dv/coverage/exclusions.txt`` lists what is left out of the figures, each
entry with its reason. Today it holds only the bound checkers (``rtl/*/sva``),
whose assertions run in every test but which are no design logic.

Coverage costs little beside the test runs it rides on. The fj_top model
verilates in 94 CPU seconds instead of 85 and compiles in 617 instead of 533
(16% more), and ``top_short`` runs in 73 CPU seconds instead of 63 (87 with the cover points, on a more loaded machine). A second
set of builds for coverage alone would cost the whole test step again.

The cover points of the test plan are SVA cover properties in
``dv/coverage/fj_top_cover.sv``, which is bound into fj_top in its coverage
builds only, so the design and the shipped file lists are unchanged. CI's
top-level short cases reach them on small crops: SLVERR, BUDGET, RING in
mid-tile, AXI read and write errors, 4:2:2 tile-parts and an odd origin in
``top_short``, and CLIP with ICT, several jobs per block, 16-plane blocks and
a filter change under traffic in ``multi_short``. The four-state runs take the
short case alone. A coder buffer overflow is not a top-level cover point: the
specification gives no buffer size, the model does not model the drop, and
the largest block of the test frames codes 6,182 bytes against the 12 KiB
buffer, so ``coder_small_buffer`` covers it at the unit level with a
24-page buffer.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - ``c_reset_in_traffic``
     - Reset asserted while a DRAM read or write is in flight
   * - ``c_access_first_cycle``
     - A register write or read presented in the first cycle after reset
   * - ``c_register_slverr``
     - A register write answered SLVERR
   * - ``c_read_error``, ``c_write_error``
     - SLVERR or DECERR on a DRAM read beat or write response
   * - ``c_ar_stall``, ``c_aw_stall``, ``c_w_stall``
     - Backpressure on each DRAM request channel
   * - ``c_filter_53``, ``c_filter_97``
     - A tile of each filter admitted
   * - ``c_levels_0``, ``c_levels_5``
     - A tile with zero and with five levels
   * - ``c_format_mono``, ``c_format_422``, ``c_mct_rct``, ``c_mct_ict``
     - Gray, 4:2:2, RCT and ICT tiles
   * - ``c_block_32``
     - A tile with 32x32 code-blocks
   * - ``c_odd_origin``
     - A tile whose origin is odd in x or y
   * - ``c_last_channel``
     - A tile of channel 7
   * - ``c_config_change``
     - A channel's filter or level count changed between two of its frames
       while another channel has a frame in flight
   * - ``c_partial_block``
     - A code-block narrower than the nominal size
   * - ``c_zero_block``, ``c_full_planes_block``
     - A block with no magnitude plane and one with all 16
   * - ``c_several_jobs``
     - A block cut into more than one coder job
   * - ``c_four_layers``
     - A block with passes in the fourth layer
   * - ``c_coders_full``
     - Every coder holding as many jobs as it takes
   * - ``c_status_ok``, ``c_status_config``, ``c_status_budget``,
       ``c_status_axi``, ``c_status_ring``
     - A completion of each status
   * - ``c_ring_drop``
     - A frame dropped at a full output ring
   * - ``c_clip``
     - A frame decided with CLIP
   * - ``c_tile_parts``
     - A tile-part after the first

Formal proofs
-------------

``make formal`` runs every SymbiYosys file under ``rtl/*/formal`` at the small
size that the files' sed scripts set, and fails unless every task passes. A
time-out or an undecided proof is a failure. The properties are immediate or
single-expression assertions, because the proof frontend takes no sequences,
and the scheduler's bound checkers carry the same rules as concurrent SVA,
which every simulation runs.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Task
     - Method and depth
     - Property
   * - ``fj_sched_dispatch`` ownership
     - k-induction, depth 10
     - Every slot has exactly one owner (free pool, filling, ready queue or
       one coder), and no slot is lost or duplicated
   * - ``fj_sched_dispatch`` lag
     - k-induction, depth 8
     - Every backlogged channel is dispatched within the lag bound (two
       channels, two coders, one-unit jobs, 6-bit virtual time)
   * - ``fj_sched_admit``
     - bounded, depth 20
     - Scratch-ring reservations are neither lost nor duplicated

Runs outside CI
---------------

These runs are left out of CI, because of their run time or because they are
not complete yet.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Run
     - Make target
     - Reason
   * - Every four-state case at full length from X, on the first seed (or
       ``_FOURSTATE_SEEDS``)
     - ``make test-long``
     - The four-state simulator is many times slower than Verilator on the
       larger units and the whole block. The short case already shows reset
       from X, a reset in mid-traffic and the first cycle after it, and the
       long traffic runs under Verilator on every seed.
   * - Four-state runs from a random start (``fourstate_random``)
     - ``make test-long``
     - Verilator draws a random start on every seed in CI. The four-state
       simulator can only draw it with the design in two states, so these runs
       add time but little coverage.
   * - Synthesis of the whole design at full size
     - ``make synth``
     - A sign-off step, run on the full-size design outside the checks of
       each change.
   * - The long whole-block runs (tests registered with ``_OUTSIDE_CI``)
     - ``make test-full``
     - Verilator runs fj_top at about 600 cycles per CPU second, so the full
       frame set, the corner cases and the trimming sweep take hours. CI runs
       ``top_short`` and the reduced top-level cases.

Invariants
----------

Every test that writes coded data checks that no 0xFF byte inside a pass is
followed by a byte above 0x8F. The checkers bound into the RTL assert the
handshake rules on every stream, the FIFO rules, and each unit's own
invariants, in every test and in both simulators.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults drawn
once by ``dv/mutants/draw.py`` with ``shuf`` from a unit's RTL, half in control
logic. A later draw with ``--since`` adds rows among the lines a unit changed
since its first draw, from its own random source (M032 to M047). Each is applied to a copy of the RTL and run against the test named in
its row. ``make mutants`` runs the rows of the units listed in
``dv/mutants/units.txt``, and fails if one survives without a waiver.

The mutants reuse the build of ``make test``. Each mutant builds its model in
its own copy through the compiler cache of ``make test``, so only the files
its fault changed are compiled again (a coder mutant takes about 75 CPU
seconds instead of 460), and links the test C++ compiled for the unchanged
design. The unchanged design's short cases run on the models of ``make
test``, and a seed that ``make test`` ran after its model was last built is
not run again. A mutant runs its test's short case first, then each seed in
turn, and stops at the first case that kills it. Every case must pass on the
unchanged design first. The mutants run in parallel, and a run that takes
more than five times as long as on the unchanged design counts as a
time-out, not a kill. A row's text is looked for near its drawn line, and
where it occurs more than once the nearest occurrence is mutated. A row whose
line a later change removed is taken out of the table (M008, M021), as is a
row that did not build (M028).
