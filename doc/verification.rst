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
       double-precision lifting. Every 9/7 tile raises CLIP once on its own
       channel if the fixed-point model saturates one of its words, and never
       otherwise. Tiles at odd origins on every level run first after power-up,
       among them flat tiles beyond the sample range whose discarded lifting
       results would saturate, and overdriven tiles are mixed with normal ones
       on other channels.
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
       ``coder_job_overlap`` offers jobs early, and on its seeds a coder holds
       two jobs of one block, which share the block's record, while the later
       job writes its fields. ``coder_throughput`` checks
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
   * - ``top_rules``
     - Three rules of the specification on tiny frames, at a fixed DRAM
       latency of 30 cycles. A plane stored at a stride of 32 and described
       with a stride of 33, and an RCT frame with an odd ``PLANE1`` and odd
       ``STRIDE1`` and ``STRIDE2``, give the model's codestream. Output rings
       of 0 bytes (at 0x13005280), of 16 and 31 bytes and at their reset
       values refuse the frame with CONFIG: the entry, ``INT_STATUS`` and
       ``irq`` of a CONFIG frame, the write pointer at zero, and no DRAM
       read or write from the push until 200 cycles after the entry. Each of
       these channels then codes its next frame, one of them into a ring one
       beat larger than its codestream. Every frame raises CLIP exactly when
       the model clips or saturates, from the first 9/7 tile after the
       random start state on (9 x 6 at (3, 2), after 5/3 tiles on channels
       0 to 4), with a 9/7 tile at an odd origin over two levels and one
       whose steps make the quantizer clip. On the RTL before the mend of the
       9/7 saturation flag, about 300 such tiles from random start states
       never raised a false CLIP at the top level, so ``dwt_unit``, which
       checks the CLIP of every 9/7 tile, is the test that fails there.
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
       them and compares their codestreams across the three runs, first with
       5/3 frames and then with 9/7 frames at 10:1 beside a noise channel at
       4:1, each frame loading its own settled threshold.
       ``multi_fairness`` counts the beats each channel's coders write into
       its coded ring, which is equal work where every channel codes the same
       frames, over sliding windows of 256 blocks' beats while every channel
       has blocks, and ``multi_throughput`` prints the input samples per
       cycle. ``multi_sample_blocks`` codes a 96 x 64 frame of one-sample
       blocks (6,144 blocks in one tile), and ``multi_small_blocks`` codes
       frames of 4 x 4 blocks on four channels, 5/3 and 9/7, some cut into
       jobs of one plane, with every write response 400 cycles late, so that
       many blocks are fetched between one block's last fetch and its done
       report.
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
       gray, odd origins and several tiles. ffmpeg refuses two kinds of
       frame that the standard allows: a tile with an empty tile-component
       (a 4:2:2 tile one sample wide at an odd column, which ffmpeg reports
       as "Picture size 0x96 is invalid" for a tile 96 high), and some CPRL
       frames in which a tile starts off the grid of a small precinct, which
       it refuses or misreads. Where ``encoder_selftest`` meets such a failure
       on such a frame, the frame is left to the model's parser and counted
       in the run's output, and any other ffmpeg failure fails the run. A
       directed 4:2:2 case with an empty tile-component runs on every seed. A
       one-component frame shows the CPRL fault, because its CPRL and PCRL
       codestreams differ only in the order byte of COD, and ffmpeg decodes
       the PCRL one exactly. ``top_lossy_model`` prints the
       model's fill and quality figures on runs of one frame with
       ``+figures=1`` (the small figure frames and a noise tile beside a flat
       tile), ``+figures=large`` (352 x 288 and 512 x 288 frames) and
       ``+figures=all`` (every frame of the test set), each with its means.

Every run ends at its cycle watchdog (``_CYCLES``), and the top-level benches
add two of their own. A frame must complete within 400,000 cycles plus 60 for
each input sample and 400 for each code-block, and a run of several channels
fails once no frame has completed for 150,000 cycles plus 400 for each
code-block of the frames in flight. Rate control and the packet builder spend
a fixed time on a block, whatever its size, so the block term matters for
small precincts. A 96 x 64 frame of one-sample blocks has 6,144 blocks and
takes 737,522 cycles from push to completion on the RTL of aee1ebc, about 120
a block (``make test-full TESTS=multi_sample_blocks``), and the 4 x 4 blocks
of ``multi_small_blocks`` take about 160 a block on four channels, so the
block term allows two and a half to three times that.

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

A test ends a hang at its cycle watchdog (``_CYCLES``), which is set to
about twice the cycles that its longest seed needs, so a stuck run stops
within about twice the test's own run time on any machine. ``RUN_TIMEOUT``
(30 minutes of wall clock) is a backstop only, and a run that reaches it
fails. A test that grows past its limit fails at the watchdog, and its limit
is then raised to about twice the new need.

CI must finish within 100 minutes on two cores, and is held to about 75 so
that new tests find room, which is about 150 CPU minutes over all steps as
``.ci/run`` prints them. The run of ``.ci/run`` from a clean clone of e34ae94
on two cores (``taskset -c 0,1``, empty HOME, a cold compiler cache, with up
to four other jobs on the rest of the machine) took 37.7 minutes and 74 CPU
minutes over its steps, every step passing. The test step took 28.5 minutes
and 57 CPU minutes (118 runs), the mutants 8.1 minutes and 16 CPU minutes,
formal 0.5 minutes and lint 0.6. Most of the test step goes into compiling
the Verilator models with coverage and into the Verilator runs. An earlier
run of bbc90d5 on two cores, with the rest of the machine under a load of 30
to 50, took 85 minutes and 153 CPU minutes, so the time depends heavily on
the machine, and a new CI test must bring its own room. It may add at most
one CPU minute of runs with coverage over all its seeds and must run on an existing build, and any
larger test or new model build goes in only where an equal cost leaves CI (a
shorter case, fewer seeds of a covered test, ``-O0`` for a model whose runs
are short) or runs under ``make test-full``.

A seed of ``coder_job_overlap`` takes 56 to 65 CPU seconds with coverage
(``make test COVERAGE=1 TESTS=coder_job_overlap``, seeds 1 to 4 and 12), so
it runs two seeds in CI, about two CPU minutes. A third or fourth seed would
go past the room a test may add.

Expected failures
-----------------

A test that fails today stays in the suite and is listed in
``dv/tests/expected_failures.txt``, one entry a line, for example::

   top_lossy_targets seeds=1,5,6,7,8 check="10:1: mean fill * misses 97%" reason

An entry names the test, optionally one simulator (``top_short:fourstate``),
the seeds and the check it is listed for. The check is a fixed part of the
failure message, in which ``*`` stands for any text. ``make test-report``
shows a failing run as XFAIL only when an entry covers its test, simulator
and seed, the run ended on its own FAIL line with every error printed (the
harness prints ten), and each error line contains the check of such an entry.
Any other failure of a listed test fails the report, as does every failing run
of a seed that is not listed, so a byte that differs from the model, a
watchdog or an assertion is never hidden behind a target that is missed on the
same run. A listed seed that passes is noted in the report. A check of
``.ci/run`` is listed as ``make:<step>`` with a check and no seeds, and the
step is XFAIL only when every line of its output that starts with FAIL, ERROR
or %Error contains the check. A line that does not parse, or that names a test
that is not registered, fails the report and CI. Every entry stands in
doc/known_issues.rst with its seeds.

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
     - bounded, depth 16
     - Every slot has exactly one owner (free pool, filling, ready queue or
       one coder before its last fetch), no slot or block tag is lost or
       duplicated, every slot is freed exactly once per block, and every
       block closes with its last job's done for its own channel, frame
       context and tile (two channels, six slots, eight tags, two coders,
       blocks of one or two jobs)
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
   * - Layout of each unit, with its report check and equivalence proof
     - ``make pnr``
     - Minutes to an hour a unit, on a flow and kit outside the test set-up.
   * - Gate-level runs of the whole block's netlist
     - ``make pnr-gate``
     - The netlist takes ``make synth`` first (12 CPU minutes), and the
       four-state simulator runs its 2.5 million cells at about 360 cycles
       per second.
   * - The long whole-block runs (tests registered with ``_OUTSIDE_CI``)
     - ``make test-full``
     - Verilator runs fj_top at about 2,000 cycles per CPU second, so the
       full frame set, the corner cases and the trimming sweep take about 5.4
       CPU hours. CI runs ``top_short`` and the reduced top-level cases.

The cycle limit of each long run is about twice the cycles of its longest
seed, from one run of every seed on the RTL of aee1ebc (``make test-full
TESTS=<test>``), in 5.4 CPU hours in all. The CPU seconds are those of the
longest seed.

.. list-table::
   :header-rows: 1
   :widths: 28 16 20 20 16

   * - Test
     - Seeds
     - Longest seed
     - Limit
     - CPU seconds
   * - ``top_lossless``
     - 1 to 6
     - 386,016
     - 780,000
     - 219
   * - ``top_lossy``
     - 1 to 6
     - 519,449
     - 1,100,000
     - 259
   * - ``top_corners``
     - 1, 2
     - 364,330
     - 730,000
     - 179
   * - ``top_trim``
     - 1, 2
     - 260,283
     - 530,000
     - 133
   * - ``top_blockpath``
     - 1, 2
     - 504,747
     - 1,100,000
     - 249
   * - ``top_lossy_targets``
     - 1 to 8
     - 781,599
     - 1,600,000
     - 394
   * - ``top_lossy_figures``
     - 1 to 8
     - 4,607,023
     - 9,300,000
     - 2,256
   * - ``top_lossy_tiles``
     - 1
     - 154,599
     - 310,000
     - 81
   * - ``multi_mixed``
     - 1, 2
     - 342,453
     - 690,000
     - 174
   * - ``multi_parts``
     - 1
     - 121,445
     - 250,000
     - 63
   * - ``multi_features``
     - 1
     - 372,390
     - 750,000
     - 192
   * - ``multi_drops``
     - 1
     - 307,837
     - 620,000
     - 159
   * - ``multi_isolation``
     - 1
     - 299,069
     - 600,000
     - 174
   * - ``multi_fairness``
     - 1
     - 633,136
     - 1,300,000
     - 375
   * - ``multi_throughput``
     - 1
     - 142,313
     - 290,000
     - 72
   * - ``multi_sample_blocks``
     - 1
     - 738,565
     - 1,500,000
     - 362
   * - ``multi_small_blocks``
     - 1, 2
     - 185,641
     - 380,000
     - 92
   * - ``perf_lossless4``
     - 1
     - 181,263
     - 370,000
     - 97
   * - ``perf_lossless1``
     - 1
     - 89,945
     - 180,000
     - 46
   * - ``perf_lossy4``
     - 1
     - 178,799
     - 360,000
     - 101
   * - ``perf_lossy1``
     - 1
     - 91,769
     - 190,000
     - 49
   * - ``perf_fairness``
     - 1
     - 633,136
     - 1,300,000
     - 362

Layout and gate level
---------------------

``make pnr`` takes the block to a routed layout on ASAP7 one unit at a time,
because the whole block (2,511,870 cells after ``make synth``) is far beyond
what one run of the layout flow can take. The units are fj_csr, fj_mem,
fj_sched, fj_ingest, fj_cbuild, fj_rdest, fj_t2 and fj_out, one coder of each
of fj_t1 and fj_mq (``fj_t1_coder`` and ``fj_mq_coder``), which stand for
their six copies, and one part each of fj_dwt and fj_rate, described below.
``pnr/flat_top.py`` writes a top with flat ports around each unit into the
build folder: an interface port becomes one port per signal
(``ctx_rd_req_valid`` for ``ctx_rd.req_valid``), and an array of interfaces a
packed array. The top is
synthesized under ``pnr/fj_unit.sdc``, then placed and routed by the stock
OpenROAD flow scripts with ``pnr/config.mk``. The RAM wrapper maps the larger
arrays to the platform's fakeram macros, which the flow takes as
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` with a halo of 2 um, and timing is
signed off at the slow (WC) and fast (BC) corners. ``PNR_UNITS`` runs a
subset, and each unit leaves its files in ``build/pnr/<unit>``.

The register-file macros (``fakeregfile_*``) need one more setting. Their M4
power straps run to within 48 nm of the pin edge, and at 96 nm wide they
count as wide metal, which must keep 72 nm from other M4 shapes. A via
dropped onto a pin puts its M4 enclosure inside that distance. Before the
router's pin access, ``pnr/macro_pin_keepout.tcl`` therefore blocks M5 over
a strip 0.1 um deep along the pin edge of each register-file macro, so the
pins are reached on M4 from outside the macro. Without it, fj_ingest and
fj_t2 stopped with M4 spacing faults at the pins of these macros that the
router could not clear (fj_ingest at best 825 at 45% utilization and 455 at
30%, fj_t2 at 3,535). ``pnr/macro_pin_release.tcl`` takes the blockages off
after detailed routing, because they only guide the router, and a supply
strap that crosses one would read as a short in a later check.

fj_dwt (394,694 cells) and fj_rate (493,522 cells) are too large for one run
of the flow, so we lay out one part of each. The part is set by per-unit
variables in the Makefile (``PNR_SOURCE_<unit>``, ``PNR_TOP_<unit>`` for the
file of its parent and ``PNR_PARAMETERS_<unit>`` for its parameters), and the
shipped RTL and its defaults are unchanged.

* ``fj_dwt_level`` is the first level of the wavelet cascade
  (``LEVEL=1``, ``FIFO_DEPTH=Level1FifoDepth``, which is 512). It has the
  longest lines (1,024 samples) and the deepest output FIFO. The four deeper
  levels are the same modules with half the line length at each step and a
  FIFO of 32 entries, and the intake, bypass and merge are not laid out.
* ``fj_rate_hull`` is one of the eight hull engines of fj_rate. At 55,128
  cells each, the engines make up about 440,000 of the unit's cells. The
  frame control, histogram, fill, geometry and reader (about 53,000 cells)
  are not laid out.

The clock is 1,739 ps (575 MHz) with 50 ps of uncertainty. The ports of a
unit are timed against budgets in ``pnr/fj_unit.sdc``, on a virtual clock. A
path between two units starts at a register of one, runs through its output
logic and the other's input logic, and ends at a register of the other, so
its two parts must fit together in the cycle less the uncertainty, 1,689 ps.
An output with a maximum delay ``out_max`` leaves the launching unit
``1689 - out_max`` ps of logic, and an input with ``in_max`` leaves the
capturing unit ``1689 - in_max`` ps, less the setup time of its register. The
two parts of a boundary therefore fit when ``out_max + in_max`` is at least
1,689 ps. We split the cycle in half, so every port has a maximum delay of
845 ps, whatever drives it and whether or not it is registered. For hold, an
output guarantees a launching part of at least ``50 - out_min`` ps and an
input a capturing part of at least ``50 - in_min`` ps plus the hold time of
its register, so the two minimum delays may add up to at most the
uncertainty. Every port has a minimum delay of 25 ps.

A few ports depart from the half split, each for the reason in the table. A
path from an input through logic to an output of the same unit (a ready that
depends on the data beside it, for example) has nothing left under the half
split, because both of its ends take half a cycle. Where the input of such a
path is driven straight from a register in the neighbour, we give the input
only the clock to output and the wire, and where the output goes to logic
that needs less than half the cycle, the output gets more. An output that
the reset reaches through logic has only 244 ps left after the reset's
600 ps, so fj_t2 keeps more of the cycle for its read request, which passes a
reset-gated grant, and fj_mem, which registers the request behind one
multiplexer, takes less. The two budgets of every such boundary still add up
to 1,689 ps. Where both sides are laid out (``in_data`` and ``ll_data``, or
``in_ready`` and ``ll_ready``, of two neighbouring levels of fj_dwt, and the
read request of fj_t2 at fj_mem), the SDC gives both. The three parts of a
path through a unit still add up to one cycle, because each of its two
boundaries does.

.. list-table:: Port budgets (``pnr/fj_unit.sdc``)
   :header-rows: 1
   :widths: 30 12 12 46

   * - Ports
     - Maximum delay (ps)
     - Minimum delay (ps)
     - Reason
   * - Every input and output
     - 845
     - 25
     - Half of the cycle less the uncertainty, and half of the uncertainty
   * - ``rst_n``
     - 600
     - 25
     - The block's own input delay of 520 ps, and 80 ps of wire to the unit
   * - fj_cbuild ``tile_in_data``
     - 300
     - 25
     - Driven by the output skid register of fj_dwt, and feeds
       ``tile_in_ready``
   * - fj_dwt_level ``desc`` and ``desc_valid``
     - 300
     - 25
     - Driven by the level's descriptor queue in fj_dwt, and feed
       ``in_ready`` and ``desc_ready``
   * - fj_dwt_level ``in_data``, and ``ll_data`` (output)
     - 400 and 1,289
     - 25
     - The read multiplexer of the upper level's LL FIFO, or the input beat
       skid of fj_dwt at level 1
   * - fj_dwt_level ``in_ready`` and ``desc_ready`` (outputs), and
       ``ll_ready``
     - 745 and 944
     - 25
     - Follow ``desc`` and the reset through the column stage, and their
       takers (the pop of the descriptor queue and of the LL FIFO, and the
       beat router of fj_dwt) need less
   * - fj_rate_hull ``hist_mode``
     - 400
     - 25
     - A decode of the frame state register of fj_rate, wired to all eight
       engines, and feeds ``walk_done``
   * - fj_mq_coder ``wr_req_valid`` (output)
     - 1,389
     - 25
     - Leaves a register, so the coder keeps 300 ps for it
   * - fj_mq_coder ``wr_req_ready``
     - 745
     - 25
     - The round robin of fj_mq's write arbiter over the registered requests
       of the six coders, which has 445 ps
   * - fj_t2 ``mem_rd_ar_valid``, ``mem_rd_ar_addr``, ``mem_rd_ar_len`` and
       ``mem_rd_ar_tag`` (outputs), and the same request of read client 3 at
       fj_mem (``rd_ar_*``)
     - 645 and 1,044
     - 25
     - fj_t2's fetch arbiter gates its grant with the reset, so the reset's
       600 ps and about 260 ps of grant and select logic come before the
       port. fj_mem takes the request through one multiplexer into its
       request skid register

The virtual clock takes the arrival of the unit's own clock tree as its
latency, so a port is timed as if the neighbour's registers saw a tree like
this one. Every unit is timed in a mode for each corner, each read from the
same SDC, and the virtual clock of each mode follows the tree of its own
corner (``pnr/corner_modes.tcl``, sourced by every step after its SDC, and
``pnr/corner_modes_cts.tcl`` at the clock tree step). With one mode, the
virtual clock takes the latency of the WC tree at BC as well, and a port
driven from a register then reads short of hold at BC by the spread of the
two trees. The reset net has no buffers until the resizer builds its tree
during placement, so the reset port stays untimed through synthesis, the
floorplan and global placement, and ``pnr/time_reset.tcl`` times it from the
resizer on.

Every path of the block lies inside one unit or crosses unit boundaries. A
path inside a unit is timed by that unit's layout. A path that crosses
boundaries is cut at each port, and every part is timed by a layout against
the budgets, which add up to the cycle at each boundary. So when every unit
meets setup and hold at both corners, every path of the block does too,
provided that three things hold:

* The top matches the clock insertion delay of every unit at both corners,
  to within the uncertainty, so that neighbours see the same edge.
* The units abut with their pins facing, because the budgets leave no time
  for a wire between two ports.
* The parts that are not laid out meet the same budgets: fj_dwt's intake,
  bypass and merge, fj_rate's frame control and fj_mq's write arbiter, which
  drive or take the ports in the table above. Only the synthesis of the
  whole design (``make synth``) times them, at the slow corner. The deeper
  levels of fj_dwt are the laid-out module with shorter lines, and the other
  hull engines of fj_rate are copies of the laid-out one.

All twelve units meet setup and hold at both corners. The parts named in
the last item are timed only at the slow corner.

Some units have settings of their own. fj_dwt_level, fj_t2 and fj_cbuild
hold their trees to 50 ps of skew (``PNR_CLOCK_SKEW_<unit>`` in the
Makefile). In fj_dwt_level a path from an input through logic to an output
must outlast the spread of the tree for hold, and fj_t2 and fj_cbuild lost
124 and 92 ps of setup on their port paths to the spread of their default
trees. The repairs keep a hold margin of 5 ps (``HOLD_SLACK_MARGIN``), 10 ps
in fj_mq_coder, fj_cbuild, fj_csr and fj_ingest, and 15 ps in fj_dwt_level
(``PNR_HOLD_MARGIN_<unit>`` in ``pnr/config.mk``), because the detailed route
took more than 5 ps of hold from some of their paths, as described below.

A unit passes when every signal net is routed, the router leaves no
violation, no path group has negative setup or hold slack at either corner,
and its routed netlist is proved equal to its RTL. ``pnr/report.tcl`` writes
the cell count and area, the worst slack of each path group for setup and
hold at each corner, and the routed and unrouted signal nets at the end of the
flow. ``pnr/check_reports.py`` reads that report and the router's count of
violations, and fails on a missing report or section, a line it cannot parse,
a missing path group, a negative slack, a violation or an unrouted net. The
proof compares the routed netlist with the unit's RTL, with the macros
compared at their pins. Only a completed proof passes; an undecided result
or a run out of its time budget fails. Where the RTL leaves a value
undefined (a read past the end of a memory), the proof lets the netlist take
any value there.

.. list-table:: Routed units (``make pnr PNR_UNITS=<unit>``)
   :header-rows: 1
   :widths: 14 8 9 9 8 8 8 8 7 7 14

   * - Unit
     - RTL
     - Cells
     - Area (um²)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Router violations
     - Unrouted nets
     - Equivalence
   * - ``fj_mem``
     - 24e958c
     - 28,841
     - 3,547
     - 109.4
     - 49.8
     - 175.0
     - 4.8
     - 0
     - 0
     - Proved
   * - ``fj_rate_hull``
     - 76a2fc7
     - 71,840
     - 9,420
     - 149.1
     - 55.4
     - 379.2
     - 5.5
     - 0
     - 0
     - Proved
   * - ``fj_t1_coder``
     - 76a2fc7
     - 92,746
     - 12,153
     - 262.1
     - 41.3
     - 557.9
     - 3.8
     - 0
     - 0
     - Proved
   * - ``fj_rdest``
     - 76a2fc7
     - 126,571
     - 17,010
     - 120.5
     - 35.6
     - 169.5
     - 2.9
     - 0
     - 0
     - Proved
   * - ``fj_mq_coder``
     - 76a2fc7
     - 174,086
     - 28,612
     - 59.3
     - 56.5
     - 199.2
     - 3.9
     - 0
     - 0
     - Proved
   * - ``fj_t2``
     - 24e958c
     - 92,759
     - 27,712
     - 71.6
     - 30.2
     - 161.4
     - 5.6
     - 0
     - 0
     - Proved
   * - ``fj_cbuild``
     - 76a2fc7
     - 369,624
     - 144,335
     - 17.9
     - 48.2
     - 111.7
     - 3.3
     - 0
     - 0
     - Proved
   * - ``fj_csr``
     - 76a2fc7
     - 148,066
     - 20,426
     - 40.3
     - 59.9
     - 129.8
     - 6.1
     - 0
     - 0
     - Proved
   * - ``fj_ingest``
     - aee1ebc
     - 44,220
     - 8,866
     - 60.6
     - 50.3
     - 144.7
     - 0.9
     - 0
     - 0
     - Proved
   * - ``fj_out``
     - aee1ebc
     - 43,041
     - 5,675
     - 52.2
     - 42.2
     - 189.1
     - 4.1
     - 0
     - 0
     - Proved
   * - ``fj_sched``
     - aee1ebc
     - 206,835
     - 27,280
     - 29.6
     - 54.3
     - 112.4
     - 4.7
     - 0
     - 0
     - Proved
   * - ``fj_dwt_level``
     - 24e958c
     - 109,722
     - 53,078
     - 42.6
     - 16.7
     - 208.5
     - 0.6
     - 0
     - 0
     - Proved

Cells count every placed instance but fillers and taps, so they include the
clock tree and the buffers of the layout. Slack is the worst of the register
and port path groups. The RTL column names the commit whose RTL the unit ran
on, and the RTL of every unit at that commit is the same as on this revision.

The synthesis step of ``make pnr`` (``make pnr-synth PNR_UNIT=<unit>``) gives
these sizes and estimated slacks at the slow corner, under the budgets above,
for fj_mem, fj_dwt_level and fj_t2 on the RTL of 24e958c and for the other
units on that of 76a2fc7. The area includes the macros. The estimate of
fj_cbuild misses by 10 ps between registers of the quantizer lanes, and that
of the whole of fj_rate by 51 ps inside the cross product of a hull engine.
The layouts of fj_cbuild and of one hull engine meet setup on those paths.

.. list-table:: Unit synthesis for layout (``make pnr-synth PNR_UNIT=<unit>``)
   :header-rows: 1
   :widths: 25 15 15 20 25

   * - Unit
     - Cells
     - Registers
     - Area (um²)
     - Estimated slack (ps)
   * - ``fj_mem``
     - 19,968
     - 4,798
     - 2,774
     - 38
   * - ``fj_ingest``
     - 29,027
     - 7,034
     - 7,551
     - 4
   * - ``fj_out``
     - 30,299
     - 8,119
     - 4,522
     - 0
   * - ``fj_rate_hull``
     - 55,823
     - 11,062
     - 8,115
     - 10
   * - ``fj_dwt_level``
     - 63,024
     - 16,801
     - 48,219
     - 0
   * - ``fj_t2``
     - 63,632
     - 14,829
     - 24,881
     - 30
   * - ``fj_t1_coder``
     - 66,337
     - 16,433
     - 9,992
     - 6
   * - ``fj_rdest``
     - 89,851
     - 23,920
     - 13,940
     - 0
   * - ``fj_csr``
     - 104,143
     - 26,537
     - 16,619
     - 14
   * - ``fj_mq_coder``
     - 124,163
     - 29,641
     - 24,325
     - 33
   * - ``fj_sched``
     - 158,841
     - 30,454
     - 23,360
     - 45
   * - ``fj_cbuild``
     - 209,333
     - 52,290
     - 131,218
     - -10
   * - ``fj_dwt``
     - 392,148
     - 107,895
     - 121,516
     - 1
   * - ``fj_rate``
     - 543,273
     - 110,682
     - 84,587
     - -51

A unit keeps 100 ps of slack for the spread between synthesis runs. This is
checked with ``make synth`` and ``SYNTH_MARGIN=100`` on the unit's flat top,
under the SDC of the whole design. For the two coder units the flat top is
the one that ``pnr/flat_top.py`` writes for ``make pnr``, and ``SYNTH_F``
names a file list with ``-f rtl/fj_top.f`` and that file, for example::

  python3 pnr/flat_top.py --unit fj_mq_coder --file rtl/mq/fj_mq_coder.sv \
    --top rtl/fj_top.sv --parent fj_mq --interfaces rtl/pkg -o build/fj_mq_coder_flat.sv
  printf '%s\n' '-f rtl/fj_top.f' build/fj_mq_coder_flat.sv > build/fj_mq_coder.f
  make synth SYNTH_TOP=fj_mq_coder_flat SYNTH_F=build/fj_mq_coder.f SYNTH_MARGIN=100

Both coder units meet with the margin, ``fj_t1_coder_flat`` with 4 ps and
``fj_mq_coder_flat`` with 1 ps to spare beyond it (61,686 and 107,063
cells). Once the clock is met, synthesis works for area, so the spare slack
of a met run stays small whatever the design could reach. The latest paths
of these runs were the scan stall, through the add enable of the pass
statistics, into an upper sum half in fj_t1_coder, and in fj_mq_coder the
coder buffer's current entry, through its pass's drop flag, to the kept byte
count.

fj_ingest (12 ``fakeregfile_128x64`` macros) and fj_t2 (56
``fakeregfile_128x64`` and 4 ``fakeregfile_32x46``) route clean at the
default utilization of 45% with the pin keepout described above. fj_sched
holds three ``fakeregfile_128x64`` macros and is laid out with the same
keepout.

Under these budgets every port path at BC is checked for hold against the BC
tree, and an input that reaches a register needs the spread of the tree, the
uncertainty and the register's hold time less 25 ps of delay. The hold repair
after the clock tree therefore inserts many buffers (4,544 in fj_mem, 61,219
in fj_cbuild), and in every unit but fj_rate_hull and fj_sched it stopped at
the resizer's limit of 20% of the cells at that step. The repair after the
global route then reached its margin everywhere but in fj_dwt_level, and the
misses that remained after the detailed route were into data or address pins
of macros, which ask for 50 ps of hold, or, in fj_dwt_level, on an input
path into a register. fj_dwt_level therefore repeats both repairs with a
larger allowance, as described below.

In the layouts of fj_mq_coder and fj_cbuild under the earlier budget, paths
into macro data pins (``wd_in`` of ``fakeram7_2048x39``, ``wdata_in`` of
``fakeregfile_128x64``), which ask for 50 ps of hold, lost 5.2 and 7.6 ps in
the detailed route from the 5 ps that the repairs had left, and missed hold
at BC by 0.2 and 2.6 ps. A run of fj_mq_coder with 20 ps had reached the
resizer's limit of hold buffers before every path had its margin. Under the
present budgets fj_mq_coder passes at the first attempt with 10 ps.

fj_ingest passes at its second attempt. The first missed hold at BC by
1.4 ps into a data pin of a ``fakeregfile_128x64`` macro of its rings, from
``write_data_q`` of the fill. The second started from the first's placement
with a hold margin of 10 ps (``PNR_HOLD_MARGIN_fj_ingest``). fj_out and
fj_sched pass at their first attempt.

fj_csr passes at its second attempt. The first missed hold at BC by 4.7 ps
into a data pin of a ``fakeram7_256x32`` macro of the context store, from
``ram_wdata_q``. The second started from the first's placement with a hold
margin of 10 ps (``PNR_HOLD_MARGIN_fj_csr``) and gives the table's row.

fj_cbuild (24 ``fakeram7_2048x39``, 11 ``fakeram_256x128`` and 17
``fakeregfile_128x64`` macros) passes at its second attempt. The first, on
the default tree, missed setup at WC by 52.2 ps from ``rst_n`` to
``tile_in_ready``, which fj_cbuild_spill gates with the reset. That path
takes 204 ps of the 244 ps that the budget leaves after the reset's 600 ps,
and the spread of the virtual clock (92 ps) took the rest. The first attempt
also missed hold at BC by 8.0 ps into an address pin of a
``fakeram7_2048x39`` macro of the slot buffers. The second attempt, which the
table gives, started from the placement of the first (``make pnr
PNR_UNITS=fj_cbuild`` once the results of the clock tree step and later steps
had been removed, which leaves the netlist and SDC unchanged) with the tree
held to 50 ps of skew (``PNR_CLOCK_SKEW_fj_cbuild``). Its hold repair after
the clock tree added 61,219 buffers and the one after the global route
29,898. The equivalence proof of the routed netlist passes in about four
minutes, where that of the layout under the earlier budget ended without an
answer.

fj_mem was laid out again under the budget of fj_t2's read request and
passes at the first attempt.

fj_t2 passes at its fourth run, on the RTL of 24e958c, which writes the tag
tree's node store from a register stage one cycle after the node update.
The first two runs, on the RTL of 76a2fc7 under the half split, missed setup
at WC. The worst path between registers ran from ``read_row_q`` of the node
store through the node update into a write data pin of a
``fakeregfile_128x64`` macro, about 1,660 ps of logic, and the worst port
path from ``rst_n`` to ``mem_rd_ar_addr``. The common round-robin arbiter
(``fj_rr_arb``) gates ``grant_valid`` with the reset, and the one-hot grant
selects the address of the winning fetch, so the reset reached the port
through about 257 ps of logic where the half split leaves 244 ps less the
spread of the tree. The first run, on the default tree, ended at -223.2 ps
between registers and -221.3 ps on the ports. The second started from the
first's placement with the tree held to 50 ps of skew and ended at -130.3 ps
between registers, -61.1 ps on the ports and -0.3 ps of hold at BC, into a
data pin of a ``fakeregfile_32x46`` macro.

The third run, on the same RTL with the budget per port of the read request
(Port budgets above), passed (93,394 cells, 36.1 ps of setup slack at WC and
1.8 ps of hold slack at BC, proved). Every path into a register met by
111.4 ps or more at WC there, the node store's path included, so on that RTL
its slack moved by more than 240 ps between runs, with their synthesis and
placement. The fourth run, which the table gives, has the write stage as well.
Its worst setup path at WC runs from ``rst_n`` to ``frame_decided_ready``
(71.6 ps), so the read request's outputs meet by more, every path into a
register meets by 91.2 ps or more, and its worst hold path at BC is a
register of the chunk output (``u_emit``) that feeds back to itself
(5.6 ps).

fj_dwt_level took three attempts on its present RTL, which took the 9/7
saturation flag mend of 6cad2a5. The first attempt,
with the hold margin of 15 ps, met setup at both corners and hold at WC. The
missing path runs from ``in_data[41]`` into ``half_q[41]`` of the vertical
stage. At BC the virtual clock takes the earliest arrival of the tree as its
early latency, a clock pin of a ``fakeram_256x128`` macro at 178.7 ps, while
``half_q`` sees the clock at 202.3 ps, so the input path must also cover
those 24 ps. Both hold repairs stopped at the resizer's limit (15,816 and
18,996 buffers), the second with every path at 14.9 ps or more, and the
detailed route then took at least 15.8 ps from this one. The second attempt,
on the same placement, kept a margin of 25 ps. Both repairs again stopped at
the limit (15,818 and 18,985 buffers), the second 8.8 ps short of the margin,
and the layout missed hold at WC by 6.4 ps (``in_data[48]`` into
``word_second_q``) and at BC by 24.1 ps into a data pin of a temporal line
buffer macro. The margin is therefore back at 15 ps. The table gives a run
of the first attempt's settings, started again from the placement, which
gave the same figures. ``make pnr`` stops a unit at a failed report check,
so the proof of that run was made by itself (``make pnr-eq
PNR_UNIT=fj_dwt_level``), and it passed. Because each repair ran out of
buffers first, a larger margin alone did not close this unit.

The third attempt, which the table now gives, keeps the flow's repairs at
15 ps and repeats each of them, after the clock tree and after the global
route, with an allowance of 40% of the cells in buffers and a margin of
20 ps (``pnr/hold_repair.tcl``, for fj_dwt_level only). It started from the
same placement. After the clock tree the flow's repair again stopped at its
limit (15,816 buffers), and the repeated repair added 18,373 and reached its
margin. After the global route the flow's repair added 3,511 buffers and the
repeated one 525, both within their limits. The layout routes clean, meets
setup by 42.6 ps at WC and 208.5 ps at BC and hold by 16.7 ps at WC and
0.6 ps at BC, and is proved equal to its RTL by ``make pnr``.

``make pnr-gate`` runs the netlist of ``make synth`` for the whole block in the
four-state simulator, with the cell models of the ASAP7 kit (RVT), the
project's macro models and the cells' timing off. Every register starts at
X. It runs each test's own C++ through the test's four-state build, and a
run passes only on the test's PASS line. ``reset_idle`` resets the block for
8 cycles and then leaves its ports idle for 200 cycles with random AXI
readies. The harness fails the run on any control output (a valid, ready,
last or interrupt) that is X or Z once reset has been released, and the test
then checks that no request or interrupt appeared. ``top_short`` runs its
short case: a small 5/3 frame byte for byte against the model, a reset with a
frame in flight, accesses in the first cycle after it, and the frame again.

The netlist comes from ``make synth``, which synthesizes the whole block at
the slow corner (ASAP7 RVT, SS) under ``syn/fj_top.sdc`` with the units kept
as modules, so that its log counts cells by unit. The slack that counts is
the estimate of the layout (wires, clock tree and port buffers) against the
1,739 ps clock with its 50 ps of uncertainty. Once the clock is met the run
works for area, so a met slack stays small whatever the margin of the
design. On the RTL of 24e958c the run took 9 CPU minutes on four threads,
with 8.4 GB at its peak, and gives these figures.

.. list-table:: Whole-block synthesis (``make synth``, RTL of 24e958c)
   :header-rows: 1
   :widths: 35 65

   * - Figure
     - Value
   * - Estimated worst slack
     - 47 ps, met
   * - Latest path
     - fj_dwt level 1, vertical 9/7 lane 3, from ``low_carry_q`` to
       ``result[21]`` of a lifting step
   * - Cells
     - 2,511,870
   * - Registers
     - 653,723
   * - Area (um²), macros included
     - 580,211
   * - RAM macros
     - 237, with 5,557,504 bits

Both gate-level tests pass on that netlist, and no control output was X or Z
after reset in either of them. The short case of ``top_short`` gives the same
frames at the same cycles as the test's four-state RTL build run on the same
seed and arguments.

.. list-table:: Gate-level runs (``make pnr-gate``, netlist of 24e958c)
   :header-rows: 1
   :widths: 18 10 12 60

   * - Test
     - Result
     - Cycles
     - Frames
   * - ``reset_idle``
     - Pass
     - 208
     - None, and no request or interrupt while idle
   * - ``top_short``
     - Pass
     - 39,822
     - First frame refused at cycle 464, short frame (167 bytes) written at
       cycle 18,270 and the frame after the reset (231 bytes) at cycle
       39,698, each byte for byte against the model and decoded by ffmpeg

The whole ``make pnr-gate`` took about 6 minutes of wall time, most of it in
the tests' own four-state builds, which it makes first when they are missing.
The gate-level run of ``top_short`` took about 2 minutes with the netlist read
in, and ``reset_idle`` 14 seconds.

An unknown value that an ``if`` or ``case`` of the RTL absorbs in simulation
is carried on by the gates, so the four-state RTL runs do not show it by
themselves. The bound checkers of the block coders therefore assert that the
fetch and scan control is known, that the job fields the coder reads are known
when it takes a job, and that every column pushed into the column FIFO is
known, coefficients included, because their bits set the lanes' decision
counts. ``coder_short``, ``top_short`` and ``top_lossy_short`` pass them in
four states.

In one-off runs, the coder test top (``fj_coder_tb``, six coders and their MQ
engines, 1,022,575 cells) synthesized alone passed ``coder_short`` at gate
level from X (``make synth SYNTH_TOP=fj_coder_tb`` with its file list less the
checkers, then ``make pnr-gate GATE_NETLIST=<its netlist>
GATE_TESTS=coder_short``), and so did its ``+mode=tiny`` blocks (one to sixteen
coefficients, an all-zero block among them) on the same build. One MQ engine
(``fj_engine_tb``) synthesized alone passed ``engine_short`` the same way.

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
design. A mutant runs its test's short case first, then each seed in turn,
and stops at the first case that kills it. The short case of a test
``<unit>_unit`` is the registered test ``<unit>_short``, which runs
``+short=1`` in Verilator under ``make test`` with its own cycle limit
(``csr_unit`` has no short case). Every case must pass on the unchanged
design first, and ``make mutants`` takes that verdict from ``make test``
where the case ran after its test binary was last linked, so in CI no case
of the unchanged design runs twice. A mutant's runs take ``+stop_on_error=1``,
which ends a run at its first error as the watchdog does.

A mutant that hangs or runs on is killed by its test's cycle watchdog. The
cycle limit of every CI test is about twice what its longest seed needs on
the unchanged design in Verilator, and that of every short case about twice
what the short case needs, so a hung mutant ends within about twice the
test's own run time on any machine. The table gives the catching tests first,
with the needs of bbc90d5 in ``make test`` (``rate_unit``'s with the 12-stage
slope test, and ``dwt_unit``'s with its odd-origin tiles from power-up, in
``make test TESTS="dwt_unit dwt_short"``). The other CI tests follow, with the
needs of aed436f in ``make test TESTS=<test>`` (``coder_job_overlap`` on its
seeds 4 and 12, on 76a2fc7).

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Test
     - Longest seed
     - Limit
     - Short case
     - Limit
   * - ``csr_unit``
     - 150,174
     - 300,000
     - none
     -
   * - ``mem_unit``
     - 165,318
     - 350,000
     - 3,523
     - 8,000
   * - ``sched_unit``
     - 687,600
     - 1,400,000
     - 1,185
     - 2,500
   * - ``cbuild_unit``
     - 483,421
     - 1,000,000
     - 6,084
     - 12,000
   * - ``dwt_unit``
     - 844,006
     - 1,700,000
     - 7,411
     - 15,000
   * - ``ingest_unit``
     - 504,978
     - 1,000,000
     - 5,090
     - 10,000
   * - ``rdest_unit``
     - 143,366
     - 300,000
     - 2,270
     - 5,000
   * - ``coder_unit``
     - 174,906
     - 350,000
     - 5,671
     - 12,000
   * - ``rate_unit``
     - 3,439,635
     - 6,500,000
     - 5,451
     - 20,000
   * - ``t2_unit``
     - 1,414,150
     - 3,000,000
     - 2,399
     - 5,000
   * - ``out_unit``
     - 133,799
     - 300,000
     - 998
     - 2,000
   * - ``engine_unit``
     - 333,376
     - 700,000
     - 1,445
     - 3,000
   * - ``coder_job_overlap``
     - 189,954
     - 350,000
     - none
     -
   * - ``coder_throughput``
     - 81,895
     - 170,000
     - none
     -
   * - ``coder_small_buffer``
     - 16,782
     - 35,000
     - none
     -
   * - ``coder_small_buffer_early``
     - 25,603
     - 55,000
     - none
     -
   * - ``coder_gap``
     - 3,650
     - 8,000
     - none
     -
   * - ``coder_gap_shapes``
     - 4,276
     - 9,000
     - none
     -
   * - ``dwt_rate``
     - 560,297
     - 1,200,000
     - none
     -
   * - ``frontend_chain``
     - 284,745
     - 600,000
     - none
     -
   * - ``frontend_throughput``
     - 901,336
     - 1,900,000
     - none
     -
   * - ``ingest_throughput``
     - 443,152
     - 900,000
     - none
     -
   * - ``sched_fairness``
     - 1,608,699
     - 3,300,000
     - none
     -
   * - ``sched_walker``
     - 28,317
     - 60,000
     - none
     -
   * - ``reset_idle``
     - 208
     - 500
     - none
     -
   * - ``top_short``
     - 79,701
     - 160,000
     - none
     -
   * - ``top_lossy_short``
     - 26,576
     - 55,000
     - none
     -
   * - ``top_blockpath_small``
     - 19,649
     - 40,000
     - none
     -
   * - ``multi_short``
     - 33,630
     - 70,000
     - none
     -

The four-state runs take the same limits. Their short cases need no more than the
Verilator runs, for example 39,726 cycles for ``top_short``, 26,576 for
``top_lossy_short`` and 203,329 for ``dwt_rate`` (``make test
SIMULATORS=fourstate TESTS=<test>`` on 70465df).

``common_lib`` is left out of the table, because its ``_CYCLES`` (400,000)
is the length of its random traffic and not a limit. It ends a hang at its own
watchdog, 5,000 cycles without a transfer. Its short case takes 4,000 cycles.

For a mutant, a wall-clock limit of 20 times the unchanged run (at
least ten minutes) stays as a far backstop. A run that reaches it counts as a
time-out, never as a kill, and fails the step. The mutants run in parallel. A
row's text is looked for near its drawn line, and where it occurs more than
once the nearest occurrence is mutated. A row whose line a later change
removed is taken out of the table (M008, M021), as is a row that did not
build (M028).
