Known issues
============

This is the one list of what is missing, failing or below target. Each entry
is one line and a reason. A failing test listed here is also in
``dv/tests/expected_failures.txt``, so it keeps running without failing CI.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Missing
     - Reason
   * - Coder buffer overflow in the model
     - The specification gives no coder buffer size, so the model does not
       model ``CODER_OVERFLOW``. The top-level tests only check that no
       frame overflows.
   * - A second visit over the bins below the cut bin in rate control
     - The cut-bin visit leaves bytes unused on small budgets (see the rate
       target below). In the model, one more visit in frame order over the
       bins below the cut bin, with the same two tests, raises the small
       test frames from 91.8% to 96.6% at 10:1 and the noise-beside-flat
       frame from 91.4% to 98.6%, without changing the large frames. It is
       not in the specification, the model or the RTL.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``perf_lossy4`` (outside CI)
     - Four 9/7 channels with two frames each and a common slot cap of 2
       reach 1.586 input samples per cycle against 1.75 (see the throughput
       target below).
   * - ``perf_fairness``, ``multi_fairness`` (outside CI)
     - A weight-1 channel is 8.9% off its weight share of coder engine cycles
       in the worst 256-block window, and 14.9% off by coded beats (limit 5%).
       See the fairness target below.
   * - ``top_lossy_targets``, ``top_lossy_figures``, ``top_lossy_tiles``
       (outside CI)
     - The model predicts that ``top_lossy_targets`` seeds 3 to 8 miss the
       97% fill at 10:1 on the small test frames (78.6 to 96.4%) and that
       perlin_128x96 is 2.62 dB below the optimum at 10:1, that
       ``top_lossy_figures``, which checks each frame rather than the mean,
       fails on seeds 4, 6 and 8 (0.51 to 0.61 dB), and
       ``top_lossy_tiles`` fills 89.3% (see the rate target below). These
       seeds were not run on the final RTL.

Targets and checks not met or not run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target or check
     - State
   * - throughput target (1.75 input samples per cycle, four channels, 9/7)
     - Met with four frames per channel and missed with two. On four
       channels of 128 x 96 9/7 frames with ICT, five levels, 64x64 blocks
       and 10:1 budgets (656fac8, every codestream checked against the
       model), the block reaches 1.775 input samples per cycle with four
       frames per channel and the reset common slot cap of 8 (``make
       test-full TESTS=perf_lossy4 RUN_ARGS="+frames_per_channel=4
       +common_cap=8"``), 1.731 with four frames and a cap of 2, and 1.586
       with two frames and a cap of 2, the registered run. The front end
       limits it: ingest is busy 79.5% (two frames) and 88.8% (four frames)
       of the run at two samples per beat, admission waits for ingest 69.7%
       and 84.9% of the run, and the start and the tail after the last tile
       take 17.2% and 7.7% of it. The coders (all six idle together 28 to
       29% of the run), DRAM (read beats 48 to 53%) and the packet builder
       (busy 0.4%) are not saturated. One channel alone reaches 1.231
       (``perf_lossless1``). The four-frame configuration was chosen after
       its figure was known, so the registered two-frame run stays as it is.
   * - fairness target at the top level
     - Missed. With eight backlogged channels weighted 1:1:2:2:4:4:8:8, a
       common cap of 2 and a job cap of 2500, the worst 256-block window
       gives a weight-1 channel 8.94% more than its weight share of coder
       engine cycles (``make test-full TESTS=perf_fairness``, 656fac8, 853
       windows), and over the whole run weight-8 channel 6 gets 4.7% less
       than its share. Counted in coded beats the worst window is 14.9% off
       (``multi_fairness``). The scheduler's own charges, counted in done
       order at the top level, are 7.13% off, against 2.70% at worst in
       ``sched_fairness``. The likely cause, not proven: a block's jobs run
       one after another and each is done only after its write responses,
       so with four slots per channel the weight-8 channels cannot always
       have a job ready (read-back waits for a slot 90.5% of the run), and
       dispatch gives their share to others. One job at a window edge moves
       a weight-1 channel's share by about 2.5%.
   * - rate target (mean fill at least 97% at 10:1)
     - Met on frames of a realistic size and missed on the small test
       frames. With the threshold settled (a settled threshold loaded into
       frame 1, frames 5 to 8 counted), the model fills 98.40% on average
       (96.19 to 99.43%) on the seven 352 x 288 and 512 x 288 test frames
       that have more to code than their budget (``make test
       TESTS=top_lossy_model RUN_ARGS=+figures=large``), and 91.8% (78.6 to
       97.1%) on the small test frames (``RUN_ARGS=+figures=1``). Whole
       passes are large against budgets of 1 to 4 KB, and the header bound
       is 2.5 to 4% above the real header there. A noise tile beside a flat
       tile fills 89.3% at 10:1 (``make test-full TESTS=top_lossy_tiles``,
       on a build that still steered to B + B / 32), although the noise tile
       takes 4493 of the 4915 bytes, so the per-tile cap of design review
       row 3 is gone. The RTL figure run on the large frames (``make
       test-full TESTS=top_lossy_figures``) has not been run. No codestream
       of any top-level run exceeded its budget.
   * - quality target (mean PSNR within 0.5 dB of the post-compression
       optimum at 4:1, 10:1 and 20:1)
     - Met in the model, whose codestreams the RTL matches byte for byte in
       every top-level run. On the large test frames the mean gap is 0.07 dB
       at 4:1, 0.11 dB at 10:1 and 0.11 dB at 20:1 (worst frames 0.52, 0.52
       and 0.61 dB), and on the small frames -0.09, -0.20 and -0.31 dB
       (worst perlin_128x96 at 10:1, 2.62 dB below), with the threshold
       steered to B + B / 2 (``make test TESTS=top_lossy_model
       RUN_ARGS=+figures=large``). The RTL figure runs (``top_lossy_targets``
       seeds 3 to 8, ``top_lossy_figures``) were not run on a build with
       B + B / 2. ``top_lossy_figures`` checks each frame rather than the
       mean, so the model predicts it fails on seeds 4, 6 and 8.
   * - coefficient accuracy
     - Met: every 9/7 coefficient within 1 LSB of double-precision lifting
       at the top level on one frame of each kind (``top_lossy_targets`` seed
       1), and within 1.01 LSB at every level in ``dwt_unit``.
   * - isolation target
     - Met on 5/3 frames: beside a pure-noise channel the other channels'
       mean latency changes by -3.3%, and beside a held-full ring by +2.0%
       (limit +10%), and their codestreams are identical across the three
       runs (``make test-full TESTS=multi_isolation``, on a working tree of
       this revision before the scheduler change). Not run with 9/7 frames.
   * - timing
     - ``make synth`` of the whole design misses 575 MHz at the slow corner
       (second attempt this revision). Its best figure is 79 ps (986e912,
       2,472,078 cells, 639,186 registers), with the latest path from fj_out's
       tile-written report into fj_sched's coded-ring sum. Registering that
       release moved the latest path into fj_dwt's level-1 vertical 5/3 sum
       (``v2_q`` to ``v3_sum_q``) and gave 155 ps (a4a2dd7). Synthesis builds
       carry chains of about 20 bits as ripple chains, and the figure moves
       by 60 to 130 ps between runs on nearly the same design. Of the unit
       wrappers, fj_rate misses by 3 ps (slope compare multiply), a
       single-coder wrapper by 118 ps at its output port (the coder meets
       register to register by 7 ps), and fj_t2 (1 ps), fj_out (1 ps), fj_dwt
       (6 ps), fj_rdest (10 ps), the quantizer (16 ps), the spill pack (7 ps),
       the read-back walker (3 ps), the spill geometry (10 ps) and the
       scheduler's walker (5 ps) meet by small margins. The fj_rate timing
       work made a block take about 25% more cycles in rate control.
   * - CI run time
     - Missed on two cores. The last run of ``.ci/run`` from a clean clone
       (a4f92a8, eight cores, with another run of the flow on the machine for
       its first 25 minutes) took 1 minute for lint, 19.6 minutes and 132 CPU
       minutes for test (coverage counting adds about 16% to the builds and
       runs), seconds for coverage-report, cover-points and elab, and 3.2
       minutes for formal. Its mutants step was stopped after 27 minutes,
       when only M039 was left, running into its wall-clock limit; the later
       cycle limit of t2_unit lets the watchdog kill it. The whole flow was
       not timed after that change, and not on two cores, where the test step
       alone needs more than an hour of CPU per core. Keeping the compiler
       cache between CI runs would remove most of the model compiles.
   * - coverage
     - Met in CI: 99.0% of the lines and 97.5% of the branches of ``rtl/``
       (Verilator counts procedural statements as lines, so continuous
       assignments are not counted), and every cover point of the test plan
       hit (``make coverage-report`` and ``make cover-points`` after ``make
       test COVERAGE=1``, a4f92a8). ``c_coder_overflow`` left the top-level
       plan, because the model has no coder buffer and a top-level frame that
       overflowed could not be checked; ``coder_small_buffer`` covers the
       overflow at the unit level. Only the bound checkers are excluded.
   * - formal
     - ``make formal`` runs in CI and passes: slot ownership by k-induction
       at depth 10, the dispatch lag bound by k-induction at depth 8, ring
       reservations by a bounded check of depth 20. The lag bound is proved
       at a small size only (two channels, two coders, one-unit jobs, 6-bit
       virtual time). On a loaded machine the ownership proof took 1,675 s
       wall (313 s CPU), and the admission proof needs more than its own
       300 s time-out there.
   * - place and route (``make pnr``), equivalence of the routed netlist
     - Not written. ``make synth`` synthesizes and times the design at the
       slow corner.
   * - mutants
     - M032 to M047 were drawn among the lines changed since each unit's
       first draw. In the last CI run every row was killed except M011 and
       M033, which are waived as equivalent (the two waivers the table
       allows), and M039, which outran the wall-clock limit before t2_unit's
       cycle limit was lowered; it is killed by the watchdog at 02a1c60
       (``run.py --ids M033 M039``). M008 and M031 left the table because
       their lines are gone, M021 earlier for the same reason, and M028
       because it did not build.

Runs outside CI
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Run
     - Reason
   * - four-state cases at full length (``make test-long``)
     - CI runs one short case per test bench from X. The full cases would take
       several times the CI limit in four states.
   * - four-state runs from a random start (``make test-long``)
     - Verilator draws a random start state on every seed in CI.
   * - long whole-block runs (``make test-full``)
     - Verilator runs fj_top at about 600 cycles per CPU second, so the
       frame sets and corner cases of ``top_lossless``, ``top_corners``,
       ``top_trim``, ``top_blockpath``, ``top_lossy``, ``top_lossy_targets``,
       ``top_lossy_figures``, ``top_lossy_tiles`` and the ``multi_*`` tests
       run outside CI. CI runs ``top_short``, ``top_lossy_short``,
       ``multi_short``, ``top_blockpath_small`` and the model tests.
   * - long runs made on this revision
     - On a working tree of this revision before the threshold target moved
       to B + B / 2 and before the CLIP fix: ``top_lossy`` seed 1,
       ``top_corners`` and ``top_trim`` seeds 1 and 2 and ``top_blockpath``
       seed 1 passed, ``top_lossy_targets`` seed 1 passed every case before
       its figure part (coefficients, noise, BUDGET, zero blocks beside
       16-plane blocks) and was stopped there, and seed 2 and
       ``top_lossy_tiles`` seed 1 failed as listed. On a working tree with
       the tile-part fix: ``multi_drops``, ``multi_parts``,
       ``multi_features`` and ``multi_isolation`` seed 1 passed. On 656fac8:
       the ``perf_*`` figures above, ``perf_fairness`` and
       ``multi_fairness``. Not run on this revision: ``top_lossless``,
       ``top_lossy`` seeds 2 to 6, ``top_blockpath`` seed 2,
       ``top_lossy_targets`` seeds 3 to 8, ``top_lossy_figures`` and the
       full eight-channel ``multi_mixed``.
   * - measurement runs
     - Throughput and fairness tests run on one seed, in Verilator only. The
       activity monitor of ``dv/tests/perf`` has its own fj_top build and
       runs with ``make test-full``.

Weaknesses found by the unit designers and verifiers
-----------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Unit
     - Weakness
   * - fj_ingest
     - Narrow lines are limited by one burst per tag: 32-wide tiles reach
       about 1.15 samples per cycle at 400-cycle latency.
   * - fj_dwt
     - Levels 2 to 5 still flush one after another at each tile end, so
       16-line 9/7 tiles 1024 wide reach 1.805 samples per cycle
       (``dwt_rate``). The second line-buffer bank and the 512-entry level-1
       FIFOs that overlap level 1's flush add about 438 kbit of SRAM (21%
       more area for fj_dwt), above the architecture's budget for the line
       buffers. ``fj_dwt_vert.sv`` holds about 630 lines of logic, past the
       split guideline. A 9/7 saturation raises CLIP when its tile leaves
       the transform, and the vertical flag also sees the discarded results
       of mirrored neighbours, which only combine samples of the same tile.
   * - fj_cbuild
     - The spill staging takes about 391 kbit of SRAM, which the
       architecture's on-chip budget does not include. One channel fills
       through one port at a time, so it tops out at two coefficients per
       cycle. Small blocks are slow: every block has its own spill and
       read-back burst, coder job and record, so one-sample blocks take
       about 130 cycles each at the top level, and one-sample-wide blocks
       halve the spill rate in their subbands. No target covers the
       throughput of small precincts.
   * - fj_mq, fj_t1
     - The engines take the next job only once the current job is sealed, so
       a job's coding tail is serial with the next job's first decisions. A
       coder holds two jobs, so when the engines lag on a short job the third
       job is taken only after the current job's last coefficient
       (``coder_gap_shapes``: 56 and 234 cycles at most); the specification
       bounds only jobs taken in time. A dropped pass's symbols are still
       formed by fj_t1, because the symbol interface carries no drop signal
       back. A block with more open passes than pages drops passes even when
       its bytes are few. Synthesis warns that some data outputs of
       fj_mq_engine can be X after power-up; the netlist has not been run from
       X.
   * - fj_mem
     - W data is served in the order the write addresses were accepted, so a
       write client whose data lags its accepted address holds the shared W
       channel. A client that breaks the response contract loses the beat,
       which only the bound checkers catch.
   * - fj_sched
     - Coded-ring space is reserved per frame, not per tile. A slot stays
       held until its job's done report, after the drain and its write
       responses, although the coder stops reading it at scan end, so
       read-back waits for a slot 57.9% of ``perf_lossy4`` with a common cap
       of 2; freeing it earlier needs a scan-finished signal from fj_t1. A
       coder gets no second job while its first is a job of zero bytes,
       which asks for no coded space. The gap between a job's scan end and
       its space request is not hidden, so the coder gap bound of the
       interface rarely applies at the top level.
   * - fj_rate
     - The eight hull engines hold their points in flops, about 48k registers
       in all. A poisoned frame reports ``CODER_OVERFLOW`` as 0, because its
       records are never read.
   * - fj_t2
     - Each block record is read three times. The keep store, tag-tree nodes
       and receive buffers take about 249 kbit of RAM, more than the
       architecture's budget gives the packet builder. Frames pass one at a
       time. Kept counts are held for at most 8192 blocks per tile, so a tile
       with more blocks is refused with CONFIG. With small precincts the
       packet builder takes about 44 cycles per block (131 per packet with
       8x8 precincts and 4x4 blocks at the top level, 34 to 40 per block in
       ``t2_unit``), because of the three record reads and the header, so a
       stream of such frames is limited by packet building at about 0.3 to
       0.4 samples per cycle.
   * - top-level tests
     - No lossless frame reaches 16 magnitude planes (the largest 12-bit RCT
       coefficient of the 5/3 path is below 2^15), so the peak frames reach
       15 planes and the 16-plane coder case rests on ``coder_unit``. ffmpeg
       cannot check CPRL with small precincts at tile origins off the
       precinct grid, a tile with an empty tile-component, or 4:2:2 with an
       odd image x offset, so those cases are checked by the model's own
       packet parser only (``codestream_selftest``). The benches' 150,000-cycle
       no-completion watchdog is shorter than a 96 x 64 frame of one-sample
       blocks takes (about 500,000 cycles).
   * - fj_rdest
     - The four-state short case never reaches a layer taken past a plane of
       low slope. Only the Verilator seeds of ``rdest_unit`` do.
   * - fj_out
     - The next frame of a channel waits for the previous frame's completion
       before its main header is written, and meanwhile the chunk stream
       stalls for every channel. A probe counted 0 such cycles in
       ``perf_lossy4``, ``perf_lossy1``, ``multi_mixed`` and
       ``multi_fairness``, because a channel's next frame reaches fj_t2 only
       after all its blocks are coded. A frame that ends with AXI or RING may
       have written part of its codestream into the free part of the ring,
       never committed.
